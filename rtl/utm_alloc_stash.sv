// ============================================================================
// utm_alloc_stash.sv
// Slot stash ordered by residency and age
// ============================================================================

module utm_alloc_stash
  import utm_pkg::*;
#(
    localparam int unsigned STASH_BITS  = $clog2(STASH_DEPTH),
    localparam int unsigned TAKE_BITS   = $clog2(HARVEST_TAKE + 1),
    localparam int unsigned SOURCE_BITS = $clog2(HARVEST_TAKE)
) (
    input logic clk,
    input logic rst_n,

    // leaf cache, of which the stash reads the slots and the blocks
    input logic                          lcache_alloc_harvest_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input harvest_rsp_t                  lcache_alloc_harvest,
    input logic                          lcache_alloc_line_valid,
    input line_notice_t                  lcache_alloc_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          fence_drop,
    input logic         [BLOCK_BITS-1:0] fence_block,

    // window
    output logic        alloc_order_stash_valid,
    output stash_slot_t alloc_order_stash,
    input  logic        order_alloc_stash_take,

    // state, also read by the checkers
    output stash_slot_t [ STASH_DEPTH-1:0] stash_q,
    output logic        [ STASH_DEPTH-1:0] stash_live_q,
    output logic        [ STASH_DEPTH-1:0] stash_resident_q,
    output logic        [  STASH_BITS-1:0] stash_pick,
    output logic        [    STASH_BITS:0] stash_count_q,
    output logic        [   TAKE_BITS-1:0] stage_count_q,
    output stash_slot_t [HARVEST_TAKE-1:0] stage_slot_q
);

  // Entries sit in fixed places. Each one knows whether its block is in the
  // leaf cache, and the head is the oldest entry of a resident block, or the
  // oldest entry when none is resident. A slot whose line was evicted is
  // kept RESERVED and handed out last, so its START pays the miss only when
  // no resident slot is left.

  // --------------------------------------------------------------------------
  // Notice stage
  // --------------------------------------------------------------------------

  // The slots of a result wait here one cycle, packed in slot order, so that
  // the free-entry rank and the bump of their generation start from flops.
  // A fence of their block drops them in the cycle of the notice or the next,
  // and a line notice of either cycle sets their residency.
  logic        [  BLOCK_BITS-1:0] stage_block_q;
  logic                           stage_resident_q;
  logic        [HARVEST_TAKE-1:0] notice_valid;
  logic        [   TAKE_BITS-1:0] notice_count;
  stash_slot_t [HARVEST_TAKE-1:0] notice_slot;
  logic                           notice_fenced;
  logic                           notice_line_match;
  logic                           notice_load;

  assign notice_fenced = fence_drop && lcache_alloc_harvest.block == fence_block;
  assign notice_line_match = lcache_alloc_line_valid
                             && lcache_alloc_line.block == lcache_alloc_harvest.block;
  assign notice_valid = lcache_alloc_harvest_valid ? lcache_alloc_harvest.valid : '0;
  assign notice_load = lcache_alloc_harvest_valid;

  always_comb begin
    logic [TAKE_BITS-1:0] rank;
    rank        = '0;
    notice_slot = '0;
    for (int k = 0; k < HARVEST_TAKE; k++) begin
      if (notice_valid[k]) begin
        notice_slot[rank[SOURCE_BITS-1:0]].slot = {
          lcache_alloc_harvest.block, lcache_alloc_harvest.offset[k]
        };
        notice_slot[rank[SOURCE_BITS-1:0]].gen = lcache_alloc_harvest.gen[k];
      end
      rank += TAKE_BITS'(notice_valid[k]);
    end
    notice_count = notice_fenced ? '0 : rank;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_count_q <= '0;
    end else begin
      stage_count_q <= notice_count;
    end
  end

  always_ff @(posedge clk) begin
    if (notice_load) begin
      stage_block_q    <= lcache_alloc_harvest.block;
      stage_slot_q     <= notice_slot;
      stage_resident_q <= notice_line_match ? lcache_alloc_line.resident : 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Push
  // --------------------------------------------------------------------------

  // The entries that take the next staged slots are chosen a cycle ahead,
  // from the entries that stay free through this cycle, so the rank count
  // starts from flops and never waits for a take. An entry freed by a take
  // is chosen a cycle later. The stash room counts the slots of every result
  // from its request on, so the entries chosen always cover the next stage.
  logic [ STASH_DEPTH-1:0]                  target_valid_q;
  logic [ STASH_DEPTH-1:0][SOURCE_BITS-1:0] target_rank_q;
  logic [ STASH_DEPTH-1:0]                  free_next;
  logic [ STASH_DEPTH-1:0][   STASH_BITS:0] free_below;
  logic [ STASH_DEPTH-1:0]                  push_onehot;
  logic [ STASH_DEPTH-1:0][SOURCE_BITS-1:0] push_rank;
  logic [HARVEST_TAKE-1:0][   GEN_BITS-1:0] stage_gen_next;
  logic                                     stage_fenced;
  logic                                     stage_line_match;
  logic                                     push_resident;

  always_comb begin
    for (int e = 0; e < STASH_DEPTH; e++) begin
      push_onehot[e] = target_valid_q[e] && TAKE_BITS'(target_rank_q[e]) < stage_count_q;
      push_rank[e]   = target_rank_q[e];
    end
    free_next = ~stash_live_q & ~push_onehot;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      free_below[e] = (STASH_BITS + 1)'($countones(free_next & STASH_DEPTH'((1 << e) - 1)));
    end
    for (int k = 0; k < HARVEST_TAKE; k++) begin
      stage_gen_next[k] = stage_slot_q[k].gen + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_valid_q <= '0;
      target_rank_q  <= '0;
    end else begin
      for (int e = 0; e < STASH_DEPTH; e++) begin
        target_valid_q[e] <= free_next[e] && free_below[e] < (STASH_BITS + 1)'(HARVEST_TAKE);
        target_rank_q[e]  <= free_below[e][SOURCE_BITS-1:0];
      end
    end
  end

  assign stage_fenced     = fence_drop && stage_block_q == fence_block;
  assign stage_line_match = lcache_alloc_line_valid && lcache_alloc_line.block == stage_block_q;
  assign push_resident    = stage_line_match ? lcache_alloc_line.resident : stage_resident_q;

  // --------------------------------------------------------------------------
  // Head
  // --------------------------------------------------------------------------

  // The head is chosen a cycle ahead from the next state of the stash, once
  // with and once without a take of the current head, so the slot offered to
  // the window comes from a registered pick and the take only selects
  // between the two.
  logic [STASH_DEPTH-1:0][STASH_DEPTH-1:0] stash_older_q;
  logic [STASH_DEPTH-1:0][STASH_DEPTH-1:0] stash_older_d;
  logic [STASH_DEPTH-1:0]                  stash_resident_d;
  logic [STASH_DEPTH-1:0]                  stash_fenced;
  logic [STASH_DEPTH-1:0]                  stash_live_d;
  logic [STASH_DEPTH-1:0]                  stash_kept_d;
  logic [STASH_DEPTH-1:0]                  notice_match;
  logic [STASH_DEPTH-1:0]                  head_onehot_q;
  logic [STASH_DEPTH-1:0]                  head_keep;
  logic [STASH_DEPTH-1:0]                  head_after_take;

  always_comb begin
    for (int e = 0; e < STASH_DEPTH; e++) begin
      stash_fenced[e] = fence_drop && stash_q[e].slot[SLOT_BITS-1:D_BITS] == fence_block;
      notice_match[e] = lcache_alloc_line_valid
                        && stash_q[e].slot[SLOT_BITS-1:D_BITS] == lcache_alloc_line.block;
    end
  end

  // oldest resident entry first, else the oldest entry
  function automatic logic [STASH_DEPTH-1:0] head_of(
      logic [STASH_DEPTH-1:0] live, logic [STASH_DEPTH-1:0] resident,
      logic [STASH_DEPTH-1:0][STASH_DEPTH-1:0] older);
    logic [STASH_DEPTH-1:0] candidate;
    logic [STASH_DEPTH-1:0] onehot;
    candidate = |(live & resident) ? live & resident : live;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      onehot[e] = candidate[e];
      for (int o = 0; o < STASH_DEPTH; o++) begin
        if (o != e && candidate[o] && older[o][e]) onehot[e] = 1'b0;
      end
    end
    return onehot;
  endfunction

  // A push never lands on a live entry, so the head is never a pushed one
  // and a take removes exactly the current head.
  assign stash_kept_d = (stash_live_q & ~stash_fenced)
                        | (push_onehot & {STASH_DEPTH{!stage_fenced}});
  assign stash_live_d = order_alloc_stash_take ? stash_kept_d & ~head_onehot_q : stash_kept_d;

  assign head_keep = head_of(stash_kept_d, stash_resident_d, stash_older_d);
  assign head_after_take = head_of(stash_kept_d & ~head_onehot_q, stash_resident_d, stash_older_d);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_onehot_q <= '0;
    end else begin
      head_onehot_q <= order_alloc_stash_take ? head_after_take : head_keep;
    end
  end

  always_comb begin
    stash_pick = '0;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      stash_pick |= head_onehot_q[e] ? STASH_BITS'(e) : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  // Reserved slots are written with the generation of their next timer.
  always_ff @(posedge clk) begin
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (push_onehot[e]) begin
        stash_q[e].slot <= stage_slot_q[push_rank[e]].slot;
        stash_q[e].gen  <= stage_gen_next[push_rank[e]];
      end
    end
  end

  // A slot of a fenced block leaves the stash at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_live_q  <= '0;
      stash_count_q <= '0;
    end else begin
      stash_live_q  <= stash_live_d;
      stash_count_q <= (STASH_BITS + 1)'($countones(stash_live_d));
    end
  end

  // A result comes from a line that holds its block, so a new entry is
  // resident unless an eviction of that block was reported since its notice.
  always_comb begin
    stash_resident_d = stash_resident_q;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (push_onehot[e]) begin
        stash_resident_d[e] = push_resident;
      end else if (notice_match[e]) begin
        stash_resident_d[e] = lcache_alloc_line.resident;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_resident_q <= '0;
    end else begin
      stash_resident_q <= stash_resident_d;
    end
  end

  // Row e holds the entries that e is older than. Entries written in one
  // cycle are ordered by their place in the result.
  always_comb begin
    stash_older_d = stash_older_q;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      for (int o = 0; o < STASH_DEPTH; o++) begin
        if (push_onehot[e]) begin
          stash_older_d[e][o] = push_onehot[o] && push_rank[o] > push_rank[e];
        end else if (push_onehot[o]) begin
          stash_older_d[e][o] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_older_q <= '0;
    end else begin
      stash_older_q <= stash_older_d;
    end
  end

  assign alloc_order_stash_valid = stash_live_q != '0;
  assign alloc_order_stash       = stash_q[stash_pick];

endmodule
