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
    input logic                  lcache_alloc_harvest_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input harvest_rsp_t          lcache_alloc_harvest,
    input logic                  lcache_alloc_line_valid,
    input line_notice_t          lcache_alloc_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  fence_drop,
    input logic [BLOCK_BITS-1:0] fence_block,

    // window
    output logic        alloc_order_stash_valid,
    output stash_slot_t alloc_order_stash,
    input  logic        order_alloc_stash_take,

    // state, also read by the checkers
    output stash_slot_t [STASH_DEPTH-1:0] stash_q,
    output logic        [STASH_DEPTH-1:0] stash_live_q,
    output logic        [STASH_DEPTH-1:0] stash_resident_q,
    output logic        [ STASH_BITS-1:0] stash_pick,
    output logic        [   STASH_BITS:0] stash_count_q
);

  // Entries sit in fixed places. Each one knows whether its block is in the
  // leaf cache, and the head is the oldest entry of a resident block, or the
  // oldest entry when none is resident. A slot whose line was evicted is
  // kept RESERVED and handed out last, so its START pays the miss only when
  // no resident slot is left.
  logic        [ STASH_DEPTH-1:0][STASH_DEPTH-1:0] stash_older_q;
  logic        [ STASH_DEPTH-1:0]                  stash_fenced;
  logic        [ STASH_DEPTH-1:0]                  stash_candidate;
  logic        [ STASH_DEPTH-1:0]                  stash_pick_onehot;
  logic        [ STASH_DEPTH-1:0]                  stash_taken;
  logic        [ STASH_DEPTH-1:0]                  stash_live_d;
  logic        [HARVEST_TAKE-1:0]                  push_valid;
  logic        [   TAKE_BITS-1:0]                  push_count;
  logic        [ STASH_DEPTH-1:0]                  push_onehot;
  logic        [ STASH_DEPTH-1:0][ TAKE_BITS-1:0]  push_rank;
  logic        [ STASH_DEPTH-1:0][SOURCE_BITS-1:0] push_source;
  logic                                            notice_evict;
  logic        [ STASH_DEPTH-1:0]                  notice_match;
  logic                                            push_evicted;

  assign push_valid   = lcache_alloc_harvest_valid ? lcache_alloc_harvest.valid : '0;
  assign notice_evict = lcache_alloc_line_valid && !lcache_alloc_line.resident;

  always_comb begin
    push_count = '0;
    for (int k = 0; k < HARVEST_TAKE; k++) begin
      push_count += TAKE_BITS'(push_valid[k]);
    end
  end

  // free entries take the valid slots of a result in slot order
  always_comb begin
    logic [TAKE_BITS-1:0] free_rank;
    logic [TAKE_BITS-1:0] valid_rank;
    free_rank   = '0;
    valid_rank  = '0;
    push_onehot = '0;
    push_rank   = '0;
    push_source = '0;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (!stash_live_q[e] && free_rank < push_count) begin
        push_onehot[e] = 1'b1;
        push_rank[e]   = free_rank;
        valid_rank     = '0;
        for (int k = 0; k < HARVEST_TAKE; k++) begin
          if (push_valid[k]) begin
            if (valid_rank == free_rank) push_source[e] = SOURCE_BITS'(k);
            valid_rank += 1'b1;
          end
        end
      end
      free_rank += TAKE_BITS'(!stash_live_q[e] && free_rank < push_count);
    end
  end

  always_comb begin
    for (int e = 0; e < STASH_DEPTH; e++) begin
      stash_fenced[e] = fence_drop
                        && stash_q[e].slot[SLOT_BITS-1:D_BITS] == fence_block;
      notice_match[e] = lcache_alloc_line_valid
                        && stash_q[e].slot[SLOT_BITS-1:D_BITS] == lcache_alloc_line.block;
    end
  end

  assign push_evicted = notice_evict && lcache_alloc_harvest.block == lcache_alloc_line.block;

  // oldest resident entry first, else the oldest entry
  always_comb begin
    stash_candidate = |(stash_live_q & stash_resident_q) ? stash_live_q & stash_resident_q
                                                        : stash_live_q;
    stash_pick = '0;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      stash_pick_onehot[e] = stash_candidate[e];
      for (int o = 0; o < STASH_DEPTH; o++) begin
        if (o != e && stash_candidate[o] && stash_older_q[o][e]) stash_pick_onehot[e] = 1'b0;
      end
      stash_pick |= stash_pick_onehot[e] ? STASH_BITS'(e) : '0;
    end
  end

  assign stash_taken  = order_alloc_stash_take ? stash_pick_onehot : '0;
  assign stash_live_d = (stash_live_q & ~stash_taken & ~stash_fenced)
                        | (push_onehot & {STASH_DEPTH{!(fence_drop
                                          && lcache_alloc_harvest.block == fence_block)}});

  // Reserved slots are written with the generation of their next timer.
  always_ff @(posedge clk) begin
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (push_onehot[e]) begin
        stash_q[e].slot <= {lcache_alloc_harvest.block, lcache_alloc_harvest.offset[push_source[e]]};
        stash_q[e].gen  <= lcache_alloc_harvest.gen[push_source[e]] + 1'b1;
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
  // resident unless the eviction of that block is reported in its cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_resident_q <= '0;
    end else begin
      for (int e = 0; e < STASH_DEPTH; e++) begin
        if (push_onehot[e]) begin
          stash_resident_q[e] <= !push_evicted;
        end else if (notice_match[e]) begin
          stash_resident_q[e] <= lcache_alloc_line.resident;
        end
      end
    end
  end

  // Row e holds the entries that e is older than. Entries written in one
  // cycle are ordered by their place in the result.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_older_q <= '0;
    end else begin
      for (int e = 0; e < STASH_DEPTH; e++) begin
        for (int o = 0; o < STASH_DEPTH; o++) begin
          if (push_onehot[e]) begin
            stash_older_q[e][o] <= push_onehot[o] && push_rank[o] > push_rank[e];
          end else if (push_onehot[o]) begin
            stash_older_q[e][o] <= 1'b1;
          end
        end
      end
    end
  end

  assign alloc_order_stash_valid = stash_live_q != '0;
  assign alloc_order_stash       = stash_q[stash_pick];

endmodule
