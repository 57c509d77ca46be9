// ============================================================================
// utm_csr_ingress_bench.sv
// Registers and command ingress joined for the time base tests
// ============================================================================

module utm_csr_ingress_bench
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register port
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input  logic                      s_axil_awvalid,
    output logic                      s_axil_awready,
    input  logic [AXIL_DATA_BITS-1:0] s_axil_wdata,
    input  logic [               3:0] s_axil_wstrb,
    input  logic                      s_axil_wvalid,
    output logic                      s_axil_wready,
    output logic [               1:0] s_axil_bresp,
    output logic                      s_axil_bvalid,
    input  logic                      s_axil_bready,
    input  logic [AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input  logic                      s_axil_arvalid,
    output logic                      s_axil_arready,
    output logic [AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [               1:0] s_axil_rresp,
    output logic                      s_axil_rvalid,
    input  logic                      s_axil_rready,

    // command ports
    input  logic [PORTS-1:0]        s_cmd_tvalid,
    output logic [PORTS-1:0]        s_cmd_tready,
    input  logic [PORTS-1:0][127:0] s_cmd_tdata,
    output logic [PORTS-1:0]        m_rsp_tvalid,
    input  logic [PORTS-1:0]        m_rsp_tready,
    output logic [PORTS-1:0][ 63:0] m_rsp_tdata,

    // window, driven by the test
    output logic        ingress_order_cmd_valid,
    input  logic        order_ingress_cmd_ready,
    output win_cmd_t    ingress_order_cmd,
    input  logic        order_ingress_cpl_valid,
    input  completion_t order_ingress_cpl,

    // time base
    input  logic                 root_csr_idle,
    output logic                 csr_root_now_valid,
    output logic [TIME_BITS-1:0] csr_root_now
);

  // --------------------------------------------------------------------------
  // Nets between the two units
  // --------------------------------------------------------------------------

  global_cfg_t                              cfg;
  owner_cfg_t  [OWNERS-1:0]                 owner_cfg;
  logic        [OWNERS-1:0][COUNT_BITS-1:0] ingress_csr_count;
  logic                                     ingress_csr_idle;
  logic        [OWNERS-1:0]                 ingress_sweep_busy;
  logic                                     ingress_csr_stat_valid;
  cmd_stat_t                                ingress_csr_stat;
  logic                                     csr_evq_cons_valid;
  cons_write_t                              csr_evq_cons;
  logic        [OWNERS-1:0]                 csr_evq_ring_reset;
  logic                                     csr_order_fence_valid;
  fence_clear_t                             csr_order_fence;
  logic                                     csr_sweep_start_valid;
  sweep_ctrl_t                              csr_sweep_start;
  logic                                     irq_error;
  logic                                     ingress_root_gate_valid;
  logic        [TIME_BITS-1:0]              ingress_root_gate_deadline;
  logic                                     evq_ingress_release_valid;
  logic                                     sweep_ingress_release_valid;

  // STOPs alone take no gate entry, so the gate is left closed
  assign evq_ingress_release_valid   = 1'b0;
  assign sweep_ingress_release_valid = 1'b0;

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------

  utm_ingress u_ingress (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .now                        (csr_root_now),
      .cfg                        (cfg),
      .owner_cfg                  (owner_cfg),
      .init_done                  (1'b1),
      .s_cmd_tvalid               (s_cmd_tvalid),
      .s_cmd_tready               (s_cmd_tready),
      .s_cmd_tdata                (s_cmd_tdata),
      .m_rsp_tvalid               (m_rsp_tvalid),
      .m_rsp_tready               (m_rsp_tready),
      .m_rsp_tdata                (m_rsp_tdata),
      .ingress_order_cmd_valid    (ingress_order_cmd_valid),
      .order_ingress_cmd_ready    (order_ingress_cmd_ready),
      .ingress_order_cmd          (ingress_order_cmd),
      .order_ingress_cpl_valid    (order_ingress_cpl_valid),
      .order_ingress_cpl          (order_ingress_cpl),
      .ingress_root_gate_valid    (ingress_root_gate_valid),
      .ingress_root_gate_deadline (ingress_root_gate_deadline),
      .root_ingress_gate_ready    (1'b0),
      .root_ingress_gate_id       ('0),
      .evq_ingress_release_valid  (evq_ingress_release_valid),
      .evq_ingress_release        ('0),
      .sweep_ingress_release_valid(sweep_ingress_release_valid),
      .sweep_ingress_release      ('0),
      .ingress_csr_count          (ingress_csr_count),
      .ingress_csr_idle           (ingress_csr_idle),
      .ingress_sweep_busy         (ingress_sweep_busy),
      .ingress_csr_stat_valid     (ingress_csr_stat_valid),
      .ingress_csr_stat           (ingress_csr_stat)
  );

  utm_csr u_csr (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .now                   (csr_root_now),
      .root_min              ('0),
      .init_done             (1'b1),
      .root_csr_idle         (root_csr_idle),
      .ingress_csr_idle      (ingress_csr_idle),
      .csr_root_now_valid    (csr_root_now_valid),
      .csr_root_now          (csr_root_now),
      .cfg                   (cfg),
      .owner_cfg             (owner_cfg),
      .owner_count           (ingress_csr_count),
      .csr_evq_cons_valid    (csr_evq_cons_valid),
      .evq_csr_cons_ready    (1'b0),
      .csr_evq_cons          (csr_evq_cons),
      .evq_csr_cons_refused  (1'b0),
      .evq_csr_ring          ('0),
      .csr_evq_ring_reset    (csr_evq_ring_reset),
      .evq_csr_ring_fail     ('0),
      .lcache_csr_err_valid  (1'b0),
      .lcache_csr_err        ('0),
      .evq_csr_err_valid     (1'b0),
      .evq_csr_err           ('0),
      .irq_error             (irq_error),
      .ingress_csr_stat_valid(ingress_csr_stat_valid),
      .ingress_csr_stat      (ingress_csr_stat),
      .evq_csr_stat_valid    (1'b0),
      .evq_csr_stat          ('0),
      .csr_order_fence_valid (csr_order_fence_valid),
      .order_csr_fence_ready (1'b0),
      .csr_order_fence       (csr_order_fence),
      .csr_sweep_start_valid (csr_sweep_start_valid),
      .csr_sweep_start       (csr_sweep_start),
      .sweep_csr_status      ('0),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready)
  );

endmodule
