// ============================================================================
// utm_alloc_checker.sv
// Free-count, fence and stash assertions of the allocator
// ============================================================================

module utm_alloc_checker
  import utm_pkg::*;
#(
    localparam int unsigned ROOT_BITS   = SLOT_BITS + 1,
    localparam int unsigned STASH_BITS  = $clog2(STASH_DEPTH),
    localparam int unsigned INFLIGHT    = STASH_DEPTH / HARVEST_TAKE,
    localparam int unsigned DELTA_BITS  = D_BITS + 2,
    localparam int unsigned CHANGE_BITS = 4
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic                              enable,
    input logic                              init_done,
    input logic                              alloc_order_stash_valid,
    input logic                              order_alloc_stash_take,
    input logic                              alloc_order_full,
    input logic                              alloc_order_harvest_valid,
    input logic                              order_alloc_harvest_ready,
    input harvest_req_t                      alloc_order_harvest,
    input logic                              lcache_alloc_harvest_valid,
    input harvest_rsp_t                      lcache_alloc_harvest,
    input logic                              lcache_alloc_count_valid,
    input count_delta_t                      lcache_alloc_count,
    input logic                              lcache_alloc_fence_valid,
    input fence_notice_t                     lcache_alloc_fence,
    input logic                              sweep_alloc_rd_valid,
    input logic                              alloc_sweep_rd_ready,
    input logic          [ROW_BITS_LEAF-1:0] sweep_alloc_rd_row,
    input logic                              alloc_sweep_rd_valid,
    input logic          [            D-1:0] alloc_sweep_rd_used,

    // allocator state
    input logic [LEVELS-2:0] level_upd_valid_s1,
    input logic [LEVELS-2:0][BLOCK_BITS-1:0] level_upd_node_s1,
    input logic [LEVELS-2:0][ROOT_BITS-1:0] level_upd_before_s1,
    input logic [LEVELS-2:0][ROOT_BITS-1:0] level_upd_after_s1,
    input logic [ROOT_BITS-1:0] root_count_q,
    input stash_slot_t [STASH_DEPTH-1:0] stash_q,
    input logic [STASH_DEPTH-1:0] stash_live_q,
    input logic [STASH_DEPTH-1:0] stash_resident_q,
    input logic [STASH_BITS-1:0] stash_pick,
    input logic [STASH_BITS:0] stash_count_q,
    input logic [$clog2(HARVEST_TAKE+1)-1:0] stage_count_q,
    input logic lcache_alloc_line_valid,
    input line_notice_t lcache_alloc_line,
    input logic [INFLIGHT-1:0] flight_match,
    input logic [INFLIGHT-1:0] flight_valid_q,
    input logic [CHANGE_BITS:0] change_count_q,
    input logic [CHANGE_BITS-1:0] change_head_q,
    input logic [CHANGE_BITS-1:0] change_tail_q,
    input logic [(1<<CHANGE_BITS)-1:0][BLOCK_BITS+DELTA_BITS+1:0] change_q,
    input logic change_valid,
    input logic [BLOCK_BITS-1:0] change_head_block,
    input logic [1:0] change_head_kind,
    input logic [DELTA_BITS-1:0] change_head_value,
    input logic applied_valid_q,
    input logic [BLOCK_BITS-1:0] applied_block_q,
    input logic [DELTA_BITS-1:0] applied_value_q,
    input logic descent_found,
    input logic [BLOCK_BITS-1:0] descent_block,
    input logic req_valid_q,
    input logic req_handover_q,
    input logic req_fenced_q,
    input logic [BLOCK_BITS-1:0] req_block_q,
    input logic descent_busy_q,
    input logic [$clog2(HANDOVER_MAX+1)-1:0] credit_count_q,

    // stash head
    input stash_slot_t alloc_order_stash,

    // stash order, push targets and descent, for the proof invariants
    input logic        [   STASH_DEPTH-1:0]                           head_onehot_q,
    input logic        [   STASH_DEPTH-1:0][         STASH_DEPTH-1:0] stash_older_q,
    input logic        [   STASH_DEPTH-1:0]                           target_valid_q,
    input logic        [   STASH_DEPTH-1:0][$clog2(HARVEST_TAKE)-1:0] target_rank_q,
    input stash_slot_t [  HARVEST_TAKE-1:0]                           stage_slot_q,
    input logic        [    BLOCK_BITS-1:0]                           stage_block_q,
    input logic                                                       descent_read_q,
    input logic                                                       descent_wait_q,
    input logic        [$clog2(LEVELS)-1:0]                           descent_level_q,
    input logic                                                       descent_line_mode_q
);

  localparam int unsigned LAST = LEVELS - 1;
  localparam logic [1:0] CHANGE_FENCE = 2'd1;
  localparam logic [1:0] CHANGE_UNFENCE = 2'd2;
  localparam logic [ROOT_BITS-1:0] FENCED = ROOT_BITS'({(D_BITS + 1) {1'b1}});

  default clocking cb @(posedge clk);
  endclocking

  // assertions wait for a first reset
  logic reset_seen_q;

  utm_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen_q)
  );

  default disable iff (!rst_n || !reset_seen_q);

  // --------------------------------------------------------------------------
  // Notice reference
  // --------------------------------------------------------------------------

  // Every notice is taken in arrival order, the delta ahead of a fence notice
  // of the same cycle. The tree must agree whenever no change is under way.
  logic [ROOT_BITS-1:0] root_raw_q;
  logic [   BLOCKS-1:0] fenced_raw_q;
  logic [     D_BITS:0] free_raw_q   [BLOCKS];
  logic                 tree_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_raw_q   <= ROOT_BITS'(1) << SLOT_BITS;
      fenced_raw_q <= '0;
      for (int b = 0; b < BLOCKS; b++) begin
        free_raw_q[b] <= (D_BITS + 1)'(D);
      end
    end else if (init_done) begin
      logic [ROOT_BITS-1:0] root;
      logic [   BLOCKS-1:0] fenced;
      logic [     D_BITS:0] count;
      root   = root_raw_q;
      fenced = fenced_raw_q;
      count  = '0;
      if (lcache_alloc_count_valid && !fenced[lcache_alloc_count.block]) begin
        count = free_raw_q[lcache_alloc_count.block];
        count = lcache_alloc_count.dec ? count - lcache_alloc_count.amount
                                       : count + lcache_alloc_count.amount;
        root  = lcache_alloc_count.dec ? root - ROOT_BITS'(lcache_alloc_count.amount)
                                       : root + ROOT_BITS'(lcache_alloc_count.amount);
        free_raw_q[lcache_alloc_count.block] <= count;
      end
      if (lcache_alloc_fence_valid) begin
        if (!(lcache_alloc_count_valid && lcache_alloc_count.block == lcache_alloc_fence.block)) begin
          count = free_raw_q[lcache_alloc_fence.block];
        end
        if (!fenced[lcache_alloc_fence.block]) begin
          root = root - ROOT_BITS'(count);
        end
        if (!lcache_alloc_fence.fenced) begin
          root = root + ROOT_BITS'(lcache_alloc_fence.free_count);
          free_raw_q[lcache_alloc_fence.block] <= lcache_alloc_fence.free_count;
        end else if (!fenced[lcache_alloc_fence.block]) begin
          free_raw_q[lcache_alloc_fence.block] <= count;
        end
        fenced[lcache_alloc_fence.block] = lcache_alloc_fence.fenced;
      end
      root_raw_q   <= root;
      fenced_raw_q <= fenced;
    end
  end

  assign tree_idle = change_count_q == '0 && !level_upd_valid_s1[LAST-1] && !applied_valid_q;

  // --------------------------------------------------------------------------
  // Tree reference
  // --------------------------------------------------------------------------

  // Each level's reference follows that level's own input, so that the read,
  // forwarding and write of every level are checked. The last level's
  // reference also gives the change it must pass up.
  logic [ ROOT_BITS-1:0] root_ref_q;
  logic [    LEVELS-2:0] level_mismatch;
  logic [           1:0] expect_valid_q;
  logic [DELTA_BITS-1:0] expect_value_q [2];
  logic [BLOCK_BITS-1:0] expect_block_q [2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_ref_q <= ROOT_BITS'(1) << SLOT_BITS;
    end else if (applied_valid_q) begin
      root_ref_q <= root_ref_q + ROOT_BITS'($signed(applied_value_q));
    end
  end

  for (genvar l = 1; l < LEVELS; l++) begin : g_level
    localparam int unsigned NODES = 1 << (l * D_BITS);
    localparam int unsigned NODE_BITS = l * D_BITS;
    localparam int unsigned SHIFT = (LEVELS - 1 - l) * D_BITS;
    localparam logic [ROOT_BITS-1:0] FULL = ROOT_BITS'(1) << ((LEVELS - l) * D_BITS);

    logic [ ROOT_BITS-1:0] count_ref_q [NODES];
    logic                  input_valid;
    logic [BLOCK_BITS-1:0] input_block;
    logic [ NODE_BITS-1:0] input_node;

    assign input_valid = (l == LAST) ? change_valid : applied_valid_q;
    assign input_block = (l == LAST) ? change_head_block : applied_block_q;
    assign input_node  = NODE_BITS'(input_block >> SHIFT);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int n = 0; n < NODES; n++) begin
          count_ref_q[n] <= FULL;
        end
      end else if (input_valid) begin
        if (l != LAST) begin
          count_ref_q[input_node] <= count_ref_q[input_node] + ROOT_BITS'($signed(applied_value_q));
        end else if (change_head_kind == CHANGE_FENCE) begin
          count_ref_q[input_node] <= FENCED;
        end else if (change_head_kind == CHANGE_UNFENCE) begin
          count_ref_q[input_node] <= ROOT_BITS'(change_head_value[D_BITS:0]);
        end else if (count_ref_q[input_node] != FENCED) begin
          count_ref_q[input_node] <= count_ref_q[input_node] +
              ROOT_BITS'($signed(change_head_value));
        end
      end
    end

    if (l == LAST) begin : g_expect
      logic [ ROOT_BITS-1:0] old;
      logic [DELTA_BITS-1:0] value;

      assign old = count_ref_q[input_node];

      always_comb begin
        if (change_head_kind == CHANGE_FENCE) begin
          value = (old == FENCED) ? '0 : -DELTA_BITS'(old);
        end else if (change_head_kind == CHANGE_UNFENCE) begin
          value = change_head_value - ((old == FENCED) ? '0 : DELTA_BITS'(old));
        end else begin
          value = (old == FENCED) ? '0 : change_head_value;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          expect_valid_q <= '0;
        end else begin
          expect_valid_q <= {expect_valid_q[0], change_valid && value != '0};
        end
      end

      always_ff @(posedge clk) begin
        expect_value_q[0] <= value;
        expect_block_q[0] <= change_head_block;
        expect_value_q[1] <= expect_value_q[0];
        expect_block_q[1] <= expect_block_q[0];
      end
    end

    assign level_mismatch[l-1] = level_upd_valid_s1[l-1]
                                 && level_upd_after_s1[l-1] != count_ref_q[level_upd_node_s1[l-1][NODE_BITS-1:0]];

    a_count_range :
    assert property (level_upd_valid_s1[l-1] |-> level_upd_after_s1[l-1] <= FULL
                     || (l == LAST && level_upd_after_s1[l-1] == FENCED))
    else $error("level %0d count %0d above %0d", l, level_upd_after_s1[l-1], FULL);

    a_count_no_wrap :
    assert property (level_upd_valid_s1[l-1] && level_upd_before_s1[l-1] != FENCED
                     && level_upd_after_s1[l-1] != FENCED
                     && level_upd_after_s1[l-1] > level_upd_before_s1[l-1]
                     |-> level_upd_after_s1[l-1] - level_upd_before_s1[l-1] <= ROOT_BITS'(D))
    else $error("level %0d count went below zero", l);
  end

  // --------------------------------------------------------------------------
  // Change queue
  // --------------------------------------------------------------------------

  // Each block's count as the last level has applied it, followed by the
  // changes of that block still queued, ends at the notice reference. The
  // blocks checked are those in the queue and the one that left it last, so
  // that the check stays cheap at the full block count.
  localparam int unsigned CHANGE_WIDTH = BLOCK_BITS + DELTA_BITS + 2;
  localparam int unsigned CHANGE_DEPTH = 1 << CHANGE_BITS;

  function automatic logic [CHANGE_WIDTH-1:0] queued(int position);
    return change_q[CHANGE_BITS'(change_head_q+CHANGE_BITS'(position))];
  endfunction

  logic                  popped_valid_q;
  logic [BLOCK_BITS-1:0] popped_block_q;
  logic [CHANGE_DEPTH:0] queue_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_valid_q <= 1'b0;
    end else begin
      popped_valid_q <= change_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (change_valid) begin
      popped_block_q <= change_head_block;
    end
  end

  always_comb begin
    for (int c = 0; c <= CHANGE_DEPTH; c++) begin
      logic [BLOCK_BITS-1:0] block;
      logic [ ROOT_BITS-1:0] count;
      logic                  checked;
      checked = (c < CHANGE_DEPTH) ? c < 32'(change_count_q) : popped_valid_q;
      block   = (c < CHANGE_DEPTH) ? queued(c) [CHANGE_WIDTH-1-:BLOCK_BITS] : popped_block_q;
      count   = g_level[LAST].count_ref_q[block];
      for (int i = 0; i < CHANGE_DEPTH; i++) begin
        logic [CHANGE_WIDTH-1:0] change;
        logic [             1:0] kind;
        logic [  DELTA_BITS-1:0] value;
        change = queued(i);
        kind   = change[DELTA_BITS+:2];
        value  = change[DELTA_BITS-1:0];
        if (i < 32'(change_count_q) && change[CHANGE_WIDTH-1-:BLOCK_BITS] == block) begin
          if (kind == CHANGE_FENCE) begin
            count = FENCED;
          end else if (kind == CHANGE_UNFENCE) begin
            count = ROOT_BITS'(value[D_BITS:0]);
          end else if (count != FENCED) begin
            count = count + ROOT_BITS'($signed(value));
          end
        end
      end
      queue_wrong[c] = checked
                       && count != (fenced_raw_q[block] ? FENCED : ROOT_BITS'(free_raw_q[block]));
    end
  end

  a_change_pointers :
  assert property (32'(change_count_q) <= (1 << CHANGE_BITS)
                   && change_tail_q == change_head_q + CHANGE_BITS'(change_count_q))
  else $error("change queue pointers disagree with its count");

  a_change_queue :
  assert property (!init_done || queue_wrong == '0)
  else $error("applied counts and queued changes disagree with the notices (%b)", queue_wrong);

  // --------------------------------------------------------------------------
  // Stash
  // --------------------------------------------------------------------------

  logic [STASH_DEPTH-1:0] stash_live;
  logic [STASH_DEPTH-1:0] stash_fenced;
  logic                   stash_duplicate;

  always_comb begin
    for (int e = 0; e < STASH_DEPTH; e++) begin
      stash_live[e]   = stash_live_q[e];
      stash_fenced[e] = stash_live[e] && fenced_raw_q[stash_q[e].slot[SLOT_BITS-1:D_BITS]];
    end
    stash_duplicate = 1'b0;
    for (int a = 0; a < STASH_DEPTH; a++) begin
      for (int b = a + 1; b < STASH_DEPTH; b++) begin
        if (stash_live[a] && stash_live[b] && stash_q[a].slot == stash_q[b].slot) begin
          stash_duplicate = 1'b1;
        end
      end
    end
  end

  // Residency of every block as the line notices tell it
  logic [     BLOCKS-1:0] resident_raw_q;
  logic [STASH_DEPTH-1:0] stash_resident_ref;
  logic [STASH_DEPTH-1:0] stash_resident_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resident_raw_q <= '0;
    end else if (lcache_alloc_line_valid) begin
      resident_raw_q[lcache_alloc_line.block] <= lcache_alloc_line.resident;
    end
  end

  always_comb begin
    for (int e = 0; e < STASH_DEPTH; e++) begin
      stash_resident_ref[e]   = resident_raw_q[stash_q[e].slot[SLOT_BITS-1:D_BITS]];
      stash_resident_wrong[e] = stash_live_q[e] && stash_resident_q[e] != stash_resident_ref[e];
    end
  end

  // --------------------------------------------------------------------------
  // Sweep reads
  // --------------------------------------------------------------------------

  // Each read is answered two cycles later. Its answer is checked against
  // the notice reference when the tree was idle at the read.
  logic [  1:0] sweep_read_q;
  logic [  1:0] sweep_exact_q;
  logic [D-1:0] sweep_expect_q[2];
  logic [D-1:0] sweep_expect;
  logic         sweep_fire;

  assign sweep_fire = sweep_alloc_rd_valid && alloc_sweep_rd_ready;

  always_comb begin
    for (int i = 0; i < D; i++) begin
      logic [BLOCK_BITS-1:0] block;
      block           = BLOCK_BITS'({sweep_alloc_rd_row, D_BITS'(i)});
      sweep_expect[i] = fenced_raw_q[block] || free_raw_q[block] != (D_BITS + 1)'(D);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_read_q  <= '0;
      sweep_exact_q <= '0;
    end else begin
      sweep_read_q <= {sweep_read_q[0], sweep_fire};
      sweep_exact_q <= {
        sweep_exact_q[0], tree_idle && !lcache_alloc_count_valid && !lcache_alloc_fence_valid
      };
    end
  end

  always_ff @(posedge clk) begin
    sweep_expect_q[0] <= sweep_expect;
    sweep_expect_q[1] <= sweep_expect_q[0];
  end

  // --------------------------------------------------------------------------
  // Enable
  // --------------------------------------------------------------------------

  logic enable_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_seen_q <= 1'b0;
    end else if (enable) begin
      enable_seen_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_quiet_before_enable :
  assert property (alloc_order_harvest_valid |-> enable_seen_q)
  else $error("harvest asked for before ENABLE was set");

  a_no_delta_in_init :
  assert property (!init_done |-> !lcache_alloc_count_valid && !lcache_alloc_harvest_valid
                                  && !lcache_alloc_fence_valid)
  else $error("leaf result before the initialization walk ended");

  a_counts_exact :
  assert property (level_mismatch == '0)
  else $error("free count differs from the reference count");

  a_applied :
  assert property (applied_valid_q == expect_valid_q[1]
                   && (!applied_valid_q || (applied_value_q == expect_value_q[1]
                                            && applied_block_q == expect_block_q[1])))
  else $error("last level passed up a wrong change");

  a_root_exact :
  assert property (root_count_q == root_ref_q)
  else $error("root count %0d, reference %0d", root_count_q, root_ref_q);

  a_root_raw :
  assert property (tree_idle |-> root_count_q == root_raw_q)
  else $error("root count %0d with the tree idle, notices give %0d", root_count_q, root_raw_q);

  a_root_range :
  assert property (root_count_q <= (ROOT_BITS'(1) << SLOT_BITS))
  else $error("root count above the number of slots");

  a_change_room :
  assert property (32'(change_count_q) + 32'(lcache_alloc_count_valid)
                   + 32'(lcache_alloc_fence_valid) <= 16 + 32'(change_valid))
  else $error("count change queue overflow");

  a_stash_bound :
  assert property (32'(stash_count_q) + 32'(stage_count_q) <= STASH_DEPTH)
  else $error("stash overflow");

  a_stash_residency :
  assert property (stash_resident_wrong == '0)
  else $error("stash residency differs from the line notices");

  a_stash_resident_first :
  assert property (alloc_order_stash_valid && !stash_resident_ref[stash_pick]
                   |-> (stash_live_q & stash_resident_ref) == '0)
  else $error("stash offers an evicted block's slot while a resident one waits");

  // Checked at every cycle rather than at the request, because the room taken
  // by a request stays held until its result or its fence notice.
  a_harvest_room :
  assert property (32'(stash_count_q) + 32'(stage_count_q) + 32'(credit_count_q)
                   + HARVEST_TAKE * (32'($countones(
      flight_valid_q
  )) + 32'(req_valid_q && !req_handover_q) + 32'(descent_busy_q)) <= STASH_DEPTH)
  else $error("harvest asked for beyond the stash room");

  // --------------------------------------------------------------------------
  // Stash and descent invariants of the proofs
  // --------------------------------------------------------------------------

  function automatic logic [STASH_DEPTH-1:0] head_ref(
      logic [STASH_DEPTH-1:0] live, logic [STASH_DEPTH-1:0] resident,
      logic [STASH_DEPTH-1:0][STASH_DEPTH-1:0] older);
    logic [STASH_DEPTH-1:0] candidate;
    candidate = |(live & resident) ? live & resident : live;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      head_ref[e] = candidate[e];
      for (int o = 0; o < STASH_DEPTH; o++) begin
        if (o != e && candidate[o] && older[o][e]) head_ref[e] = 1'b0;
      end
    end
  endfunction

  logic [  STASH_BITS:0] live_count;
  logic [ STASH_DEPTH:0] live_rank_seen;
  logic                  older_clash;
  logic [HARVEST_TAKE:0] target_rank_seen;
  logic [           3:0] target_count;
  logic                  stage_wrong;

  always_comb begin
    live_count     = '0;
    live_rank_seen = '0;
    older_clash    = 1'b0;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      logic [STASH_BITS:0] rank;
      live_count += (STASH_BITS + 1)'(stash_live_q[e]);
      rank = '0;
      for (int o = 0; o < STASH_DEPTH; o++) begin
        if (o != e && stash_live_q[o] && stash_live_q[e]) begin
          rank += (STASH_BITS + 1)'(stash_older_q[o][e]);
          if (stash_older_q[o][e] == stash_older_q[e][o]) older_clash = 1'b1;
        end
      end
      if (stash_live_q[e]) live_rank_seen[rank] = 1'b1;
    end
    target_rank_seen = '0;
    target_count     = '0;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (target_valid_q[e]) begin
        target_rank_seen[32'(target_rank_q[e])] = 1'b1;
        target_count += 4'd1;
      end
    end
    stage_wrong = 32'(stage_count_q) > HARVEST_TAKE;
    for (int r = 0; r < HARVEST_TAKE; r++) begin
      if (r < 32'(stage_count_q)) begin
        if (stage_slot_q[r].slot[SLOT_BITS-1:D_BITS] != stage_block_q) stage_wrong = 1'b1;
        for (int e = 0; e < STASH_DEPTH; e++) begin
          if (stash_live_q[e] && stash_q[e].slot == stage_slot_q[r].slot) stage_wrong = 1'b1;
        end
        for (int t = 0; t < r; t++) begin
          if (stage_slot_q[t].slot == stage_slot_q[r].slot) stage_wrong = 1'b1;
        end
      end
    end
  end

  a_stash_count :
  assert property (stash_count_q == live_count)
  else $error("stash count disagrees with the live entries");

  // The age rows order the live entries strictly and totally exactly when
  // the ranks are distinct.
  a_stash_age :
  assert property (!older_clash && live_rank_seen == (STASH_DEPTH + 1)'((1 << live_count) - 1))
  else $error("stash age rows do not order the live entries");

  a_stash_head :
  assert property (head_onehot_q == head_ref(stash_live_q, stash_resident_q, stash_older_q))
  else $error("registered stash head is not the oldest resident live entry");

  a_stash_targets :
  assert property ((target_valid_q & stash_live_q) == '0
                   && target_rank_seen == (HARVEST_TAKE + 1)'((1 << target_count) - 1)
                   && 32'(target_count) >= 32'(stage_count_q))
  else $error("push targets overlap live entries or cannot take the staged slots");

  a_stage_slots :
  assert property (!stage_wrong)
  else $error("staged slots repeat, leave their block or sit in the stash");

  a_descent :
  assert property (!(req_valid_q && descent_busy_q) && descent_read_q == descent_wait_q
                   && (!descent_wait_q || descent_busy_q)
                   && descent_level_q != '0 && 32'(descent_level_q) < LEVELS
                   && (!descent_line_mode_q || 32'(descent_level_q) == LEVELS - 1))
  else $error("descent state out of step");

  a_req_fenced :
  assert property (req_valid_q && !req_handover_q && req_fenced_q |-> fenced_raw_q[req_block_q])
  else $error("request marked fenced while block %0d is open", req_block_q);

  a_stash_unique :
  assert property (!stash_duplicate)
  else $error("one slot held twice in the stash");

  a_stash_not_fenced :
  assert property (stash_fenced == '0)
  else $error("stash holds a slot of a fenced block");

  a_head_live :
  assert property (alloc_order_stash_valid |-> !fenced_raw_q[stash_q[stash_pick].slot[SLOT_BITS-1:D_BITS]])
  else $error("stash head offered from a fenced block");

  a_harvest_not_fenced :
  assert property (descent_found && tree_idle |-> !fenced_raw_q[descent_block])
  else $error("harvest picked fenced block %0d", descent_block);

  a_full_when_fenced :
  assert property (tree_idle && root_raw_q == '0 && stash_count_q == '0 && stage_count_q == '0
                   && !(req_valid_q && !req_handover_q) && !descent_busy_q && flight_valid_q == '0
                   |-> alloc_order_full)
  else $error("no free slot outside fenced blocks, and FULL is low");

  a_take_valid :
  assert property (order_alloc_stash_take |-> alloc_order_stash_valid)
  else $error("stash taken while empty");

  a_full_empty :
  assert property (alloc_order_full |-> !alloc_order_stash_valid)
  else $error("full while the stash holds a slot");

  a_harvest_stable :
  assert property (alloc_order_harvest_valid && !order_alloc_harvest_ready |=>
                   alloc_order_harvest_valid && $stable(
      alloc_order_harvest
  ))
  else $error("harvest request changed while stalled");

  a_harvest_known :
  assert property (lcache_alloc_harvest_valid && !lcache_alloc_harvest.handover
                   |-> flight_match != '0
                   || (fenced_raw_q[lcache_alloc_harvest.block] && lcache_alloc_harvest.valid == '0))
  else
    $error(
        "harvest result for block %0d, which has no harvest in flight", lcache_alloc_harvest.block
    );

  a_sweep_rd_stable :
  assert property (sweep_alloc_rd_valid && !alloc_sweep_rd_ready |=>
                   sweep_alloc_rd_valid && $stable(
      sweep_alloc_rd_row
  ))
  else $error("sweep read changed while stalled");

  a_sweep_rd_answer :
  assert property (alloc_sweep_rd_valid == sweep_read_q[1])
  else $error("sweep read answered out of turn");

  a_sweep_rd_used :
  assert property (alloc_sweep_rd_valid && sweep_exact_q[1] |-> alloc_sweep_rd_used == sweep_expect_q[1])
  else $error("sweep read answered %b, reference %b", alloc_sweep_rd_used, sweep_expect_q[1]);

  a_sweep_rd_progress :
  assert property ($rose(sweep_alloc_rd_valid) |-> ##[0:16] alloc_sweep_rd_ready)
  else $error("sweep read not served within 16 cycles");

  a_credit_known :
  assert property (lcache_alloc_harvest_valid && lcache_alloc_harvest.handover
                   |-> credit_count_q != '0)
  else $error("handover from block %0d without a credit out", lcache_alloc_harvest.block);

  a_credit_bound :
  assert property (32'(credit_count_q) <= HANDOVER_MAX)
  else $error("more than HANDOVER_MAX handover credits out");

  a_handover_one :
  assert property (lcache_alloc_harvest_valid && lcache_alloc_harvest.handover
                   |-> lcache_alloc_harvest.valid[HARVEST_TAKE-1:1] == '0)
  else $error("handover of more than one slot");

  a_handover_not_fenced :
  assert property (lcache_alloc_harvest_valid && lcache_alloc_harvest.handover
                   && lcache_alloc_harvest.valid[0] |-> !fenced_raw_q[lcache_alloc_harvest.block])
  else $error("handover of a slot of fenced block %0d", lcache_alloc_harvest.block);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_back_to_back :
  cover property (lcache_alloc_count_valid ##1 lcache_alloc_count_valid && $stable(
      lcache_alloc_count.block
  ));

  c_full :
  cover property (alloc_order_full);

  c_stash_full :
  cover property (32'(stash_count_q) == STASH_DEPTH);

  c_fence_with_delta :
  cover property (lcache_alloc_fence_valid && lcache_alloc_count_valid);

  c_stash_evicted_kept :
  cover property (alloc_order_stash_valid && stash_resident_q[stash_pick]
                  && (stash_live_q & ~stash_resident_q) != '0);

  c_stash_drop :
  cover property (lcache_alloc_fence_valid && lcache_alloc_fence.fenced && stash_count_q != '0);

  c_sweep_wait :
  cover property (sweep_alloc_rd_valid && !alloc_sweep_rd_ready);

  c_handover :
  cover property (lcache_alloc_harvest_valid && lcache_alloc_harvest.handover
                  && lcache_alloc_harvest.valid[0]);

  c_handover_fenced :
  cover property (lcache_alloc_harvest_valid && lcache_alloc_harvest.handover
                  && fenced_raw_q[lcache_alloc_harvest.block]);

  // --------------------------------------------------------------------------
  // Reserved slots, stash offer, full and progress
  // --------------------------------------------------------------------------

  // Every slot that a harvest result names is RESERVED in the leaf, until a
  // START takes it or the fence clear of its block frees the whole block. A
  // slot dropped from the stash at a fence stays RESERVED until that clear.
  logic [          D-1:0] reserved_q       [BLOCKS];
  logic [STASH_DEPTH-1:0] stash_unreserved;

  logic [ BLOCK_BITS-1:0] take_block;
  logic [     D_BITS-1:0] take_offset;

  assign take_block  = alloc_order_stash.slot[SLOT_BITS-1:D_BITS];
  assign take_offset = alloc_order_stash.slot[D_BITS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BLOCKS; b++) begin
        reserved_q[b] <= '0;
      end
    end else begin
      if (lcache_alloc_fence_valid && !lcache_alloc_fence.fenced) begin
        reserved_q[lcache_alloc_fence.block] <= '0;
      end
      if (lcache_alloc_harvest_valid) begin
        for (int k = 0; k < HARVEST_TAKE; k++) begin
          if (lcache_alloc_harvest.valid[k]) begin
            reserved_q[lcache_alloc_harvest.block][lcache_alloc_harvest.offset[k]] <= 1'b1;
          end
        end
      end
      if (order_alloc_stash_take) begin
        reserved_q[take_block][take_offset] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < STASH_DEPTH; e++) begin
      logic [BLOCK_BITS-1:0] block;
      logic [    D_BITS-1:0] offset;
      block               = stash_q[e].slot[SLOT_BITS-1:D_BITS];
      offset              = stash_q[e].slot[D_BITS-1:0];
      stash_unreserved[e] = stash_live_q[e] && !reserved_q[block][offset];
    end
  end

  // RESERVED slots outside fenced blocks. A fence notice takes its block's
  // slots out of the count, whether it fences the block or frees it, and
  // slots that join a block fenced in the same cycle are not counted.
  logic [SLOT_BITS:0] open_q;
  logic [SLOT_BITS:0] open_next;

  always_comb begin
    logic fence_block;
    logic fence_next;
    open_next = open_q;
    if (lcache_alloc_fence_valid && !fenced_raw_q[lcache_alloc_fence.block]) begin
      open_next -= (SLOT_BITS + 1)'($countones(reserved_q[lcache_alloc_fence.block]));
    end
    fence_block = lcache_alloc_fence_valid
                  && lcache_alloc_fence.block == lcache_alloc_harvest.block;
    fence_next = fence_block ? lcache_alloc_fence.fenced : fenced_raw_q[lcache_alloc_harvest.block];
    if (lcache_alloc_harvest_valid && !fence_next) begin
      for (int k = 0; k < HARVEST_TAKE; k++) begin
        if (lcache_alloc_harvest.valid[k]
            && !reserved_q[lcache_alloc_harvest.block][lcache_alloc_harvest.offset[k]]) begin
          open_next += 1'b1;
        end
      end
    end
    fence_block = lcache_alloc_fence_valid && lcache_alloc_fence.block == take_block;
    if (order_alloc_stash_take && !fence_block && !fenced_raw_q[take_block]
        && reserved_q[take_block][take_offset]) begin
      open_next -= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_next;
    end
  end

  // Cycles in a row with free slots, an empty stash, no harvest asked for
  // or in flight and no leaf result. The bound covers a descent through
  // every level behind a count change still on its way to the root.
  localparam int unsigned PROGRESS = 2 * LEVELS + 4;

  logic [7:0] idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else if (!init_done || !enable_seen_q || root_count_q == '0 || alloc_order_stash_valid
                 || alloc_order_harvest_valid || flight_valid_q != '0 || lcache_alloc_count_valid
                 || lcache_alloc_fence_valid || stash_count_q != '0) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  a_stash_reserved :
  assert property (stash_unreserved == '0)
  else $error("stash holds a slot that is not RESERVED (entries %b)", $sampled(stash_unreserved));

  a_stash_offer :
  assert property (alloc_order_stash_valid == (stash_live_q != '0)
                   && (!alloc_order_stash_valid || stash_live_q[stash_pick]))
  else $error("stash offer differs from its live entries");

  a_full :
  assert property (alloc_order_full |-> root_raw_q == '0 && open_q == '0
                                       && !alloc_order_stash_valid)
  else
    $error(
        "FULL while %0d slots outside fenced blocks are free and %0d RESERVED", root_raw_q, open_q
    );

  a_reserved_kept :
  assert property (32'(open_q) == 32'(stash_count_q) + 32'(stage_count_q))
  else
    $error(
        "%0d RESERVED slots outside fenced blocks, %0d held",
        open_q,
        32'(stash_count_q) + 32'(stage_count_q)
    );

  a_progress :
  assert property (32'(idle_q) <= PROGRESS)
  else $error("no harvest asked for in %0d cycles with free slots and an empty stash", idle_q);

endmodule

bind utm_alloc utm_alloc_checker u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .enable                    (enable),
    .init_done                 (init_done),
    .alloc_order_stash_valid   (alloc_order_stash_valid),
    .order_alloc_stash_take    (order_alloc_stash_take),
    .alloc_order_full          (alloc_order_full),
    .alloc_order_harvest_valid (alloc_order_harvest_valid),
    .order_alloc_harvest_ready (order_alloc_harvest_ready),
    .alloc_order_harvest       (alloc_order_harvest),
    .lcache_alloc_harvest_valid(lcache_alloc_harvest_valid),
    .lcache_alloc_harvest      (lcache_alloc_harvest),
    .lcache_alloc_count_valid  (lcache_alloc_count_valid),
    .lcache_alloc_count        (lcache_alloc_count),
    .lcache_alloc_fence_valid  (lcache_alloc_fence_valid),
    .lcache_alloc_fence        (lcache_alloc_fence),
    .sweep_alloc_rd_valid      (sweep_alloc_rd_valid),
    .alloc_sweep_rd_ready      (alloc_sweep_rd_ready),
    .sweep_alloc_rd_row        (sweep_alloc_rd_row),
    .alloc_sweep_rd_valid      (alloc_sweep_rd_valid),
    .alloc_sweep_rd_used       (alloc_sweep_rd_used),
    .level_upd_valid_s1        (level_upd_valid_s1),
    .level_upd_node_s1         (level_upd_node_s1),
    .level_upd_before_s1       (level_upd_before_s1),
    .level_upd_after_s1        (level_upd_after_s1),
    .root_count_q              (root_count_q),
    .stash_q                   (stash_q),
    .stash_live_q              (stash_live_q),
    .stash_resident_q          (stash_resident_q),
    .stash_pick                (stash_pick),
    .stash_count_q             (stash_count_q),
    .stage_count_q             (stage_count_q),
    .lcache_alloc_line_valid   (lcache_alloc_line_valid),
    .lcache_alloc_line         (lcache_alloc_line),
    .flight_match              (flight_match),
    .flight_valid_q            (flight_valid_q),
    .change_count_q            (change_count_q),
    .change_head_q             (change_head_q),
    .change_tail_q             (change_tail_q),
    .change_q                  (change_q),
    .change_valid              (change_valid),
    .change_head_block         (change_head.block),
    .change_head_kind          (change_head.kind),
    .change_head_value         (change_head.value),
    .applied_valid_q           (applied_valid_q),
    .applied_block_q           (applied_block_q),
    .applied_value_q           (applied_value_q),
    .descent_found             (descent_found),
    .descent_block             (descent_block),
    .req_valid_q               (req_valid_q),
    .req_handover_q            (req_handover_q),
    .req_fenced_q              (req_fenced_q),
    .req_block_q               (req_block_q),
    .descent_busy_q            (descent_busy_q),
    .credit_count_q            (credit_count_q),
    .alloc_order_stash         (alloc_order_stash),
    .head_onehot_q             (u_stash.head_onehot_q),
    .stash_older_q             (u_stash.stash_older_q),
    .target_valid_q            (u_stash.target_valid_q),
    .target_rank_q             (u_stash.target_rank_q),
    .stage_slot_q              (stage_slot_q),
    .stage_block_q             (u_stash.stage_block_q),
    .descent_read_q            (descent_read_q),
    .descent_wait_q            (descent_wait_q),
    .descent_level_q           (descent_level_q),
    .descent_line_mode_q       (descent_line_mode_q)
);
