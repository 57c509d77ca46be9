// ============================================================================
// utm_axim_checker.sv
// AXI protocol assertions of the memory master
// ============================================================================

module utm_axim_checker
  import utm_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     lcache_axim_aw_valid,
    input logic                     axim_lcache_aw_ready,
    input logic [  AXI_ID_BITS-1:0] lcache_aw_id,
    input logic [              7:0] lcache_aw_len,
    input logic                     lcache_axim_w_valid,
    input logic                     axim_lcache_w_ready,
    input logic                     lcache_w_last,
    input logic                     evq_axim_aw_valid,
    input logic                     axim_evq_aw_ready,
    input logic [  AXI_ID_BITS-1:0] evq_aw_id,
    input logic [              7:0] evq_aw_len,
    input logic                     evq_axim_w_valid,
    input logic                     axim_evq_w_ready,
    input logic                     evq_w_last,
    input logic                     axim_lcache_ar_ready,
    input logic                     axim_lcache_r_valid,
    input logic                     axim_lcache_b_valid,
    input logic                     axim_evq_b_valid,
    input logic [  AXI_ID_BITS-1:0] evq_b_id,
    input logic [  AXI_ID_BITS-1:0] m_axi_awid,
    input logic [    ADDR_BITS-1:0] m_axi_awaddr,
    input logic [              7:0] m_axi_awlen,
    input logic [              2:0] m_axi_awsize,
    input logic [              1:0] m_axi_awburst,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic [AXI_DATA_BITS-1:0] m_axi_wdata,
    input logic [AXI_STRB_BITS-1:0] m_axi_wstrb,
    input logic                     m_axi_wlast,
    input logic                     m_axi_wvalid,
    input logic                     m_axi_wready,
    input logic [  AXI_ID_BITS-1:0] m_axi_bid,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input logic [  AXI_ID_BITS-1:0] m_axi_arid,
    input logic [    ADDR_BITS-1:0] m_axi_araddr,
    input logic [              7:0] m_axi_arlen,
    input logic [              2:0] m_axi_arsize,
    input logic [              1:0] m_axi_arburst,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [  AXI_ID_BITS-1:0] m_axi_rid,
    input logic                     m_axi_rlast,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic [              2:0] order_count_q
);

  localparam int unsigned IDS = 1 << AXI_ID_BITS;
  localparam int unsigned BURSTS = 64;
  localparam int unsigned BURST_BITS = $clog2(BURSTS);
  localparam int unsigned ORDER_DEPTH = 4;

  default clocking cb @(posedge clk);
  endclocking

  // --------------------------------------------------------------------------
  // Nothing moves in reset
  // --------------------------------------------------------------------------

  // assertions wait for a first reset
  logic reset_seen_q;

  utm_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen_q)
  );

  // The flag is taken as sampled, so the edge at which the flops first take
  // the reset is not checked. A random start state that holds the reset at
  // time zero gives no reset edge before it.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (reset_seen_q && !rst_n && $past(
      !rst_n
  ) |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid && !m_axi_rready && !m_axi_bready &&
      !axim_lcache_aw_ready && !axim_lcache_w_ready && !axim_lcache_ar_ready && !axim_evq_aw_ready
      && !axim_evq_w_ready && !axim_lcache_r_valid && !axim_lcache_b_valid && !axim_evq_b_valid)
  else $error("AXI transfer while in reset");

  // the remaining checks pause while the reset is asserted
  default disable iff (!rst_n || !reset_seen_q);
  /* verilator lint_on SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Payload holds until ready
  // --------------------------------------------------------------------------

  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else $error("AW changed while waiting for ready");

  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("W changed while waiting for ready");

  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else $error("AR changed while waiting for ready");

  a_incr :
  assert property ((m_axi_awvalid |-> m_axi_awburst == 2'b01) and (m_axi_arvalid |-> m_axi_arburst == 2'b01))
  else $error("burst type other than INCR");

  // ready rises with the first clock edge after reset, before which the
  // subordinate may not assert a valid
  a_ready_high :
  assert property ($past(rst_n) |-> m_axi_rready && m_axi_bready)
  else $error("read data or write response stalled out of reset");

  // --------------------------------------------------------------------------
  // Clients
  // --------------------------------------------------------------------------

  a_one_grant :
  assert property (!(axim_lcache_aw_ready && lcache_axim_aw_valid
                     && axim_evq_aw_ready && evq_axim_aw_valid))
  else $error("both write clients granted in one cycle");

  a_order_bound :
  assert property (order_count_q <= 3'(ORDER_DEPTH))
  else $error("order queue overflow");

  a_evq_single :
  assert property (evq_axim_aw_valid |-> evq_aw_len == 8'd0
                   && (evq_aw_id == WID_EVENT || evq_aw_id == WID_PROD))
  else $error("event queue write not a single beat with its own ID");

  a_lcache_wid :
  assert property (lcache_axim_aw_valid |-> lcache_aw_id < AXI_ID_BITS'(WB_ENTRIES))
  else $error("writeback ID outside the writeback entries");

  a_evq_b_route :
  assert property (axim_evq_b_valid |-> evq_b_id == WID_EVENT || evq_b_id == WID_PROD)
  else $error("event queue response with a foreign ID");

  // --------------------------------------------------------------------------
  // Write bursts in grant order, wlast on the last beat
  // --------------------------------------------------------------------------

  logic [           7:0] burst_len_q   [BURSTS];
  logic                  burst_evq_q   [BURSTS];
  logic [  BURST_BITS:0] burst_count_q;
  logic [BURST_BITS-1:0] burst_write_q;
  logic [BURST_BITS-1:0] burst_read_q;
  logic [           7:0] burst_beat_q;
  logic                  lcache_grant;
  logic                  evq_grant;
  logic                  w_beat;
  logic                  w_beat_last;

  assign lcache_grant = lcache_axim_aw_valid && axim_lcache_aw_ready;
  assign evq_grant    = evq_axim_aw_valid && axim_evq_aw_ready;
  assign w_beat       = m_axi_wvalid && m_axi_wready;
  assign w_beat_last  = burst_beat_q == burst_len_q[burst_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_count_q <= '0;
      burst_write_q <= '0;
      burst_read_q  <= '0;
      burst_beat_q  <= '0;
    end else begin
      if (lcache_grant || evq_grant) begin
        burst_len_q[burst_write_q] <= evq_grant ? evq_aw_len : lcache_aw_len;
        burst_evq_q[burst_write_q] <= evq_grant;
        burst_write_q              <= burst_write_q + 1'b1;
      end
      if (w_beat) begin
        burst_beat_q <= w_beat_last ? '0 : burst_beat_q + 1'b1;
        if (w_beat_last) begin
          burst_read_q <= burst_read_q + 1'b1;
        end
      end
      burst_count_q <= burst_count_q + (BURST_BITS + 1)'(lcache_grant || evq_grant)
                       - (BURST_BITS + 1)'(w_beat && w_beat_last);
    end
  end

  a_w_granted :
  assert property (w_beat |-> burst_count_q != '0)
  else $error("write beat without a granted burst");

  a_wlast :
  assert property (w_beat |-> m_axi_wlast == w_beat_last)
  else $error("wlast not on the last beat of its burst");

  // The clients mark their own last beat, which must agree with the length
  // of the burst they asked for. Client beats run ahead of the bus beats by
  // the W slice, so they follow their own read pointer.
  logic [BURST_BITS-1:0] client_read_q;
  logic [           7:0] client_beat_q;
  logic                  lcache_beat;
  logic                  evq_beat;
  logic                  client_last;
  logic                  client_head_evq;
  logic [           7:0] client_len;

  assign lcache_beat     = lcache_axim_w_valid && axim_lcache_w_ready;
  assign evq_beat        = evq_axim_w_valid && axim_evq_w_ready;
  assign client_last     = evq_beat ? evq_w_last : lcache_w_last;
  assign client_head_evq = burst_evq_q[client_read_q];
  assign client_len      = burst_len_q[client_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_read_q <= '0;
      client_beat_q <= '0;
    end else if (lcache_beat || evq_beat) begin
      client_beat_q <= client_last ? '0 : client_beat_q + 1'b1;
      if (client_last) begin
        client_read_q <= client_read_q + 1'b1;
      end
    end
  end

  a_client_one :
  assert property (!(lcache_beat && evq_beat))
  else $error("write beats of both clients in one cycle");

  a_client_order :
  assert property (lcache_beat || evq_beat |-> client_head_evq == evq_beat
                   && client_read_q != burst_write_q)
  else $error("client write beat out of burst order");

  a_client_last :
  assert property (lcache_beat || evq_beat |-> client_last == (client_beat_q == client_len))
  else $error("client write beat with a wrong last");

  // --------------------------------------------------------------------------
  // Responses only for outstanding transfers
  // --------------------------------------------------------------------------

  logic [BURST_BITS:0] reads_q [IDS];
  logic [BURST_BITS:0] writes_q[IDS];
  logic                ar_take;
  logic                r_end;
  logic                aw_take;
  logic                b_take;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign r_end   = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign b_take  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        reads_q[i]  <= '0;
        writes_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < IDS; i++) begin
        reads_q[i] <= reads_q[i] + (BURST_BITS + 1)'(ar_take && m_axi_arid == AXI_ID_BITS'(i))
                      - (BURST_BITS + 1)'(r_end && m_axi_rid == AXI_ID_BITS'(i));
        writes_q[i] <= writes_q[i] + (BURST_BITS + 1)'(aw_take && m_axi_awid == AXI_ID_BITS'(i))
                       - (BURST_BITS + 1)'(b_take && m_axi_bid == AXI_ID_BITS'(i));
      end
    end
  end

  a_r_outstanding :
  assert property (m_axi_rvalid |-> reads_q[m_axi_rid] != '0)
  else $error("read data for ID %0d with no read outstanding", m_axi_rid);

  a_b_outstanding :
  assert property (m_axi_bvalid |-> writes_q[m_axi_bid] != '0)
  else $error("write response for ID %0d with no write outstanding", m_axi_bid);

  a_r_leaf :
  assert property (m_axi_rvalid |-> m_axi_rid < AXI_ID_BITS'(MSHRS))
  else $error("read data for ID %0d outside the MSHRs", m_axi_rid);

endmodule

bind utm_axim utm_axim_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .lcache_axim_aw_valid(lcache_axim_aw_valid),
    .axim_lcache_aw_ready(axim_lcache_aw_ready),
    .lcache_aw_id        (lcache_axim_aw.id),
    .lcache_aw_len       (lcache_axim_aw.len),
    .lcache_axim_w_valid (lcache_axim_w_valid),
    .axim_lcache_w_ready (axim_lcache_w_ready),
    .lcache_w_last       (lcache_axim_w.last),
    .evq_axim_aw_valid   (evq_axim_aw_valid),
    .axim_evq_aw_ready   (axim_evq_aw_ready),
    .evq_aw_id           (evq_axim_aw.id),
    .evq_aw_len          (evq_axim_aw.len),
    .evq_axim_w_valid    (evq_axim_w_valid),
    .axim_evq_w_ready    (axim_evq_w_ready),
    .evq_w_last          (evq_axim_w.last),
    .axim_lcache_ar_ready(axim_lcache_ar_ready),
    .axim_lcache_r_valid (axim_lcache_r_valid),
    .axim_lcache_b_valid (axim_lcache_b_valid),
    .axim_evq_b_valid    (axim_evq_b_valid),
    .evq_b_id            (axim_evq_b.id),
    .m_axi_awid          (m_axi_awid),
    .m_axi_awaddr        (m_axi_awaddr),
    .m_axi_awlen         (m_axi_awlen),
    .m_axi_awsize        (m_axi_awsize),
    .m_axi_awburst       (m_axi_awburst),
    .m_axi_awvalid       (m_axi_awvalid),
    .m_axi_awready       (m_axi_awready),
    .m_axi_wdata         (m_axi_wdata),
    .m_axi_wstrb         (m_axi_wstrb),
    .m_axi_wlast         (m_axi_wlast),
    .m_axi_wvalid        (m_axi_wvalid),
    .m_axi_wready        (m_axi_wready),
    .m_axi_bid           (m_axi_bid),
    .m_axi_bvalid        (m_axi_bvalid),
    .m_axi_bready        (m_axi_bready),
    .m_axi_arid          (m_axi_arid),
    .m_axi_araddr        (m_axi_araddr),
    .m_axi_arlen         (m_axi_arlen),
    .m_axi_arsize        (m_axi_arsize),
    .m_axi_arburst       (m_axi_arburst),
    .m_axi_arvalid       (m_axi_arvalid),
    .m_axi_arready       (m_axi_arready),
    .m_axi_rid           (m_axi_rid),
    .m_axi_rlast         (m_axi_rlast),
    .m_axi_rvalid        (m_axi_rvalid),
    .m_axi_rready        (m_axi_rready),
    .order_count_q       (order_count_q)
);
