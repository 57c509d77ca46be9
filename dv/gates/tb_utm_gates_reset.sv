// ============================================================================
// tb_utm_gates_reset.sv
// Control outputs of the netlist out of reset
// ============================================================================

module tb_utm_gates_reset;
  import utm_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 4000;
  localparam time         HALF_PERIOD  = 5ns;

  // --------------------------------------------------------------------------
  // Ports of the netlist
  // --------------------------------------------------------------------------

  logic                               clk;
  logic                               rst_n;

  logic [PORTS-1:0]                   s_cmd_tvalid;
  logic [PORTS-1:0]                   s_cmd_tready;
  logic [PORTS-1:0][127:0]            s_cmd_tdata;
  logic [PORTS-1:0]                   m_rsp_tvalid;
  logic [PORTS-1:0]                   m_rsp_tready;
  logic [PORTS-1:0][63:0]             m_rsp_tdata;

  logic [AXI_ID_BITS-1:0]             m_axi_awid;
  logic [ADDR_BITS-1:0]               m_axi_awaddr;
  logic [7:0]                         m_axi_awlen;
  logic [2:0]                         m_axi_awsize;
  logic [1:0]                         m_axi_awburst;
  logic                               m_axi_awvalid;
  logic                               m_axi_awready;
  logic [AXI_DATA_BITS-1:0]           m_axi_wdata;
  logic [AXI_STRB_BITS-1:0]           m_axi_wstrb;
  logic                               m_axi_wlast;
  logic                               m_axi_wvalid;
  logic                               m_axi_wready;
  logic [AXI_ID_BITS-1:0]             m_axi_bid;
  logic [1:0]                         m_axi_bresp;
  logic                               m_axi_bvalid;
  logic                               m_axi_bready;
  logic [AXI_ID_BITS-1:0]             m_axi_arid;
  logic [ADDR_BITS-1:0]               m_axi_araddr;
  logic [7:0]                         m_axi_arlen;
  logic [2:0]                         m_axi_arsize;
  logic [1:0]                         m_axi_arburst;
  logic                               m_axi_arvalid;
  logic                               m_axi_arready;
  logic [AXI_ID_BITS-1:0]             m_axi_rid;
  logic [AXI_DATA_BITS-1:0]           m_axi_rdata;
  logic [1:0]                         m_axi_rresp;
  logic                               m_axi_rlast;
  logic                               m_axi_rvalid;
  logic                               m_axi_rready;

  logic [AXIL_ADDR_BITS-1:0]          s_axil_awaddr;
  logic                               s_axil_awvalid;
  logic                               s_axil_awready;
  logic [AXIL_DATA_BITS-1:0]          s_axil_wdata;
  logic [AXIL_DATA_BITS/8-1:0]        s_axil_wstrb;
  logic                               s_axil_wvalid;
  logic                               s_axil_wready;
  logic [1:0]                         s_axil_bresp;
  logic                               s_axil_bvalid;
  logic                               s_axil_bready;
  logic [AXIL_ADDR_BITS-1:0]          s_axil_araddr;
  logic                               s_axil_arvalid;
  logic                               s_axil_arready;
  logic [AXIL_DATA_BITS-1:0]          s_axil_rdata;
  logic [1:0]                         s_axil_rresp;
  logic                               s_axil_rvalid;
  logic                               s_axil_rready;

  logic [OWNERS-1:0]                  irq_event;
  logic                               irq_error;

  utm_top u_dut (.*);

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [PORTS-1:0]  cmd_tready;
    logic [PORTS-1:0]  rsp_tvalid;
    logic              axi_awvalid;
    logic              axi_wvalid;
    logic              axi_bready;
    logic              axi_arvalid;
    logic              axi_rready;
    logic              axil_awready;
    logic              axil_wready;
    logic              axil_bvalid;
    logic              axil_arready;
    logic              axil_rvalid;
    logic [OWNERS-1:0] irq_event;
    logic              irq_error;
  } control_outputs_t;

  control_outputs_t control_outputs;

  assign control_outputs = '{
    cmd_tready:   s_cmd_tready,
    rsp_tvalid:   m_rsp_tvalid,
    axi_awvalid:  m_axi_awvalid,
    axi_wvalid:   m_axi_wvalid,
    axi_bready:   m_axi_bready,
    axi_arvalid:  m_axi_arvalid,
    axi_rready:   m_axi_rready,
    axil_awready: s_axil_awready,
    axil_wready:  s_axil_wready,
    axil_bvalid:  s_axil_bvalid,
    axil_arready: s_axil_arready,
    axil_rvalid:  s_axil_rvalid,
    irq_event:    irq_event,
    irq_error:    irq_error
  };

  // --------------------------------------------------------------------------
  // Clock and idle inputs
  // --------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  // Payloads stay unknown while their valids are low, so that an unknown
  // payload reaching a control output shows too.
  initial begin
    rst_n          = 1'b0;
    s_cmd_tvalid   = '0;
    s_cmd_tdata    = 'x;
    m_rsp_tready   = '1;
    m_axi_awready  = 1'b1;
    m_axi_wready   = 1'b1;
    m_axi_bid      = 'x;
    m_axi_bresp    = 'x;
    m_axi_bvalid   = 1'b0;
    m_axi_arready  = 1'b1;
    m_axi_rid      = 'x;
    m_axi_rdata    = 'x;
    m_axi_rresp    = 'x;
    m_axi_rlast    = 1'bx;
    m_axi_rvalid   = 1'b0;
    s_axil_awaddr  = 'x;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = 'x;
    s_axil_wstrb   = 'x;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b1;
    s_axil_araddr  = 'x;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
  end

  // --------------------------------------------------------------------------
  // Reset, then every cycle checked
  // --------------------------------------------------------------------------

  int unsigned unknown_cycles;

  initial begin
    unknown_cycles = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Write data has no reset, so a known value here would mean that the run
    // did not start from X
    if (!$isunknown(m_axi_wdata)) begin
      $error("write data known out of reset: the netlist did not start from X");
    end

    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control_outputs)) begin
        if (unknown_cycles < 8) begin
          $error("cycle %0d after reset: control outputs unknown %b", cycle, control_outputs);
        end
        unknown_cycles++;
      end
    end

    if (unknown_cycles != 0) begin
      $error("control outputs unknown in %0d of %0d cycles after reset", unknown_cycles,
             CHECK_CYCLES);
    end else begin
      $display("PASS control outputs known for %0d cycles after reset", CHECK_CYCLES);
    end
    $finish;
  end

  // Known already while reset is held
  initial begin
    @(negedge clk);
    while (!rst_n) begin
      if ($isunknown(control_outputs)) begin
        $error("control outputs unknown during reset %b", control_outputs);
      end
      @(negedge clk);
    end
  end

endmodule
