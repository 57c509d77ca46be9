// ============================================================================
// utm_sweep_checker.sv
// Assertions on the flush and rebuild walks
// ============================================================================

module utm_sweep_checker
  import utm_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               csr_sweep_start_valid,
    input sweep_ctrl_t                                        csr_sweep_start,
    input sweep_status_t                                      sweep_csr_status,
    input logic           [       OWNERS-1:0]                 ingress_sweep_busy,
    input logic           [       OWNERS-1:0][COUNT_BITS-1:0] ingress_csr_count,
    input logic                                               sweep_alloc_rd_valid,
    input logic                                               alloc_sweep_rd_ready,
    input logic           [ROW_BITS_LEAF-1:0]                 sweep_alloc_rd_row,
    input logic                                               alloc_sweep_rd_valid,
    input logic                                               sweep_order_op_valid,
    input logic                                               order_sweep_op_ready,
    input sweep_op_t                                          sweep_order_op,
    input logic                                               order_sweep_done_valid,
    input sweep_done_t                                        order_sweep_done,
    input logic                                               sweep_ingress_release_valid,
    input quota_release_t                                     sweep_ingress_release,
    input logic                                               sweep_evq_flush_valid,
    input logic                                               evq_sweep_flush_ready,
    input logic           [   OWNER_BITS-1:0]                 sweep_evq_flush,
    input logic                                               evq_sweep_flush_done,
    input logic           [              2:0]                 queue_count_q
);

  localparam int unsigned FLIGHT_BITS = $clog2(WIN_SWEEP + 1) + 1;

  default clocking cb @(posedge clk);
  endclocking

  // the checks pause while the reset is asserted
  /* verilator lint_off SYNCASYNCNET */
  // assertions wait for a first reset
  logic reset_seen_q;

  utm_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen_q)
  );

  default disable iff (!rst_n || !reset_seen_q);
  /* verilator lint_on SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Walk record
  // --------------------------------------------------------------------------

  logic                   busy;
  logic                   start;
  logic                   read_fire;
  logic                   op_fire;
  logic                   drain_fire;
  logic                   walk_flush_q;
  logic [ OWNER_BITS-1:0] walk_owner_q;
  logic [FLIGHT_BITS-1:0] flight_q;
  logic [            3:0] reads_q;
  logic                   quiet_seen_q;
  logic                   drain_taken_q;
  logic                   drain_done_q;
  logic                   owner_busy;
  logic [ COUNT_BITS-1:0] owner_count;
  logic [FENCED_BITS-1:0] owner_fenced;

  assign busy       = sweep_csr_status.busy;
  assign start      = csr_sweep_start_valid && !busy;
  assign read_fire  = sweep_alloc_rd_valid && alloc_sweep_rd_ready;
  assign op_fire    = sweep_order_op_valid && order_sweep_op_ready;
  assign drain_fire = sweep_evq_flush_valid && evq_sweep_flush_ready;

  always_comb begin
    owner_busy  = 1'b0;
    owner_count = '0;
    for (int owner = 0; owner < OWNERS; owner++) begin
      if (walk_owner_q == OWNER_BITS'(owner)) begin
        owner_busy  = ingress_sweep_busy[owner];
        owner_count = ingress_csr_count[owner];
      end
    end
  end

  always_comb begin
    if (longint'(owner_count) >= (longint'(1) << FENCED_BITS)) begin
      owner_fenced = '1;
    end else begin
      owner_fenced = FENCED_BITS'(owner_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_flush_q <= 1'b0;
      walk_owner_q <= '0;
    end else if (start) begin
      walk_flush_q <= csr_sweep_start.flush;
      walk_owner_q <= csr_sweep_start.owner;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (op_fire != order_sweep_done_valid) begin
      flight_q <= op_fire ? flight_q + 1'b1 : flight_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else if (read_fire != alloc_sweep_rd_valid) begin
      reads_q <= read_fire ? reads_q + 1'b1 : reads_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_seen_q  <= 1'b0;
      drain_taken_q <= 1'b0;
      drain_done_q  <= 1'b0;
    end else if (start) begin
      quiet_seen_q  <= 1'b0;
      drain_taken_q <= 1'b0;
      drain_done_q  <= 1'b0;
    end else begin
      quiet_seen_q  <= quiet_seen_q || busy && !owner_busy;
      drain_taken_q <= drain_taken_q || drain_fire;
      drain_done_q  <= drain_done_q || evq_sweep_flush_done;
    end
  end

  // verilog_format: off

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------

  a_read_hold : assert property (
    sweep_alloc_rd_valid && !alloc_sweep_rd_ready
      |=> sweep_alloc_rd_valid && $stable(sweep_alloc_rd_row)
  ) else $error("row read changed before it was taken");

  a_op_hold : assert property (
    sweep_order_op_valid && !order_sweep_op_ready
      |=> sweep_order_op_valid && $stable(sweep_order_op)
  ) else $error("sweep operation changed before it was taken");

  a_drain_hold : assert property (
    sweep_evq_flush_valid && !evq_sweep_flush_ready
      |=> sweep_evq_flush_valid && $stable(sweep_evq_flush)
  ) else $error("drain request changed before it was taken");

  a_controls_known : assert property (
    !$isunknown({sweep_alloc_rd_valid, sweep_order_op_valid, sweep_ingress_release_valid,
                 sweep_evq_flush_valid, busy})
  ) else $error("sweep control output unknown");

  // --------------------------------------------------------------------------
  // One walk at a time
  // --------------------------------------------------------------------------

  a_start_idle : assert property (csr_sweep_start_valid |-> !busy)
    else $error("sweep start while a walk is under way");

  a_start_kind : assert property (
    csr_sweep_start_valid |-> csr_sweep_start.flush != csr_sweep_start.rebuild &&
                              32'(csr_sweep_start.owner) < OWNERS
  ) else $error("sweep start with both or neither kind, or an owner beyond OWNERS");

  a_start_busy : assert property (start |=> busy)
    else $error("busy not set after a start");

  a_idle_quiet : assert property (
    !busy |-> !sweep_alloc_rd_valid && !sweep_order_op_valid && !sweep_evq_flush_valid &&
              !sweep_ingress_release_valid && flight_q == '0 && reads_q == '0
  ) else $error("sweep traffic while idle");

  // --------------------------------------------------------------------------
  // Row reads and operations
  // --------------------------------------------------------------------------

  a_answer_asked : assert property (alloc_sweep_rd_valid |-> reads_q != '0)
    else $error("row answer without a read");

  a_queue_bound : assert property (queue_count_q <= 3'd4)
    else $error("row queue overflow");

  a_walk_after_quiet : assert property (
    walk_flush_q && (sweep_alloc_rd_valid || sweep_order_op_valid) |-> quiet_seen_q
  ) else $error("flush walk before the owner's commands were answered");

  a_op_kind : assert property (
    sweep_order_op_valid |-> sweep_order_op.kind == (walk_flush_q ? OP_SWEEP : OP_REBUILD) &&
                             sweep_order_op.owner == walk_owner_q &&
                             32'(sweep_order_op.block) < BLOCKS
  ) else $error("sweep operation of the wrong kind, owner or block");

  a_window_limit : assert property (
    32'(flight_q) + 32'(sweep_order_op_valid) <= WIN_SWEEP
  ) else $error("more than WIN_SWEEP sweep operations held");

  a_done_issued : assert property (order_sweep_done_valid |-> flight_q != '0)
    else $error("sweep done with no operation in flight");

  a_rebuild_frees : assert property (
    order_sweep_done_valid && (!walk_flush_q || order_sweep_done.fenced)
      |-> order_sweep_done.freed == '0
  ) else $error("rebuild or fenced block reported freed entries");

  // --------------------------------------------------------------------------
  // Quota, drain and status
  // --------------------------------------------------------------------------

  a_release_from_done : assert property (
    sweep_ingress_release_valid
      |-> walk_flush_q && $past(order_sweep_done_valid) &&
          sweep_ingress_release.amount == COUNT_BITS'($past(order_sweep_done.freed)) &&
          sweep_ingress_release.owner == walk_owner_q && sweep_ingress_release.amount != '0
  ) else $error("quota release that matches no done of the flush");

  a_release_every_done : assert property (
    order_sweep_done_valid && walk_flush_q && order_sweep_done.freed != '0
      |=> sweep_ingress_release_valid
  ) else $error("freed entries not released");

  a_drain_last : assert property (
    sweep_evq_flush_valid |-> walk_flush_q && flight_q == '0 && reads_q == '0 &&
                              !sweep_order_op_valid && !drain_taken_q &&
                              sweep_evq_flush == walk_owner_q
  ) else $error("drain asked before the last done, twice, or for another owner");

  a_drain_done_asked : assert property (
    evq_sweep_flush_done |-> (drain_taken_q || drain_fire) && !drain_done_q
  ) else $error("drain done without a drain request");

  a_busy_end : assert property (
    $fell(busy) |-> flight_q == '0 && reads_q == '0 && (!walk_flush_q || drain_done_q)
  ) else $error("busy cleared before the walk ended");

  a_fenced_sample : assert property (
    $fell(busy) && walk_flush_q
      |-> $past(evq_sweep_flush_done, 3) && sweep_csr_status.fenced == $past(owner_fenced)
  ) else $error("fenced count not read two cycles after the drain");

  a_fenced_held : assert property (
    !($fell(busy) && walk_flush_q) |-> $stable(sweep_csr_status.fenced)
  ) else $error("fenced count changed outside the end of a flush");

  c_window_full : cover property (32'(flight_q) == WIN_SWEEP);
  c_op_waits : cover property (sweep_order_op_valid && !order_sweep_op_ready);
  c_read_waits : cover property (sweep_alloc_rd_valid && !alloc_sweep_rd_ready);
  c_drain_waits : cover property (sweep_evq_flush_valid && !evq_sweep_flush_ready);
  c_owner_busy : cover property (busy && walk_flush_q && !quiet_seen_q && owner_busy);
  c_fenced_done : cover property (order_sweep_done_valid && order_sweep_done.fenced);
  c_done_with_op : cover property (order_sweep_done_valid && op_fire);

  // verilog_format: on

endmodule

bind utm_sweep utm_sweep_checker u_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .csr_sweep_start_valid      (csr_sweep_start_valid),
    .csr_sweep_start            (csr_sweep_start),
    .sweep_csr_status           (sweep_csr_status),
    .ingress_sweep_busy         (ingress_sweep_busy),
    .ingress_csr_count          (ingress_csr_count),
    .sweep_alloc_rd_valid       (sweep_alloc_rd_valid),
    .alloc_sweep_rd_ready       (alloc_sweep_rd_ready),
    .sweep_alloc_rd_row         (sweep_alloc_rd_row),
    .alloc_sweep_rd_valid       (alloc_sweep_rd_valid),
    .sweep_order_op_valid       (sweep_order_op_valid),
    .order_sweep_op_ready       (order_sweep_op_ready),
    .sweep_order_op             (sweep_order_op),
    .order_sweep_done_valid     (order_sweep_done_valid),
    .order_sweep_done           (order_sweep_done),
    .sweep_ingress_release_valid(sweep_ingress_release_valid),
    .sweep_ingress_release      (sweep_ingress_release),
    .sweep_evq_flush_valid      (sweep_evq_flush_valid),
    .evq_sweep_flush_ready      (evq_sweep_flush_ready),
    .sweep_evq_flush            (sweep_evq_flush),
    .evq_sweep_flush_done       (evq_sweep_flush_done),
    .queue_count_q              (queue_count_q)
);
