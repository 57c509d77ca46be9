// ============================================================================
// utm_alloc.sv
// Free-count tree, slot stash and harvest requests
// ============================================================================

module utm_alloc
  import utm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    output logic init_done,

    // window
    output logic         alloc_order_stash_valid,
    output stash_slot_t  alloc_order_stash,
    input  logic         order_alloc_stash_take,
    output logic         alloc_order_full,
    output logic         alloc_order_harvest_valid,
    input  logic         order_alloc_harvest_ready,
    output harvest_req_t alloc_order_harvest,

    // leaf cache
    input logic          lcache_alloc_harvest_valid,
    input harvest_rsp_t  lcache_alloc_harvest,
    input logic          lcache_alloc_count_valid,
    input count_delta_t  lcache_alloc_count,
    input logic          lcache_alloc_line_valid,
    input line_notice_t  lcache_alloc_line,
    input logic          lcache_alloc_fence_valid,
    input fence_notice_t lcache_alloc_fence,

    // sweep reads of the leaf-block counts
    input  logic                     sweep_alloc_rd_valid,
    output logic                     alloc_sweep_rd_ready,
    input  logic [ROW_BITS_LEAF-1:0] sweep_alloc_rd_row,
    output logic                     alloc_sweep_rd_valid,
    output logic [            D-1:0] alloc_sweep_rd_used
);

  localparam int unsigned ROOT_BITS = SLOT_BITS + 1;
  localparam int unsigned INIT_ROWS = 1 << ((LEVELS - 2) * D_BITS);
  localparam int unsigned INIT_BITS = (LEVELS > 2) ? (LEVELS - 2) * D_BITS : 1;
  localparam int unsigned STASH_BITS = $clog2(STASH_DEPTH);
  localparam int unsigned TAKE_BITS = $clog2(HARVEST_TAKE + 1);
  localparam int unsigned INFLIGHT = STASH_DEPTH / HARVEST_TAKE;
  localparam int unsigned INFLIGHT_BITS = $clog2(INFLIGHT + 1);
  localparam int unsigned LEVEL_BITS = $clog2(LEVELS);
  localparam int unsigned DELTA_BITS = D_BITS + 2;
  localparam int unsigned LAST = LEVELS - 1;
  localparam int unsigned CHANGE_DEPTH = 16;
  localparam int unsigned CHANGE_BITS = $clog2(CHANGE_DEPTH);

  localparam logic [1:0] CHANGE_ADD = 2'd0;
  localparam logic [1:0] CHANGE_FENCE = 2'd1;
  localparam logic [1:0] CHANGE_UNFENCE = 2'd2;

  localparam int unsigned CREDIT_BITS = $clog2(HANDOVER_MAX + 1);

  typedef struct packed {
    logic [BLOCK_BITS-1:0] block;
    logic [1:0]            kind;
    logic [DELTA_BITS-1:0] value;
  } change_t;

  if (STASH_DEPTH != (1 << STASH_BITS)) begin : g_bad_stash
    $error("STASH_DEPTH must be a power of two");
  end

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------

  // Every row of every level is written full, the largest level setting the
  // length of the walk.
  logic                 init_done_q;
  logic [INIT_BITS-1:0] init_row_q;
  logic                 init_valid;

  assign init_valid = !init_done_q;
  assign init_done  = init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (init_valid) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == INIT_BITS'(INIT_ROWS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Change queue
  // --------------------------------------------------------------------------

  // Count deltas and fence notices can arrive in one cycle, and the tree
  // takes one change a cycle. Both wait in one queue, so changes of a block
  // are applied in arrival order, the delta ahead of the notice.
  change_t [CHANGE_DEPTH-1:0] change_q;
  logic    [ CHANGE_BITS-1:0] change_head_q;
  logic    [ CHANGE_BITS-1:0] change_tail_q;
  logic    [   CHANGE_BITS:0] change_count_q;
  logic                       delta_valid;
  logic                       fence_valid;
  logic                       fence_drop;
  logic                       change_valid;
  change_t                    change_head;
  change_t                    delta_change;
  change_t                    fence_change;
  logic    [ CHANGE_BITS-1:0] fence_position;

  assign delta_valid = lcache_alloc_count_valid && init_done_q;
  assign fence_valid = lcache_alloc_fence_valid && init_done_q;
  assign fence_drop = fence_valid && lcache_alloc_fence.fenced;

  assign delta_change.block = lcache_alloc_count.block;
  assign delta_change.kind = CHANGE_ADD;
  assign delta_change.value = lcache_alloc_count.dec ? -DELTA_BITS'(lcache_alloc_count.amount)
                                                     : DELTA_BITS'(lcache_alloc_count.amount);
  assign fence_change.block = lcache_alloc_fence.block;
  assign fence_change.kind = lcache_alloc_fence.fenced ? CHANGE_FENCE : CHANGE_UNFENCE;
  assign fence_change.value = DELTA_BITS'(lcache_alloc_fence.free_count);
  assign fence_position = change_tail_q + CHANGE_BITS'(delta_valid);

  assign change_valid = change_count_q != '0;
  assign change_head = change_q[change_head_q];

  always_ff @(posedge clk) begin
    if (delta_valid) begin
      change_q[change_tail_q] <= delta_change;
    end
    if (fence_valid) begin
      change_q[fence_position] <= fence_change;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_head_q  <= '0;
      change_tail_q  <= '0;
      change_count_q <= '0;
    end else begin
      change_tail_q <= change_tail_q + CHANGE_BITS'(delta_valid) + CHANGE_BITS'(fence_valid);
      change_head_q <= change_head_q + CHANGE_BITS'(change_valid);
      change_count_q <= change_count_q + (CHANGE_BITS + 1)'(delta_valid)
                        + (CHANGE_BITS + 1)'(fence_valid) - (CHANGE_BITS + 1)'(change_valid);
    end
  end

  // --------------------------------------------------------------------------
  // Count levels and root
  // --------------------------------------------------------------------------

  // The last level applies each change first and passes on what it changed,
  // which is what the levels above and the root add one cycle later.
  logic                                  descent_issue;
  logic                                  sweep_fire;
  logic [LEVEL_BITS-1:0]                 descent_level_q;
  logic [BLOCK_BITS-1:0]                 descent_prefix_q;
  logic [    LEVELS-2:0][         D-1:0] level_probe_nonzero_s1;
  logic [    LEVELS-2:0][         D-1:0] level_probe_used_s1;
  logic [    LEVELS-2:0]                 level_busy;
  logic [ ROOT_BITS-1:0]                 root_count_q;
  logic                                  applied_valid_s1;
  logic [BLOCK_BITS-1:0]                 applied_block_s1;
  logic [DELTA_BITS-1:0]                 applied_value_s1;
  logic                                  applied_valid_q;
  // the levels above the last read it, and at LEVELS = 2 there are none
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BLOCK_BITS-1:0]                 applied_block_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DELTA_BITS-1:0]                 applied_value_q;
  // count changes as written, read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    LEVELS-2:0]                 level_upd_valid_s1;
  logic [    LEVELS-2:0][BLOCK_BITS-1:0] level_upd_node_s1;
  logic [    LEVELS-2:0][ ROOT_BITS-1:0] level_upd_before_s1;
  logic [    LEVELS-2:0][ ROOT_BITS-1:0] level_upd_after_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar l = 1; l < LEVELS; l++) begin : g_level
    localparam int unsigned ROW_BITS = (l > 1) ? (l - 1) * D_BITS : 1;
    localparam int unsigned NODE_BITS = (LEVELS - l) * D_BITS + 1;

    logic                  level_change_valid;
    logic [BLOCK_BITS-1:0] level_change_block;
    logic [           1:0] level_change_kind;
    logic [DELTA_BITS-1:0] level_change_value;
    logic                  level_probe_valid;
    logic [  ROW_BITS-1:0] level_probe_row;
    logic [ NODE_BITS-1:0] upd_before_s1;
    logic [ NODE_BITS-1:0] upd_after_s1;
    /* verilator lint_off UNUSEDSIGNAL */
    logic                  level_applied_valid_s1;
    logic [BLOCK_BITS-1:0] level_applied_block_s1;
    logic [DELTA_BITS-1:0] level_applied_value_s1;
    /* verilator lint_on UNUSEDSIGNAL */

    if (l == LAST) begin : g_last
      assign level_change_valid = change_valid;
      assign level_change_block = change_head.block;
      assign level_change_kind = change_head.kind;
      assign level_change_value = change_head.value;
      assign level_probe_valid = (descent_issue && descent_level_q == LEVEL_BITS'(l)) || sweep_fire;
      assign level_probe_row    = sweep_fire ? ROW_BITS'(sweep_alloc_rd_row)
                                             : ROW_BITS'(descent_prefix_q);
      assign applied_valid_s1 = level_applied_valid_s1;
      assign applied_block_s1 = level_applied_block_s1;
      assign applied_value_s1 = level_applied_value_s1;
    end else begin : g_upper
      assign level_change_valid = applied_valid_q;
      assign level_change_block = applied_block_q;
      assign level_change_kind  = CHANGE_ADD;
      assign level_change_value = applied_value_q;
      assign level_probe_valid  = descent_issue && descent_level_q == LEVEL_BITS'(l);
      assign level_probe_row    = ROW_BITS'(descent_prefix_q);
    end

    assign level_busy[l-1] = level_change_valid;

    utm_alloc_count #(
        .LEVEL(l)
    ) u_count (
        .clk             (clk),
        .rst_n           (rst_n),
        .init_valid      (init_valid),
        .init_row        (ROW_BITS'(init_row_q)),
        .change_valid    (level_change_valid),
        .change_block    (level_change_block),
        .change_kind     (level_change_kind),
        .change_value    (level_change_value),
        .applied_valid_s1(level_applied_valid_s1),
        .applied_block_s1(level_applied_block_s1),
        .applied_value_s1(level_applied_value_s1),
        .probe_valid     (level_probe_valid),
        .probe_row       (level_probe_row),
        .probe_nonzero_s1(level_probe_nonzero_s1[l-1]),
        .probe_used_s1   (level_probe_used_s1[l-1]),
        .upd_valid_s1    (level_upd_valid_s1[l-1]),
        .upd_node_s1     (level_upd_node_s1[l-1]),
        .upd_before_s1   (upd_before_s1),
        .upd_after_s1    (upd_after_s1)
    );

    assign level_upd_before_s1[l-1] = ROOT_BITS'(upd_before_s1);
    assign level_upd_after_s1[l-1]  = ROOT_BITS'(upd_after_s1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_valid_q <= 1'b0;
    end else begin
      applied_valid_q <= applied_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (applied_valid_s1) begin
      applied_block_q <= applied_block_s1;
      applied_value_q <= applied_value_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_count_q <= ROOT_BITS'(1) << SLOT_BITS;
    end else if (applied_valid_q) begin
      root_count_q <= root_count_q + ROOT_BITS'($signed(applied_value_q));
    end
  end

  // --------------------------------------------------------------------------
  // Slot stash
  // --------------------------------------------------------------------------

  stash_slot_t [ STASH_DEPTH-1:0] stash_q;
  logic        [ STASH_DEPTH-1:0] stash_live_q;
  logic        [ STASH_DEPTH-1:0] stash_resident_q;
  logic        [  STASH_BITS-1:0] stash_pick;
  logic        [    STASH_BITS:0] stash_count_q;
  logic        [   TAKE_BITS-1:0] stage_count_q;
  // staged slots, read by the proofs only
  /* verilator lint_off UNUSEDSIGNAL */
  stash_slot_t [HARVEST_TAKE-1:0] stage_slot_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [    STASH_BITS:0] stash_held;

  utm_alloc_stash u_stash (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .lcache_alloc_harvest_valid(lcache_alloc_harvest_valid),
      .lcache_alloc_harvest      (lcache_alloc_harvest),
      .lcache_alloc_line_valid   (lcache_alloc_line_valid),
      .lcache_alloc_line         (lcache_alloc_line),
      .fence_drop                (fence_drop),
      .fence_block               (lcache_alloc_fence.block),
      .alloc_order_stash_valid   (alloc_order_stash_valid),
      .alloc_order_stash         (alloc_order_stash),
      .order_alloc_stash_take    (order_alloc_stash_take),
      .stash_q                   (stash_q),
      .stash_live_q              (stash_live_q),
      .stash_resident_q          (stash_resident_q),
      .stash_pick                (stash_pick),
      .stash_count_q             (stash_count_q),
      .stage_count_q             (stage_count_q),
      .stage_slot_q              (stage_slot_q)
  );

  // Slots of a result wait one cycle in the stash's notice stage, and count
  // as held from the cycle after their notice.
  assign stash_held = stash_count_q + (STASH_BITS + 1)'(stage_count_q);

  // --------------------------------------------------------------------------
  // Resident lines
  // --------------------------------------------------------------------------

  logic [CACHE_BLOCKS-1:0]                 line_resident_q;
  logic [CACHE_BLOCKS-1:0]                 line_free_q;
  logic [CACHE_BLOCKS-1:0]                 line_pending_q;
  logic [CACHE_BLOCKS-1:0]                 line_refused_q;
  logic [CACHE_BLOCKS-1:0]                 line_unfenced;
  logic [CACHE_BLOCKS-1:0][BLOCK_BITS-1:0] line_block_q;
  logic [CACHE_BLOCKS-1:0]                 line_eligible;
  logic [CACHE_BLOCKS-1:0]                 line_upper;
  logic [   LINE_BITS-1:0]                 line_upper_pick;
  logic [   LINE_BITS-1:0]                 line_eligible_pick;
  logic [   LINE_BITS-1:0]                 line_pointer_q;
  logic [   LINE_BITS-1:0]                 line_pick;
  logic                                    line_any;
  logic                                    line_load;
  logic                                    pending_clear;
  logic [   LINE_BITS-1:0]                 pending_clear_line;
  logic [CACHE_BLOCKS-1:0]                 pending_fenced;
  logic                                    line_refused;
  logic [   LINE_BITS-1:0]                 line_refused_line;
  logic                                    refused_valid_q;
  logic                                    refused_set_q;
  logic [   LINE_BITS-1:0]                 refused_line_q;
  logic [CACHE_BLOCKS-1:0]                 refused_onehot;
  logic [CACHE_BLOCKS-1:0]                 line_pending;
  logic [CACHE_BLOCKS-1:0]                 line_refused_now;

  // A refusal found by the descent is registered and written a cycle later,
  // because its line is known only late in the cycle of the read. The flags
  // of this cycle forward it.
  always_comb begin
    for (int i = 0; i < CACHE_BLOCKS; i++) begin
      refused_onehot[i] = refused_valid_q && refused_line_q == LINE_BITS'(i);
    end
    line_pending     = line_pending_q & ~refused_onehot;
    line_refused_now = line_refused_q | (refused_set_q ? refused_onehot : '0);
  end

  always_comb begin
    line_eligible = line_resident_q & line_free_q & ~line_pending & ~line_refused_now;
    for (int i = 0; i < CACHE_BLOCKS; i++) begin
      line_upper[i] = line_eligible[i] && LINE_BITS'(i) >= line_pointer_q;
    end
  end

  always_comb begin
    for (int i = 0; i < CACHE_BLOCKS; i++) begin
      line_unfenced[i] = fence_valid && !lcache_alloc_fence.fenced
                         && line_block_q[i] == lcache_alloc_fence.block;
    end
  end

  utm_first_set #(
      .WIDTH(CACHE_BLOCKS)
  ) u_line_upper (
      .bits (line_upper),
      .index(line_upper_pick)
  );

  utm_first_set #(
      .WIDTH(CACHE_BLOCKS)
  ) u_line_eligible (
      .bits (line_eligible),
      .index(line_eligible_pick)
  );

  assign line_any  = |line_eligible;
  assign line_pick = |line_upper ? line_upper_pick : line_eligible_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_resident_q <= '0;
      line_free_q     <= '0;
      line_pending_q  <= '0;
      line_refused_q  <= '0;
      line_pointer_q  <= '0;
    end else begin
      // A line whose block the tree shows fenced or empty is passed over
      // until its next notice or the unfence of its block. With a change
      // still queued the tree may be behind, so the line is only retried.
      line_refused_q <= line_refused_now & ~line_unfenced;
      line_pending_q <= line_pending & ~pending_fenced;
      if (lcache_alloc_line_valid) begin
        line_refused_q[lcache_alloc_line.line]  <= 1'b0;
        line_resident_q[lcache_alloc_line.line] <= lcache_alloc_line.resident;
        line_free_q[lcache_alloc_line.line]     <= lcache_alloc_line.free_count != '0;
      end
      if (pending_clear) begin
        line_pending_q[pending_clear_line] <= 1'b0;
      end
      if (line_load) begin
        line_pending_q[line_pick] <= 1'b1;
        line_pointer_q            <= line_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lcache_alloc_line_valid) begin
      line_block_q[lcache_alloc_line.line] <= lcache_alloc_line.block;
    end
  end

  // A line notice or an unfence of the line in the cycle of the refusal
  // overrides it, as it would had the refusal been written at once.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_valid_q <= 1'b0;
      refused_set_q   <= 1'b0;
      refused_line_q  <= '0;
    end else begin
      refused_valid_q <= line_refused;
      if (line_refused) begin
        refused_set_q  <= !change_valid && !line_unfenced[line_refused_line]
                          && !(lcache_alloc_line_valid
                               && lcache_alloc_line.line == line_refused_line);
        refused_line_q <= line_refused_line;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Enable
  // --------------------------------------------------------------------------

  // No harvest is asked for until ENABLE has been set once, because the leaf
  // region has no base address and no contents before that.
  logic enable_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_seen_q <= 1'b0;
    end else if (enable) begin
      enable_seen_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Harvest requests
  // --------------------------------------------------------------------------

  logic                     req_valid_q;
  logic                     req_handover_q;
  logic [   BLOCK_BITS-1:0] req_block_q;
  logic [    LINE_BITS-1:0] req_line_q;
  logic                     req_from_line_q;
  logic                     req_fire;
  logic                     descent_busy_q;
  logic                     descent_start;
  logic                     descent_found;
  logic [   BLOCK_BITS-1:0] descent_block;
  logic [INFLIGHT_BITS-1:0] inflight_count;
  logic [  INFLIGHT_BITS:0] outstanding;
  logic [  CREDIT_BITS-1:0] credit_count_q;
  logic                     credit_load;
  logic                     credit_return;
  logic                     room;
  logic                     credit_room;

  // Room for the next harvest beyond every one in flight, requested or in
  // descent, and one slot for every handover credit out, so the stash never
  // overflows.
  assign outstanding = (INFLIGHT_BITS + 1)'(inflight_count)
                       + (INFLIGHT_BITS + 1)'(req_valid_q && !req_handover_q)
                       + (INFLIGHT_BITS + 1)'(descent_busy_q);
  assign room = 32'(stash_held) + HARVEST_TAKE * (32'(outstanding) + 1) + 32'(credit_count_q)
                <= STASH_DEPTH;
  assign credit_room = 32'(stash_held) + HARVEST_TAKE * 32'(outstanding) + 32'(credit_count_q)
                       < STASH_DEPTH;

  // Credits go first, because a STOP that hands over its slot saves a
  // HARVEST and its window entry.
  assign credit_load = init_done_q && enable_seen_q && !req_valid_q && !descent_busy_q
                       && credit_count_q < CREDIT_BITS'(HANDOVER_MAX) && credit_room;
  assign line_load = init_done_q && enable_seen_q && !req_valid_q && !descent_busy_q && room
                     && !credit_load && line_any;
  assign descent_start = init_done_q && enable_seen_q && !req_valid_q && !descent_busy_q && room
                         && !credit_load
                         && !line_any && root_count_q != '0;
  assign req_fire = req_valid_q && order_alloc_harvest_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q    <= 1'b0;
      req_handover_q <= 1'b0;
    end else if (credit_load || descent_found) begin
      req_valid_q    <= 1'b1;
      req_handover_q <= credit_load;
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  assign alloc_order_harvest_valid    = req_valid_q;
  assign alloc_order_harvest.handover = req_handover_q;
  assign alloc_order_harvest.block    = req_block_q;

  // A credit is out from its request until the STOP that used it reports
  assign credit_return = lcache_alloc_harvest_valid && lcache_alloc_harvest.handover;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= '0;
    end else if (credit_load != credit_return) begin
      credit_count_q <= credit_load ? credit_count_q + 1'b1 : credit_count_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Descent
  // --------------------------------------------------------------------------

  // One row read per level, each picking the first child with a nonzero
  // count from that level's pointer. The pointers step as an odometer. The
  // last level's pointer moves past its pick on every descent, and a level
  // above moves past its pick only when every level below it wrapped, either
  // by picking its last child or by finding nothing at or after its pointer.
  // A resident line is checked by one read of its block's count, so that no
  // harvest goes to a fenced block.
  logic                              descent_wait_q;
  logic                              descent_read_q;
  logic                              descent_line_mode_q;
  logic [    D_BITS-1:0]             descent_column_q;
  logic [ LINE_BITS-1:0]             descent_line_q;
  logic [    LEVELS-2:0][D_BITS-1:0] descent_pointer_q;
  logic [    LEVELS-2:0][D_BITS-1:0] descent_path_q;
  logic [    LEVELS-2:0][D_BITS-1:0] descent_pointer_d;
  logic                              descent_ready;
  logic [         D-1:0]             descent_nonzero;
  logic [         D-1:0]             descent_upper;
  logic [    D_BITS-1:0]             descent_upper_pick;
  logic [    D_BITS-1:0]             descent_nonzero_pick;
  logic [    D_BITS-1:0]             descent_child;
  logic                              descent_last;
  logic [BLOCK_BITS-1:0]             descent_prefix_d;
  logic                              descent_wrap;
  logic [    LEVELS-2:0]             descent_wrap_q;

  logic                              descent_level_busy;

  always_comb begin
    descent_level_busy = 1'b0;
    for (int l = 1; l < LEVELS; l++) begin
      if (descent_level_q == LEVEL_BITS'(l)) descent_level_busy = level_busy[l-1];
    end
  end

  assign descent_ready   = descent_busy_q && !descent_wait_q && !descent_level_busy;
  assign descent_issue   = descent_ready && !(descent_last && sweep_fire);
  assign descent_nonzero = level_probe_nonzero_s1[descent_level_q-1'b1];
  assign descent_last    = descent_level_q == LEVEL_BITS'(LAST);

  always_comb begin
    for (int c = 0; c < D; c++) begin
      descent_upper[c] = descent_nonzero[c] && D_BITS'(c) >= descent_pointer_q[descent_level_q-1'b1];
    end
  end

  utm_first_set #(
      .WIDTH(D)
  ) u_descent_upper (
      .bits (descent_upper),
      .index(descent_upper_pick)
  );

  utm_first_set #(
      .WIDTH(D)
  ) u_descent_nonzero (
      .bits (descent_nonzero),
      .index(descent_nonzero_pick)
  );

  assign descent_child = descent_line_mode_q ? descent_column_q
                       : |descent_upper ? descent_upper_pick : descent_nonzero_pick;
  assign descent_prefix_d = BLOCK_BITS'({descent_prefix_q, descent_child});
  assign descent_found = descent_read_q && descent_last && descent_nonzero[descent_child];
  assign descent_wrap = !(|descent_upper) || descent_child == D_BITS'(D - 1);

  // an upper level steps on when every level below it has wrapped
  always_comb begin
    logic carry;
    descent_pointer_d = descent_pointer_q;
    carry             = 1'b0;
    for (int l = 1; l < LEVELS; l++) begin
      if (descent_level_q == LEVEL_BITS'(l) && |descent_nonzero) begin
        descent_pointer_d[l-1] = descent_child;
      end
    end
    if (descent_last && |descent_nonzero) begin
      descent_pointer_d[LAST-1] = descent_child + 1'b1;
      carry = descent_wrap;
      for (int l = LAST - 1; l >= 1; l--) begin
        if (carry) begin
          descent_pointer_d[l-1] = descent_path_q[l-1] + 1'b1;
        end
        carry = carry && descent_wrap_q[l-1];
      end
    end
  end
  assign descent_block = descent_prefix_d;
  assign line_refused = descent_read_q && descent_line_mode_q && !descent_nonzero[descent_child];
  assign line_refused_line = descent_line_q;

  always_ff @(posedge clk) begin
    if (descent_found) begin
      req_block_q     <= descent_block;
      req_line_q      <= descent_line_q;
      req_from_line_q <= descent_line_mode_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      descent_busy_q      <= 1'b0;
      descent_wait_q      <= 1'b0;
      descent_read_q      <= 1'b0;
      descent_line_mode_q <= 1'b0;
      descent_column_q    <= '0;
      descent_line_q      <= '0;
      descent_level_q     <= LEVEL_BITS'(1);
      descent_prefix_q    <= '0;
      descent_pointer_q   <= '0;
      descent_path_q      <= '0;
      descent_wrap_q      <= '0;
    end else begin
      descent_read_q <= descent_issue;
      if (descent_start) begin
        descent_busy_q      <= 1'b1;
        descent_wait_q      <= 1'b0;
        descent_line_mode_q <= 1'b0;
        descent_level_q     <= LEVEL_BITS'(1);
        descent_prefix_q    <= '0;
      end
      if (line_load) begin
        descent_busy_q      <= 1'b1;
        descent_wait_q      <= 1'b0;
        descent_line_mode_q <= 1'b1;
        descent_column_q    <= line_block_q[line_pick][D_BITS-1:0];
        descent_line_q      <= line_pick;
        descent_level_q     <= LEVEL_BITS'(LAST);
        descent_prefix_q    <= BLOCK_BITS'({1'b0, line_block_q[line_pick]} >> D_BITS);
      end
      if (descent_issue) begin
        descent_wait_q <= 1'b1;
      end
      if (descent_read_q) begin
        descent_wait_q <= 1'b0;
        if (!(|descent_nonzero) || descent_last) begin
          descent_busy_q <= 1'b0;
        end else begin
          descent_level_q  <= descent_level_q + 1'b1;
          descent_prefix_q <= descent_prefix_d;
        end
        if (!descent_line_mode_q) begin
          descent_pointer_q <= descent_pointer_d;
          for (int l = 1; l < LEVELS; l++) begin
            if (descent_level_q == LEVEL_BITS'(l)) begin
              descent_path_q[l-1] <= descent_child;
              descent_wrap_q[l-1] <= descent_wrap;
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sweep reads
  // --------------------------------------------------------------------------

  // The sweep reads the last level in a cycle without a count change. It
  // yields to a descent there at most once in a row, so neither starves.
  logic sweep_turn_q;
  logic sweep_read_q;

  assign alloc_sweep_rd_ready = init_done_q && !level_busy[LAST-1]
                                && !(descent_ready && descent_last && !sweep_turn_q);
  assign sweep_fire = sweep_alloc_rd_valid && alloc_sweep_rd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_turn_q         <= 1'b0;
      sweep_read_q         <= 1'b0;
      alloc_sweep_rd_valid <= 1'b0;
    end else begin
      if (sweep_alloc_rd_valid && descent_ready && descent_last && !level_busy[LAST-1]) begin
        sweep_turn_q <= !sweep_fire;
      end
      sweep_read_q         <= sweep_fire;
      alloc_sweep_rd_valid <= sweep_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_read_q) begin
      alloc_sweep_rd_used <= level_probe_used_s1[LAST-1];
    end
  end

  // --------------------------------------------------------------------------
  // Harvests in flight
  // --------------------------------------------------------------------------

  logic [INFLIGHT-1:0]                 flight_valid_q;
  logic [INFLIGHT-1:0][BLOCK_BITS-1:0] flight_block_q;
  logic [INFLIGHT-1:0][ LINE_BITS-1:0] flight_line_q;
  logic [INFLIGHT-1:0]                 flight_from_line_q;
  logic [INFLIGHT-1:0]                 flight_match;
  logic [INFLIGHT-1:0]                 flight_done;
  logic [INFLIGHT-1:0]                 flight_push;
  logic [INFLIGHT-1:0]                 flight_fenced;
  logic                                req_fenced_q;
  logic                                req_fenced;
  logic                                req_unfenced;

  // A harvest of a block that is fenced before it executes may bring no
  // result at all, so it stops counting as in flight at the fence notice.
  // A request still waiting when a fence clear unfences its block counts
  // again, because the window holds it until the clear has left, so it
  // executes on the open block and brings its slots. A fence notice of the
  // block also sets req_unfenced, and req_fenced takes precedence over it.
  assign req_fenced   = fence_drop && req_block_q == lcache_alloc_fence.block;
  assign req_unfenced = fence_valid && req_block_q == lcache_alloc_fence.block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_fenced_q <= 1'b0;
    end else if (descent_found) begin
      req_fenced_q <= 1'b0;
    end else if (req_valid_q && !req_handover_q && req_fenced) begin
      req_fenced_q <= 1'b1;
    end else if (req_valid_q && !req_handover_q && req_unfenced) begin
      req_fenced_q <= 1'b0;
    end
  end

  always_comb begin
    flight_match = '0;
    for (int f = 0; f < INFLIGHT; f++) begin
      flight_match[f] = flight_valid_q[f] && flight_block_q[f] == lcache_alloc_harvest.block;
    end
    flight_done = '0;
    for (int f = INFLIGHT - 1; f >= 0; f--) begin
      if (lcache_alloc_harvest_valid && !lcache_alloc_harvest.handover && flight_match[f]) begin
        flight_done = '0;
        flight_done[f] = 1'b1;
      end
    end
    for (int f = 0; f < INFLIGHT; f++) begin
      flight_fenced[f] = fence_drop && flight_valid_q[f]
                         && flight_block_q[f] == lcache_alloc_fence.block;
    end
    flight_push = '0;
    for (int f = INFLIGHT - 1; f >= 0; f--) begin
      if (req_fire && !req_handover_q && (!req_fenced_q || req_unfenced) && !req_fenced
          && !flight_valid_q[f]) begin
        flight_push = '0;
        flight_push[f] = 1'b1;
      end
    end
    pending_clear      = 1'b0;
    pending_clear_line = '0;
    pending_fenced     = '0;
    inflight_count     = '0;
    for (int f = 0; f < INFLIGHT; f++) begin
      if (flight_fenced[f] && flight_from_line_q[f]) begin
        pending_fenced[flight_line_q[f]] = 1'b1;
      end
      if (flight_done[f] && flight_from_line_q[f]) begin
        pending_clear      = 1'b1;
        pending_clear_line = flight_line_q[f];
      end
      inflight_count += INFLIGHT_BITS'(flight_valid_q[f]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
    end else begin
      flight_valid_q <= (flight_valid_q & ~flight_done & ~flight_fenced) | flight_push;
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < INFLIGHT; f++) begin
      if (flight_push[f]) begin
        flight_block_q[f]     <= req_block_q;
        flight_line_q[f]      <= req_line_q;
        flight_from_line_q[f] <= req_from_line_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Full
  // --------------------------------------------------------------------------

  // A harvest in flight may still bring slots, so it keeps STARTs waiting.
  // FULL also waits for the count changes under way, which can raise the root,
  // and for slots in the notice stage, which left the flight a cycle earlier.
  assign alloc_order_full = stash_count_q == '0 && stage_count_q == '0 && root_count_q == '0 && flight_valid_q == '0
                            && !(req_valid_q && !req_handover_q) && !descent_busy_q
                            && !change_valid && !level_upd_valid_s1[LAST-1] && !applied_valid_q;

endmodule
