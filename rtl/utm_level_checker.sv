// ============================================================================
// utm_level_checker.sv
// Assertions on a heap level
// ============================================================================

module utm_level_checker
  import utm_pkg::*;
#(
    parameter int unsigned LEVEL = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_done,
    input logic                     child_upd_valid,
    input update_t                  child_upd,
    input logic                     parent_upd_valid,
    input update_t                  parent_upd,
    input logic                     root_rd_valid,
    input logic    [BLOCK_BITS-1:0] root_rd_row,
    input logic                     root_rd_ready,
    input logic                     root_rd_ack,
    input min_t    [         D-1:0] root_rd_data,
    input logic                     store_rd_en,
    input logic                     write_s0,
    input logic                     prefetch_s0
);

  // verilog_format: off
  localparam int unsigned INDEX_BITS = (LEVELS - LEVEL) * D_BITS;
  localparam int unsigned NODE_BITS  = LEVEL * D_BITS;
  localparam int unsigned ROW_BITS   = (LEVEL - 1) * D_BITS;
  localparam int unsigned LATENCY    = (D_BITS + 1) / 2 + 3;
  localparam int unsigned RD_LATENCY = 2;
  // verilog_format: on

  min_t child_min;
  min_t parent_min;

  assign child_min  = child_upd.min;
  assign parent_min = parent_upd.min;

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

  // --------------------------------------------------------------------------
  // Input messages
  // --------------------------------------------------------------------------

  a_update_after_init : assert property (child_upd_valid |-> init_done)
    else $error("update before the initialization walk ended");

  a_child_known : assert property (
    child_upd_valid |-> !$isunknown({child_upd.upd, child_upd.node, child_upd.pop, child_upd.gate})
  ) else $error("update control bits unknown");

  a_child_node_range : assert property (
    child_upd_valid |-> 64'(child_upd.node) >> NODE_BITS == 0
  ) else $error("node %0d beyond level %0d", child_upd.node, LEVEL);

  a_child_slot_node : assert property (
    child_upd_valid && child_upd.upd && child_min.valid
      |-> 64'(child_min.slot) >> INDEX_BITS == 64'(child_upd.node)
  ) else $error("slot %0h outside node %0d", child_min.slot, child_upd.node);

  // --------------------------------------------------------------------------
  // Markers pass unchanged at a fixed latency
  // --------------------------------------------------------------------------

  a_pop_kept : assert property (
    child_upd_valid && child_upd.pop |-> ##LATENCY parent_upd_valid && parent_upd.pop
  ) else $error("pop marker lost");

  a_gate_kept : assert property (
    child_upd_valid && child_upd.gate
      |-> ##LATENCY parent_upd_valid && parent_upd.gate
          && parent_upd.gate_id == $past(child_upd.gate_id, LATENCY)
  ) else $error("gate marker lost or changed");

  a_pop_origin : assert property (
    parent_upd_valid && parent_upd.pop |-> $past(child_upd_valid && child_upd.pop, LATENCY)
  ) else $error("pop marker without a source");

  a_gate_origin : assert property (
    parent_upd_valid && parent_upd.gate |-> $past(child_upd_valid && child_upd.gate, LATENCY)
  ) else $error("gate marker without a source");

  // --------------------------------------------------------------------------
  // Output messages
  // --------------------------------------------------------------------------

  a_parent_reason : assert property (
    parent_upd_valid |-> parent_upd.upd || parent_upd.pop || parent_upd.gate
  ) else $error("message with neither update nor marker");

  a_parent_upd_origin : assert property (
    parent_upd_valid && parent_upd.upd |-> $past(child_upd_valid && child_upd.upd, LATENCY)
  ) else $error("row minimum changed without an entry update");

  a_parent_known : assert property (
    parent_upd_valid |-> !$isunknown({parent_upd.upd, parent_upd.node, parent_upd.pop,
                                      parent_upd.gate, parent_min.valid})
  ) else $error("message control bits unknown");

  a_parent_min_known : assert property (
    parent_upd_valid && parent_upd.upd && parent_min.valid |-> !$isunknown(parent_min)
  ) else $error("new minimum unknown");

  a_parent_node_range : assert property (
    parent_upd_valid |-> 64'(parent_upd.node) >> ROW_BITS == 0
  ) else $error("row %0d beyond level %0d", parent_upd.node, LEVEL);

  a_parent_slot_row : assert property (
    parent_upd_valid && parent_upd.upd && parent_min.valid
      |-> 64'(parent_min.slot) >> (INDEX_BITS + D_BITS) == 64'(parent_upd.node)
  ) else $error("slot %0h outside row %0d", parent_min.slot, parent_upd.node);

  // --------------------------------------------------------------------------
  // Initialization and prefetch reads
  // --------------------------------------------------------------------------

  a_init_done_holds : assert property (init_done |=> init_done)
    else $error("init_done fell without reset");

  a_rd_row_range : assert property (
    root_rd_valid |-> 64'(root_rd_row) >> ROW_BITS == 0
  ) else $error("prefetch row %0d beyond level %0d", root_rd_row, LEVEL);

  a_rd_ack_origin : assert property (
    root_rd_ack |-> $past(root_rd_valid && init_done, RD_LATENCY)
  ) else $error("prefetch answer without a request");

  a_rd_data_known : assert property (root_rd_ack |-> !$isunknown(root_rd_data))
    else $error("prefetch data unknown");

  // Root reads never take the read port from an update. Markers and row
  // changes keep the fixed latency checked above.
  a_rd_update_first : assert property (child_upd_valid && child_upd.upd |-> !root_rd_ready)
    else $error("root read offered in the cycle of an update");

  a_rd_no_steal : assert property (!(prefetch_s0 && write_s0))
    else $error("root read took the read port from an update");

  a_update_read : assert property (write_s0 |-> store_rd_en)
    else $error("update without its row read");

  a_rd_served : assert property (
    root_rd_valid && root_rd_ready |-> ##RD_LATENCY root_rd_ack
  ) else $error("served root read not answered");

  c_rd_served : cover property (root_rd_ack);
  c_rd_refused : cover property (root_rd_valid && !root_rd_ready && init_done);
  c_back_to_back_row : cover property (
    child_upd_valid && child_upd.upd ##1 child_upd_valid && child_upd.upd
      && 64'(child_upd.node) >> D_BITS == 64'($past(child_upd.node)) >> D_BITS
  );

  // verilog_format: on

endmodule

bind utm_level utm_level_checker #(
    .LEVEL(LEVEL)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (init_done),
    .child_upd_valid (child_upd_valid),
    .child_upd       (child_upd),
    .parent_upd_valid(parent_upd_valid),
    .parent_upd      (parent_upd),
    .root_rd_valid   (root_rd_valid),
    .root_rd_row     (root_rd_row),
    .root_rd_ready   (root_rd_ready),
    .root_rd_ack     (root_rd_ack),
    .root_rd_data    (root_rd_data),
    .store_rd_en     (store_rd_en),
    .write_s0        (write_s0),
    .prefetch_s0     (prefetch_s0)
);
