// ============================================================================
// utm_csr_checker.sv
// Assertions of the register block
// ============================================================================

module utm_csr_checker
  import utm_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               csr_evq_cons_valid,
    input logic                               evq_csr_cons_ready,
    input cons_write_t                        csr_evq_cons,
    input logic                               s_axil_awvalid,
    input logic                               s_axil_awready,
    input logic                               s_axil_wvalid,
    input logic                               s_axil_wready,
    input logic          [               1:0] s_axil_bresp,
    input logic                               s_axil_bvalid,
    input logic                               s_axil_bready,
    input logic                               s_axil_arvalid,
    input logic                               s_axil_arready,
    input logic          [AXIL_DATA_BITS-1:0] s_axil_rdata,
    input logic          [               1:0] s_axil_rresp,
    input logic                               s_axil_rvalid,
    input logic                               s_axil_rready,
    input logic                               irq_error,
    input logic                               enable,
    input logic                               root_csr_idle,
    input logic                               ingress_csr_idle,
    input logic                               csr_root_now_valid,
    input logic                               irq_status,
    input logic                               irq_enable,
    input logic                               csr_order_fence_valid,
    input logic                               order_csr_fence_ready,
    input fence_clear_t                       csr_order_fence,
    input logic                               csr_sweep_start_valid,
    input sweep_ctrl_t                        csr_sweep_start,
    input sweep_status_t                      sweep_csr_status,
    input logic                               lcache_csr_err_valid,
    input err_report_t                        lcache_csr_err,
    input logic                               evq_csr_err_valid,
    input err_report_t                        evq_csr_err,
    input logic          [        OWNERS-1:0] evq_csr_ring_fail,
    input logic          [        OWNERS-1:0] owner_enable
);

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
  // Responses hold until taken
  // --------------------------------------------------------------------------

  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else $error("write response changed while stalled");

  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("read response changed while stalled");

  a_cons_hold :
  assert property (csr_evq_cons_valid && !evq_csr_cons_ready |=> csr_evq_cons_valid && $stable(
      csr_evq_cons
  ))
  else $error("consumer index changed while stalled");

  a_known :
  assert property (!$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_bvalid,
        s_axil_arready,
        s_axil_rvalid,
        csr_evq_cons_valid,
        csr_root_now_valid,
        irq_error,
        csr_order_fence_valid,
        csr_sweep_start_valid
      }
  ))
  else $error("control output unknown");

  // --------------------------------------------------------------------------
  // One outstanding access per direction
  // --------------------------------------------------------------------------

  int unsigned reads_q;
  int unsigned writes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q  <= 0;
      writes_q <= 0;
    end else begin
      reads_q  <= reads_q + 32'(s_axil_arvalid && s_axil_arready)
                          - 32'(s_axil_rvalid && s_axil_rready);
      writes_q <= writes_q + 32'(s_axil_awvalid && s_axil_awready)
                           - 32'(s_axil_bvalid && s_axil_bready);
    end
  end

  a_one_read :
  assert property (reads_q <= 1)
  else $error("%0d reads outstanding", reads_q);

  a_one_write :
  assert property (writes_q <= 2)
  else $error("%0d writes outstanding", writes_q);

  a_no_early_b :
  assert property (s_axil_bvalid |-> writes_q >= 1)
  else $error("write response without a write");

  a_no_early_r :
  assert property (s_axil_rvalid |-> reads_q == 1)
  else $error("read response without a read");

  // --------------------------------------------------------------------------
  // Writes of the time base
  // --------------------------------------------------------------------------

  a_now_allowed :
  assert property (csr_root_now_valid |-> $past(!enable && root_csr_idle && ingress_csr_idle))
  else $error("write of now passed while enabled or not idle");

  a_now_pulse :
  assert property (csr_root_now_valid |=> !csr_root_now_valid)
  else $error("write of now held for more than one cycle");

  a_now_okay :
  assert property (csr_root_now_valid |-> s_axil_bvalid && s_axil_bresp == RESP_OKAY)
  else $error("write of now without its OKAY response");

  // --------------------------------------------------------------------------
  // Fence clear, sweep and errors
  // --------------------------------------------------------------------------

  a_fence_hold :
  assert property (csr_order_fence_valid && !order_csr_fence_ready |=> csr_order_fence_valid
                   && $stable(
      csr_order_fence
  ))
  else $error("fence clear changed while stalled");

  a_fence_one :
  assert property (csr_order_fence_valid |-> !csr_evq_cons_valid)
  else $error("fence clear and consumer index forwarded at once");

  a_sweep_pulse :
  assert property (csr_sweep_start_valid |=> !csr_sweep_start_valid)
  else $error("sweep start held for more than one cycle");

  a_sweep_idle :
  assert property (csr_sweep_start_valid |-> $past(!sweep_csr_status.busy))
  else $error("sweep started while busy");

  a_sweep_kind :
  assert property (csr_sweep_start_valid |-> csr_sweep_start.flush != csr_sweep_start.rebuild
                   && 32'(csr_sweep_start.owner) < OWNERS)
  else $error("sweep start with a bad kind or owner");

  a_sweep_okay :
  assert property (csr_sweep_start_valid |-> s_axil_bvalid && s_axil_bresp == RESP_OKAY)
  else $error("sweep start without its OKAY response");

  a_irq_level :
  assert property (irq_error == (irq_status && irq_enable))
  else $error("error interrupt differs from status and enable");

  a_irq_set :
  assert property (lcache_csr_err_valid || evq_csr_err_valid |=> irq_status)
  else $error("memory error did not set IRQ_STATUS");

  a_err_kinds :
  assert property ((!lcache_csr_err_valid || lcache_csr_err.kind inside {ERR_FILL, ERR_WRITEBACK})
                   && (!evq_csr_err_valid || evq_csr_err.kind inside {ERR_EVENT, ERR_PROD}))
  else $error("error report of a kind its source cannot send");

  for (genvar o = 0; o < OWNERS; o++) begin : g_fail
    a_fail_disables :
    assert property (evq_csr_ring_fail[o] |=> !owner_enable[o])
    else $error("owner %0d still enabled after its ring failed", o);
  end

  c_cons_stall :
  cover property (csr_evq_cons_valid && !evq_csr_cons_ready);
  c_slverr :
  cover property (s_axil_bvalid && s_axil_bresp == RESP_SLVERR);
  c_w_first :
  cover property (s_axil_wvalid && s_axil_wready && !s_axil_awvalid);
  c_now_write :
  cover property (csr_root_now_valid);
  c_fence_stall :
  cover property (csr_order_fence_valid && !order_csr_fence_ready);
  c_two_errors :
  cover property (lcache_csr_err_valid && evq_csr_err_valid);

endmodule

bind utm_csr utm_csr_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .csr_evq_cons_valid   (csr_evq_cons_valid),
    .evq_csr_cons_ready   (evq_csr_cons_ready),
    .csr_evq_cons         (csr_evq_cons),
    .s_axil_awvalid       (s_axil_awvalid),
    .s_axil_awready       (s_axil_awready),
    .s_axil_wvalid        (s_axil_wvalid),
    .s_axil_wready        (s_axil_wready),
    .s_axil_bresp         (s_axil_bresp),
    .s_axil_bvalid        (s_axil_bvalid),
    .s_axil_bready        (s_axil_bready),
    .s_axil_arvalid       (s_axil_arvalid),
    .s_axil_arready       (s_axil_arready),
    .s_axil_rdata         (s_axil_rdata),
    .s_axil_rresp         (s_axil_rresp),
    .s_axil_rvalid        (s_axil_rvalid),
    .s_axil_rready        (s_axil_rready),
    .irq_error            (irq_error),
    .enable               (cfg.enable),
    .root_csr_idle        (root_csr_idle),
    .ingress_csr_idle     (ingress_csr_idle),
    .csr_root_now_valid   (csr_root_now_valid),
    .irq_status           (irq_status),
    .irq_enable           (irq_enable),
    .csr_order_fence_valid(csr_order_fence_valid),
    .order_csr_fence_ready(order_csr_fence_ready),
    .csr_order_fence      (csr_order_fence),
    .csr_sweep_start_valid(csr_sweep_start_valid),
    .csr_sweep_start      (csr_sweep_start),
    .sweep_csr_status     (sweep_csr_status),
    .lcache_csr_err_valid (lcache_csr_err_valid),
    .lcache_csr_err       (lcache_csr_err),
    .evq_csr_err_valid    (evq_csr_err_valid),
    .evq_csr_err          (evq_csr_err),
    .evq_csr_ring_fail    (evq_csr_ring_fail),
    .owner_enable         (owner_enable)
);
