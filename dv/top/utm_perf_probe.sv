// ============================================================================
// utm_perf_probe.sv
// Cycle accounting of the leaf-operation path
// ============================================================================

// Every cycle is charged to exactly one class of cycles, from the view of the
// leaf cache input: what entered it, or why nothing did. Leaf operations are
// also counted by kind and result as they leave s0. The testbench reads the
// free-running counters at both ends of a measured window.
module utm_perf_probe
  import utm_pkg::*;
#(
    localparam int unsigned ENTRIES = WINDOW
) (
    input logic clk,
    input logic rst_n,

    // window
    input logic                                ingress_order_cmd_valid,
    input logic                                order_ingress_cmd_ready,
    input logic                                order_lcache_op_valid,
    input logic                                lcache_order_op_ready,
    input logic [ENTRIES-1:0]                  valid_q,
    input logic [ENTRIES-1:0][            2:0] state_q,
    input logic [ENTRIES-1:0]                  issuable,
    input logic [ENTRIES-1:0][    ENTRIES-1:0] older_same,
    input logic                                wait_empty,

    // leaf cache
    input logic                                op_go,
    input logic                                install_go,
    input logic                                prefetch_go,
    input logic                                slot,
    input logic                                s0_is_op,
    input logic [            1:0]              s0_result,
    input leaf_op_t                            s0_op,

    // allocator
    input logic                                harvest_valid,
    input harvest_rsp_t                        harvest,
    input logic                                stash_valid
);

  // --------------------------------------------------------------------------
  // Classes
  // --------------------------------------------------------------------------

  typedef enum int unsigned {
    CY_OP           = 0,
    CY_INSTALL      = 1,
    CY_PREFETCH     = 2,
    CY_PHASE        = 3,
    CY_REFUSED      = 4,
    CY_BLOCK_ISSUED = 5,
    CY_BLOCK_PARKED = 6,
    CY_STASH        = 7,
    CY_NO_WORK      = 8,
    CY_OTHER        = 9,
    CLASSES         = 10
  } cycle_class_e;

  localparam logic [2:0] WS_WAIT = 3'd0;
  localparam logic [2:0] WS_IDLE = 3'd1;
  localparam logic [2:0] WS_ISSUED = 3'd2;
  localparam logic [2:0] WS_PARKED = 3'd3;

  logic [ENTRIES-1:0] in_flight;
  logic [ENTRIES-1:0] parked;
  logic [ENTRIES-1:0] idle;
  logic [ENTRIES-1:0] waiting;
  logic               behind_issued;
  logic               behind_parked;
  cycle_class_e       cycle_class;

  always_comb begin
    behind_issued = 1'b0;
    behind_parked = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      in_flight[i] = valid_q[i] && state_q[i] == WS_ISSUED;
      parked[i]    = valid_q[i] && state_q[i] == WS_PARKED;
      idle[i]      = valid_q[i] && state_q[i] == WS_IDLE;
      waiting[i]   = valid_q[i] && state_q[i] == WS_WAIT;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if (issuable[i] && |(older_same[i] & in_flight)) behind_issued = 1'b1;
      if (issuable[i] && |(older_same[i] & parked)) behind_parked = 1'b1;
    end
  end

  always_comb begin
    if (install_go) cycle_class = CY_INSTALL;
    else if (op_go) cycle_class = CY_OP;
    else if (prefetch_go) cycle_class = CY_PREFETCH;
    else if (order_lcache_op_valid && !slot) cycle_class = CY_PHASE;
    else if (order_lcache_op_valid) cycle_class = CY_REFUSED;
    else if (behind_issued) cycle_class = CY_BLOCK_ISSUED;
    else if (behind_parked) cycle_class = CY_BLOCK_PARKED;
    else if (!wait_empty) cycle_class = CY_STASH;
    else if (!(|idle) && !ingress_order_cmd_valid) cycle_class = CY_NO_WORK;
    else cycle_class = CY_OTHER;
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  logic [CLASSES-1:0][31:0] cycles_q;
  logic [        7:0][2:0][31:0] ops_q;
  logic [31:0] replays_q;
  logic [31:0] stash_empty_q;
  logic [31:0] window_full_q;
  logic [31:0] harvest_slots_q;
  logic [31:0] harvest_empty_q;
  logic [31:0] handover_slots_q;
  logic [31:0] handover_empty_q;
  logic [2:0]  harvest_count;
  logic [4:0][31:0] occupancy_q;
  logic [4:0][6:0]  occupancy;

  // entry-cycles of waiting STARTs, parked operations, operations behind a
  // parked one, issued operations and finished entries awaiting completion
  always_comb begin
    occupancy = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      occupancy[0] += 7'(waiting[i]);
      occupancy[1] += 7'(parked[i]);
      occupancy[2] += 7'(idle[i] && |(older_same[i] & parked));
      occupancy[3] += 7'(in_flight[i]);
      occupancy[4] += 7'(valid_q[i] && state_q[i] == 3'd4);
    end
  end

  always_comb begin
    harvest_count = '0;
    for (int k = 0; k < HARVEST_TAKE; k++) begin
      harvest_count += 3'(harvest.valid[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q        <= '0;
      ops_q           <= '0;
      replays_q       <= '0;
      stash_empty_q   <= '0;
      window_full_q   <= '0;
      harvest_slots_q <= '0;
      harvest_empty_q <= '0;
      handover_slots_q <= '0;
      handover_empty_q <= '0;
      occupancy_q     <= '0;
    end else begin
      for (int k = 0; k < 5; k++) begin
        occupancy_q[k] <= occupancy_q[k] + 32'(occupancy[k]);
      end
      cycles_q[cycle_class] <= cycles_q[cycle_class] + 1;
      if (s0_is_op) begin
        ops_q[s0_op.kind][s0_result] <= ops_q[s0_op.kind][s0_result] + 1;
      end
      if (s0_is_op && s0_op.replay) begin
        replays_q <= replays_q + 1;
      end
      if (!stash_valid) begin
        stash_empty_q <= stash_empty_q + 1;
      end
      if (ingress_order_cmd_valid && !order_ingress_cmd_ready) begin
        window_full_q <= window_full_q + 1;
      end
      if (harvest_valid && !harvest.handover) begin
        harvest_slots_q <= harvest_slots_q + 32'(harvest_count);
        if (harvest_count == 0) begin
          harvest_empty_q <= harvest_empty_q + 1;
        end
      end
      if (harvest_valid && harvest.handover) begin
        handover_slots_q <= handover_slots_q + 32'(harvest_count);
        if (harvest_count == 0) begin
          handover_empty_q <= handover_empty_q + 1;
        end
      end
    end
  end

endmodule

bind utm_top utm_perf_probe u_perf_probe (
    .clk                    (clk),
    .rst_n                  (rst_sync_n),
    .ingress_order_cmd_valid(u_order.ingress_order_cmd_valid),
    .order_ingress_cmd_ready(u_order.order_ingress_cmd_ready),
    .order_lcache_op_valid  (u_order.order_lcache_op_valid),
    .lcache_order_op_ready  (u_order.lcache_order_op_ready),
    .valid_q                (u_order.valid_q),
    .state_q                (u_order.state_q),
    .issuable               (u_order.issuable),
    .older_same             (u_order.u_deps.older_same),
    .wait_empty             (u_order.wait_empty),
    .op_go                  (u_lcache.op_go),
    .install_go             (u_lcache.install_go),
    .prefetch_go            (u_lcache.prefetch_go),
    .slot                   (u_lcache.slot),
    .s0_is_op               (u_lcache.s0_is_op),
    .s0_result              (u_lcache.s0_result),
    .s0_op                  (u_lcache.s0_op_q),
    .harvest_valid          (u_lcache.lcache_alloc_harvest_valid),
    .harvest                (u_lcache.lcache_alloc_harvest),
    .stash_valid            (u_alloc.alloc_order_stash_valid)
);
