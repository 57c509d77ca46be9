// ============================================================================
// utm_axim.sv
// AXI4 memory master for the leaf cache and event queue
// ============================================================================

module utm_axim
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // leaf cache
    input  logic       lcache_axim_ar_valid,
    output logic       axim_lcache_ar_ready,
    input  axi_addr_t  lcache_axim_ar,
    output logic       axim_lcache_r_valid,
    output axi_rbeat_t axim_lcache_r,
    input  logic       lcache_axim_aw_valid,
    output logic       axim_lcache_aw_ready,
    input  axi_addr_t  lcache_axim_aw,
    input  logic       lcache_axim_w_valid,
    output logic       axim_lcache_w_ready,
    input  axi_wbeat_t lcache_axim_w,
    output logic       axim_lcache_b_valid,
    output axi_bresp_t axim_lcache_b,

    // event queue
    input  logic       evq_axim_aw_valid,
    output logic       axim_evq_aw_ready,
    input  axi_addr_t  evq_axim_aw,
    input  logic       evq_axim_w_valid,
    output logic       axim_evq_w_ready,
    input  axi_wbeat_t evq_axim_w,
    output logic       axim_evq_b_valid,
    output axi_bresp_t axim_evq_b,

    // AXI4 master
    output logic [  AXI_ID_BITS-1:0] m_axi_awid,
    output logic [    ADDR_BITS-1:0] m_axi_awaddr,
    output logic [              7:0] m_axi_awlen,
    output logic [              2:0] m_axi_awsize,
    output logic [              1:0] m_axi_awburst,
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic [AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic [AXI_STRB_BITS-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    input  logic [  AXI_ID_BITS-1:0] m_axi_bid,
    input  logic [              1:0] m_axi_bresp,
    input  logic                     m_axi_bvalid,
    output logic                     m_axi_bready,
    output logic [  AXI_ID_BITS-1:0] m_axi_arid,
    output logic [    ADDR_BITS-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [  AXI_ID_BITS-1:0] m_axi_rid,
    input  logic [AXI_DATA_BITS-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_BITS = $clog2(ORDER_DEPTH);

  typedef enum logic {
    SRC_LCACHE = 1'b0,
    SRC_EVQ    = 1'b1
  } source_e;

  // granted burst waiting for its write data
  typedef struct packed {
    source_e    source;
    logic [7:0] len;
  } order_t;

  // --------------------------------------------------------------------------
  // Response acceptance
  // --------------------------------------------------------------------------

  // R and B are taken in every cycle out of reset. The flop is low in reset
  // and in the first cycle after it.
  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign m_axi_rready = run_q;
  assign m_axi_bready = run_q;

  // --------------------------------------------------------------------------
  // Read address
  // --------------------------------------------------------------------------

  axi_addr_t ar_out;
  logic      ar_out_valid;

  utm_axim_slice #(
      .WIDTH($bits(axi_addr_t))
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lcache_axim_ar_valid),
      .in_ready (axim_lcache_ar_ready),
      .in_data  (lcache_axim_ar),
      .out_valid(ar_out_valid),
      .out_ready(m_axi_arready),
      .out_data (ar_out)
  );

  assign m_axi_arvalid = ar_out_valid;
  assign m_axi_arid    = ar_out.id;
  assign m_axi_araddr  = ar_out.addr;
  assign m_axi_arlen   = ar_out.len;
  assign m_axi_arsize  = ar_out.size;
  assign m_axi_arburst = BURST_INCR;

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  logic       r_valid_q;
  axi_rbeat_t r_q;
  logic       r_take;

  assign r_take = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_take;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_q.id   <= m_axi_rid;
      r_q.data <= m_axi_rdata;
      r_q.resp <= axi_resp_e'(m_axi_rresp);
      r_q.last <= m_axi_rlast;
    end
  end

  assign axim_lcache_r_valid = r_valid_q;
  assign axim_lcache_r       = r_q;

  // --------------------------------------------------------------------------
  // Write responses
  // --------------------------------------------------------------------------

  // IDs 16 and up belong to the event queue
  logic       b_take;
  logic       b_lcache_valid_q;
  logic       b_evq_valid_q;
  axi_bresp_t b_q;

  assign b_take = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_lcache_valid_q <= 1'b0;
      b_evq_valid_q    <= 1'b0;
    end else begin
      b_lcache_valid_q <= b_take && !m_axi_bid[AXI_ID_BITS-1];
      b_evq_valid_q    <= b_take && m_axi_bid[AXI_ID_BITS-1];
    end
  end

  always_ff @(posedge clk) begin
    if (b_take) begin
      b_q.id   <= m_axi_bid;
      b_q.resp <= axi_resp_e'(m_axi_bresp);
    end
  end

  assign axim_lcache_b_valid = b_lcache_valid_q;
  assign axim_lcache_b       = b_q;
  assign axim_evq_b_valid    = b_evq_valid_q;
  assign axim_evq_b          = b_q;

  // --------------------------------------------------------------------------
  // Write address arbitration
  // --------------------------------------------------------------------------

  logic      aw_in_ready;
  logic      aw_room;
  logic      grant_lcache;
  logic      grant_evq;
  logic      aw_push;
  source_e   last_source_q;
  axi_addr_t aw_in;
  axi_addr_t aw_out;
  logic      aw_out_valid;
  logic      order_full;

  // A burst is granted only with room for it in the order queue, and the
  // client not granted last wins when both ask.
  assign aw_room = aw_in_ready && !order_full;
  assign grant_lcache = aw_room && lcache_axim_aw_valid
                        && (!evq_axim_aw_valid || last_source_q == SRC_EVQ);
  assign grant_evq    = aw_room && evq_axim_aw_valid
                        && (!lcache_axim_aw_valid || last_source_q == SRC_LCACHE);
  assign aw_push = grant_lcache || grant_evq;
  assign aw_in = grant_evq ? evq_axim_aw : lcache_axim_aw;

  assign axim_lcache_aw_ready = grant_lcache;
  assign axim_evq_aw_ready = grant_evq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_source_q <= SRC_LCACHE;
    end else if (aw_push) begin
      last_source_q <= grant_evq ? SRC_EVQ : SRC_LCACHE;
    end
  end

  utm_axim_slice #(
      .WIDTH($bits(axi_addr_t))
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_out_valid),
      .out_ready(m_axi_awready),
      .out_data (aw_out)
  );

  assign m_axi_awvalid = aw_out_valid;
  assign m_axi_awid    = aw_out.id;
  assign m_axi_awaddr  = aw_out.addr;
  assign m_axi_awlen   = aw_out.len;
  assign m_axi_awsize  = aw_out.size;
  assign m_axi_awburst = BURST_INCR;

  // --------------------------------------------------------------------------
  // Order queue of granted bursts
  // --------------------------------------------------------------------------

  order_t                  order_q       [ORDER_DEPTH];
  logic   [  ORDER_BITS:0] order_count_q;
  logic   [ORDER_BITS-1:0] order_write_q;
  logic   [ORDER_BITS-1:0] order_read_q;
  order_t                  order_head;
  logic                    order_valid;
  logic                    order_pop;
  order_t                  order_in;

  assign order_in.source = grant_evq ? SRC_EVQ : SRC_LCACHE;
  assign order_in.len    = aw_in.len;
  assign order_full      = order_count_q == (ORDER_BITS + 1)'(ORDER_DEPTH);
  assign order_valid     = order_count_q != '0;
  assign order_head      = order_q[order_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count_q <= '0;
      order_write_q <= '0;
      order_read_q  <= '0;
    end else begin
      if (aw_push) begin
        order_write_q <= order_write_q + 1'b1;
      end
      if (order_pop) begin
        order_read_q <= order_read_q + 1'b1;
      end
      if (aw_push && !order_pop) begin
        order_count_q <= order_count_q + 1'b1;
      end else if (!aw_push && order_pop) begin
        order_count_q <= order_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_push) begin
      order_q[order_write_q] <= order_in;
    end
  end

  // --------------------------------------------------------------------------
  // Write data
  // --------------------------------------------------------------------------

  logic             w_in_ready;
  logic             w_in_valid;
  logic             w_push;
  logic             w_last;
  logic       [7:0] beat_q;
  axi_wbeat_t       w_in;
  axi_wbeat_t       w_out;
  logic             w_out_valid;

  // Beats follow the head of the order queue, and wlast comes from its
  // length rather than from the client.
  assign w_in_valid = order_valid && (order_head.source == SRC_EVQ ? evq_axim_w_valid
                                                                   : lcache_axim_w_valid);
  assign w_push = w_in_valid && w_in_ready;
  assign w_last = beat_q == order_head.len;
  assign order_pop = w_push && w_last;

  assign axim_lcache_w_ready = order_valid && order_head.source == SRC_LCACHE && w_in_ready;
  assign axim_evq_w_ready = order_valid && order_head.source == SRC_EVQ && w_in_ready;

  always_comb begin
    w_in      = order_head.source == SRC_EVQ ? evq_axim_w : lcache_axim_w;
    w_in.last = w_last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (w_push) begin
      beat_q <= w_last ? '0 : beat_q + 1'b1;
    end
  end

  utm_axim_slice #(
      .WIDTH($bits(axi_wbeat_t))
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_in_valid),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(w_out_valid),
      .out_ready(m_axi_wready),
      .out_data (w_out)
  );

  assign m_axi_wvalid = w_out_valid;
  assign m_axi_wdata  = w_out.data;
  assign m_axi_wstrb  = w_out.strb;
  assign m_axi_wlast  = w_out.last;

endmodule
