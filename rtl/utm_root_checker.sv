// ============================================================================
// utm_root_checker.sv
// Assertions on the root and time base
// ============================================================================

module utm_root_checker
  import utm_pkg::*;
#(
    parameter int unsigned POP_BITS = $clog2(WIN_EXPIRE + 1)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic         [   TIME_BITS-1:0]                 now,
    input logic                                            tick,
    input min_t                                            root_min,
    input logic                                            csr_root_now_valid,
    input logic         [   TIME_BITS-1:0]                 csr_root_now,
    input logic                                            root_csr_idle,
    input logic                                            level_root_upd_valid,
    input update_t                                         level_root_upd,
    input logic                                            ingress_root_gate_valid,
    input logic                                            root_ingress_gate_ready,
    input logic         [   GATE_BITS-1:0]                 root_ingress_gate_id,
    input logic                                            order_root_retire_valid,
    input gate_retire_t                                    order_root_retire,
    input logic                                            root_order_expire_valid,
    input logic                                            order_root_expire_ready,
    input expire_req_t                                     root_order_expire,
    input logic                                            root_lcache_prefetch_valid,
    input logic                                            lcache_root_prefetch_ready,
    input logic         [  BLOCK_BITS-1:0]                 root_lcache_prefetch_block,
    input logic         [   TIME_BITS-1:0]                 root_lcache_prefetch_deadline,
    input logic         [      LEVELS-2:0]                 root_level_rd_valid,
    input logic         [      LEVELS-2:0][BLOCK_BITS-1:0] root_level_rd_row,
    input logic         [      LEVELS-2:0]                 level_root_rd_ready,
    input logic         [      LEVELS-2:0]                 level_root_rd_valid,
    input logic         [GATE_ENTRIES-1:0]                 gate_valid_q,
    input logic                                            pop_pending_q,
    input logic         [    POP_BITS-1:0]                 pop_count_q,
    input logic         [   TIME_BITS-1:0]                 group_deadline_q,
    input logic                                            pop_decide,
    input logic                                            enum_active_q,
    input logic                                            pop_raise,
    input logic         [  BLOCK_BITS-1:0]                 raise_block,
    input logic         [   TIME_BITS-1:0]                 raise_deadline,
    input logic                                            lcache_root_upd_valid,
    input update_t                                         lcache_root_upd,
    input logic         [    WIN_EXPIRE:0]                 filter_valid_q,
    input logic         [    WIN_EXPIRE:0][BLOCK_BITS-1:0] filter_block_q,
    input logic         [      LEVELS-2:0]                 enum_level_rd_valid,
    input logic         [      LEVELS-2:0]                 walk_level_rd_valid,
    input logic                                            enum_busy,
    input logic                                            walk_descend,
    input logic                                            walk_seen_q,
    input logic         [   TIME_BITS-1:0]                 walk_deadline_q,
    input logic         [   TIME_BITS-1:0]                 list_deadline_q,
    input logic                                            list_restart,
    input logic                                            prefetch_load
);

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

  // verilog_format: off

  logic marker_gate;

  assign marker_gate = level_root_upd_valid && level_root_upd.gate;

  // --------------------------------------------------------------------------
  // Time base
  // --------------------------------------------------------------------------

  a_tick_step : assert property (tick |-> now == $past(now) + 1'b1)
    else $error("tick without a step of now");

  a_now_source : assert property (
    now != $past(now) |-> tick || $past(csr_root_now_valid) && now == $past(csr_root_now)
  ) else $error("now changed without a tick or a write");

  a_now_write : assert property (csr_root_now_valid |=> now == $past(csr_root_now) && !tick)
    else $error("write of now not taken, or taken with a tick");

  // --------------------------------------------------------------------------
  // Idle flag and writes of now
  // --------------------------------------------------------------------------

  a_idle_flag : assert property (
    root_csr_idle == (!root_min.valid && !$past(root_min.valid) && gate_valid_q == '0 &&
                      !pop_pending_q)
  ) else $error("idle flag %0b disagrees with root, gate and pop state", root_csr_idle);

  a_now_write_idle : assert property (
    csr_root_now_valid |-> !root_min.valid && gate_valid_q == '0 && !pop_pending_q
  ) else $error("write of now while the root, the gate or a pop is busy");

  // --------------------------------------------------------------------------
  // Pop gate
  // --------------------------------------------------------------------------

  a_gate_insert_hold : assert property (
    ingress_root_gate_valid && !root_ingress_gate_ready |=> ingress_root_gate_valid
  ) else $error("gate insert withdrawn before an entry was offered");

  a_gate_offer_free : assert property (
    root_ingress_gate_ready |-> !gate_valid_q[root_ingress_gate_id]
  ) else $error("offered gate entry %0d is in use", root_ingress_gate_id);

  a_gate_marker_held : assert property (marker_gate |-> gate_valid_q[level_root_upd.gate_id])
    else $error("gate marker for free entry %0d", level_root_upd.gate_id);

  a_gate_retire_held : assert property (
    order_root_retire_valid |-> gate_valid_q[order_root_retire.gate_id]
  ) else $error("gate retire of free entry %0d", order_root_retire.gate_id);

  a_gate_retire_once : assert property (
    marker_gate && order_root_retire_valid |-> level_root_upd.gate_id != order_root_retire.gate_id
  ) else $error("gate entry %0d retired twice in one cycle", order_root_retire.gate_id);

  // --------------------------------------------------------------------------
  // Expiry requests and pop markers
  // --------------------------------------------------------------------------

  a_expire_stable : assert property (
    root_order_expire_valid && !order_root_expire_ready
      |=> root_order_expire_valid && $stable(root_order_expire)
  ) else $error("expire request changed before it was taken");

  a_expire_pending : assert property (root_order_expire_valid |-> pop_pending_q)
    else $error("expire request without a pending pop");

  a_expire_due : assert property (
    root_order_expire_valid |-> $signed(root_order_expire.deadline - now) <= 0
  ) else $error("expire request before its deadline");

  // a marker answers an EXPIRE that the window has taken
  a_marker_expected : assert property (
    level_root_upd_valid && level_root_upd.pop
      |-> pop_count_q > (root_order_expire_valid ? POP_BITS'(1) : POP_BITS'(0))
  ) else $error("pop marker with no EXPIRE outstanding");

  a_pops_max : assert property (pop_count_q <= POP_BITS'(WIN_EXPIRE))
    else $error("%0d pops outstanding", pop_count_q);

  a_group_deadline : assert property (
    root_order_expire_valid |-> root_order_expire.deadline == group_deadline_q
  ) else $error("EXPIRE of %0d in the group of %0d", root_order_expire.deadline,
                group_deadline_q);

  a_decide_alone : assert property (pop_decide |-> pop_count_q == '0)
    else $error("group decided while %0d markers are out", pop_count_q);

  // the enumeration takes its answers by group_active in place of its flush
  a_decide_idle : assert property (pop_decide |-> !enum_active_q)
    else $error("group decided while the enumeration of the last one is active");

  a_raise_room : assert property (pop_raise |-> pop_count_q < POP_BITS'(WIN_EXPIRE))
    else $error("pop raised with %0d outstanding", pop_count_q);

  // a later deadline waits for the last marker of the group
  a_group_serial : assert property (
    pop_raise && pop_count_q != '0 |-> raise_deadline == group_deadline_q
  ) else $error("pop of %0d raised while %0d pops of %0d are outstanding", raise_deadline,
                pop_count_q, group_deadline_q);

  c_pops_overlap : cover property (pop_count_q == POP_BITS'(WIN_EXPIRE));
  c_group_limit : cover property (pop_count_q == POP_BITS'(WIN_EXPIRE) && !pop_raise
                                  && $past(pop_raise));

  a_message_known : assert property (
    level_root_upd_valid |-> !$isunknown({level_root_upd.upd, level_root_upd.pop,
                                          level_root_upd.gate})
  ) else $error("message control bits unknown");

  c_expire_waits : cover property (root_order_expire_valid && !order_root_expire_ready);
  c_two_retires : cover property (marker_gate && order_root_retire_valid);
  c_gate_full : cover property (!root_ingress_gate_ready);
  c_now_write : cover property (csr_root_now_valid);

  // --------------------------------------------------------------------------
  // Filter of the group's pops
  // --------------------------------------------------------------------------

  // Model of the outstanding EXPIREs by block, and of the blocks of the pop
  // updates still in the levels, oldest first
  logic                                  pop_update;
  logic                                  pop_marker;
  logic [WIN_EXPIRE-1:0]                 open_q;
  logic [WIN_EXPIRE-1:0][BLOCK_BITS-1:0] open_block_q;
  logic [WIN_EXPIRE-1:0]                 open_insert;
  logic [WIN_EXPIRE-1:0]                 open_returned;
  logic [WIN_EXPIRE-1:0]                 open_raised;
  logic [WIN_EXPIRE-1:0]                 open_updated;
  logic [WIN_EXPIRE-1:0]                 open_held;
  logic [WIN_EXPIRE-1:0][BLOCK_BITS-1:0] sent_block_q;
  logic [  POP_BITS-1:0]                 sent_count_q;

  assign pop_update = lcache_root_upd_valid && lcache_root_upd.pop;
  assign pop_marker = level_root_upd_valid && level_root_upd.pop;

  always_comb begin
    open_insert = '0;
    for (int e = WIN_EXPIRE - 1; e >= 0; e--) begin
      if (!open_q[e]) begin
        open_insert = WIN_EXPIRE'(1) << e;
      end
    end
  end

  always_comb begin
    open_held = '0;
    for (int e = 0; e < WIN_EXPIRE; e++) begin
      for (int g = 0; g <= WIN_EXPIRE; g++) begin
        open_held[e] |= filter_valid_q[g] && filter_block_q[g] == open_block_q[e];
      end
    end
  end

  for (genvar e = 0; e < WIN_EXPIRE; e++) begin : g_open
    assign open_returned[e] = pop_marker && open_q[e] && open_block_q[e] == sent_block_q[0];
    assign open_raised[e]   = open_q[e] && open_block_q[e] == raise_block;
    assign open_updated[e]  = open_q[e] && open_block_q[e] == lcache_root_upd.node;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q       <= '0;
      sent_count_q <= '0;
    end else begin
      for (int e = 0; e < WIN_EXPIRE; e++) begin
        if (pop_raise && open_insert[e]) begin
          open_q[e] <= 1'b1;
        end else if (open_returned[e]) begin
          open_q[e] <= 1'b0;
        end
      end
      sent_count_q <= sent_count_q + POP_BITS'(pop_update) - POP_BITS'(pop_marker);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < WIN_EXPIRE; e++) begin
      if (pop_raise && open_insert[e]) begin
        open_block_q[e] <= raise_block;
      end
    end
    if (pop_marker) begin
      for (int e = 0; e < WIN_EXPIRE - 1; e++) begin
        sent_block_q[e] <= sent_block_q[e+1];
      end
    end
    if (pop_update) begin
      sent_block_q[sent_count_q-POP_BITS'(pop_marker)] <= lcache_root_upd.node;
    end
  end

  a_filter_holds : assert property ((open_q & ~open_held) == '0)
    else $error("filter lacks a block whose EXPIRE is outstanding (%b)",
                $sampled(open_q & ~open_held));

  a_raise_open : assert property (pop_raise |-> open_raised == '0)
    else $error("block %0d raised while its EXPIRE is outstanding", $sampled(raise_block));

  a_update_open : assert property (pop_update |-> open_updated != '0)
    else $error("pop update of block %0d with no EXPIRE outstanding",
                $sampled(lcache_root_upd.node));

  // room in the root's queue of pop blocks
  a_flight_room : assert property (
    pop_update && !pop_marker |-> sent_count_q < POP_BITS'(WIN_EXPIRE)
  ) else $error("pop update with %0d blocks queued", $sampled(sent_count_q));

  a_flight_marker : assert property (pop_marker |-> sent_count_q != '0)
    else $error("pop marker with no block queued");

  a_filter_room : assert property (pop_raise |-> !(&filter_valid_q))
    else $error("pop raised with the filter full");

  c_filter_clear_raise : cover property ($past(pop_marker) && pop_raise && !pop_decide);

  // --------------------------------------------------------------------------
  // Prefetch walk
  // --------------------------------------------------------------------------

  a_prefetch_stable : assert property (
    root_lcache_prefetch_valid && !lcache_root_prefetch_ready
      |=> root_lcache_prefetch_valid && $stable(root_lcache_prefetch_block)
          && $stable(root_lcache_prefetch_deadline)
  ) else $error("prefetch request changed before it was taken");

  a_prefetch_known : assert property (
    root_lcache_prefetch_valid |-> !$isunknown({root_lcache_prefetch_block,
                                                root_lcache_prefetch_deadline})
  ) else $error("prefetch request unknown");

  // the walk lists for T' only, never for the current group's deadline
  a_walk_not_group : assert property (
    walk_descend && walk_seen_q |-> walk_deadline_q != group_deadline_q
  ) else $error("prefetch walk for the group deadline %0d", group_deadline_q);

  a_walk_list_deadline : assert property (walk_descend |-> list_deadline_q == walk_deadline_q)
    else $error("walk for %0d lists under deadline %0d", walk_deadline_q, list_deadline_q);

  a_prefetch_deadline : assert property (
    prefetch_load |=> root_lcache_prefetch_deadline == $past(list_deadline_q)
  ) else $error("prefetch sent with deadline %0d, listed for %0d",
                root_lcache_prefetch_deadline, $past(list_deadline_q));

  // Model of the blocks sent for one deadline: at most WIN_EXPIRE, each once
  localparam int unsigned SENT_MAX = WIN_EXPIRE;

  logic [SENT_MAX-1:0]                 model_sent_q;
  logic [SENT_MAX-1:0][BLOCK_BITS-1:0] model_block_q;
  logic                                model_load_q;
  logic                                model_twice;

  always_comb begin
    model_twice = 1'b0;
    for (int k = 0; k < SENT_MAX; k++) begin
      model_twice |= model_sent_q[k] && model_block_q[k] == root_lcache_prefetch_block;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_sent_q <= '0;
      model_load_q <= 1'b0;
    end else begin
      model_load_q <= prefetch_load;
      if (list_restart) begin
        model_sent_q <= '0;
      end else if (model_load_q) begin
        model_sent_q <= {model_sent_q[SENT_MAX-2:0], 1'b1};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (model_load_q) begin
      model_block_q <= {model_block_q[SENT_MAX-2:0], root_lcache_prefetch_block};
    end
  end

  a_walk_sent_max : assert property (model_load_q |-> !model_sent_q[SENT_MAX-1])
    else $error("more than %0d prefetches for deadline %0d", SENT_MAX, list_deadline_q);

  a_walk_sent_once : assert property (model_load_q |-> !model_twice)
    else $error("block %0d prefetched twice for deadline %0d", root_lcache_prefetch_block,
                list_deadline_q);

  // The group's reads and the prefetch walk's never meet on a level.
  a_read_owner : assert property ((enum_level_rd_valid & walk_level_rd_valid) == '0)
    else $error("enumeration and walk read one level in one cycle");

  a_walk_held : assert property (enum_busy |-> walk_level_rd_valid == '0 || $past(!enum_busy))
    else $error("prefetch walk read while a group is enumerated");

  // a walk read waits for its level, or is dropped with its walk
  for (genvar l = 0; l < LEVELS - 1; l++) begin : g_walk_read
    a_walk_read_hold : assert property (
      walk_level_rd_valid[l] && !level_root_rd_ready[l]
        |=> walk_level_rd_valid[l] && $stable(root_level_rd_row[l]) || enum_busy || !walk_descend
    ) else $error("walk read of level %0d withdrawn", l + 1);
  end

  // an enumeration read waits for its level
  for (genvar l = 0; l < LEVELS - 1; l++) begin : g_enum_read
    a_enum_read_hold : assert property (
      enum_level_rd_valid[l] && !level_root_rd_ready[l] && pop_pending_q
        |=> enum_level_rd_valid[l] && $stable(root_level_rd_row[l]) || !pop_pending_q
    ) else $error("enumeration read of level %0d withdrawn", l + 1);

    a_enum_read_answer : assert property (
      enum_level_rd_valid[l] && level_root_rd_ready[l] |-> ##2 level_root_rd_valid[l]
    ) else $error("served enumeration read of level %0d not answered", l + 1);

    c_enum_read_waits : cover property (enum_level_rd_valid[l] && !level_root_rd_ready[l]);
  end

  // a level answers only the read of two cycles before
  for (genvar l = 0; l < LEVELS - 1; l++) begin : g_read
    a_answer_asked : assert property (
      level_root_rd_valid[l] |-> $past(root_level_rd_valid[l], 2)
    )
      else $error("answer of level %0d with no read two cycles before", l + 1);

    if (l * D_BITS < BLOCK_BITS) begin : g_row_range
      a_row_range : assert property (
        root_level_rd_valid[l] |-> (root_level_rd_row[l] >> (l * D_BITS)) == '0
      ) else $error("row %0d read beyond level %0d", root_level_rd_row[l], l + 1);
    end

    c_read_refused : cover property (root_level_rd_valid[l] ##2 !level_root_rd_valid[l]);
  end

  c_prefetch_sent : cover property (root_lcache_prefetch_valid && lcache_root_prefetch_ready);
  c_prefetch_waits : cover property (root_lcache_prefetch_valid && !lcache_root_prefetch_ready);

  // verilog_format: on

endmodule

bind utm_root utm_root_checker u_checker (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .now                          (now),
    .tick                         (tick),
    .root_min                     (root_min),
    .csr_root_now_valid           (csr_root_now_valid),
    .csr_root_now                 (csr_root_now),
    .root_csr_idle                (root_csr_idle),
    .level_root_upd_valid         (level_root_upd_valid),
    .level_root_upd               (level_root_upd),
    .ingress_root_gate_valid      (ingress_root_gate_valid),
    .root_ingress_gate_ready      (root_ingress_gate_ready),
    .root_ingress_gate_id         (root_ingress_gate_id),
    .order_root_retire_valid      (order_root_retire_valid),
    .order_root_retire            (order_root_retire),
    .root_order_expire_valid      (root_order_expire_valid),
    .order_root_expire_ready      (order_root_expire_ready),
    .root_order_expire            (root_order_expire),
    .root_lcache_prefetch_valid   (root_lcache_prefetch_valid),
    .lcache_root_prefetch_ready   (lcache_root_prefetch_ready),
    .root_lcache_prefetch_block   (root_lcache_prefetch_block),
    .root_lcache_prefetch_deadline(root_lcache_prefetch_deadline),
    .root_level_rd_valid          (root_level_rd_valid),
    .root_level_rd_row            (root_level_rd_row),
    .level_root_rd_ready          (level_root_rd_ready),
    .level_root_rd_valid          (level_root_rd_valid),
    .gate_valid_q                 (gate_valid_q),
    .pop_pending_q                (pop_pending_q),
    .pop_count_q                  (pop_count_q),
    .group_deadline_q             (group_deadline_q),
    .pop_decide                   (pop_decide),
    .enum_active_q                (u_enum.active_q),
    .pop_raise                    (pop_raise),
    .raise_block                  (raise_block),
    .raise_deadline               (raise_deadline),
    .lcache_root_upd_valid        (lcache_root_upd_valid),
    .lcache_root_upd              (lcache_root_upd),
    .filter_valid_q               (u_enum.filter_valid_q),
    .filter_block_q               (u_enum.filter_block_q),
    .enum_level_rd_valid          (enum_level_rd_valid),
    .walk_level_rd_valid          (walk_level_rd_valid),
    .enum_busy                    (enum_busy),
    .walk_descend                 (u_walk.descent_run),
    .walk_seen_q                  (u_walk.seen_q),
    .walk_deadline_q              (u_walk.walk_deadline_q),
    .list_deadline_q              (u_walk.list_deadline_q),
    .list_restart                 (u_walk.list_restart),
    .prefetch_load                (u_walk.prefetch_load)
);
