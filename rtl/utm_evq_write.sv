// ============================================================================
// utm_evq_write.sv
// Event and producer-index writes and their responses
// ============================================================================

module utm_evq_write
  import utm_pkg::*;
#(
    localparam int unsigned OWNER_IDX_BITS = (OWNERS > 1) ? $clog2(OWNERS) : 1,
    localparam int unsigned SLOT_MAX_BITS  = RING_IDX_BITS - 1,
    localparam int unsigned BASE_BITS      = ADDR_BITS - 4
) (
    input logic clk,
    input logic rst_n,

    // event ready to write
    input  logic                        event_valid,
    input  event_t                      event_data,
    input  logic   [OWNER_IDX_BITS-1:0] event_owner,
    input  logic   [     BASE_BITS-1:0] event_base,
    input  logic   [ SLOT_MAX_BITS-1:0] event_slot,
    input  logic   [        OWNERS-1:0] failed,
    output logic                        event_go,
    output logic                        event_drop,

    // producer index ready to write
    input  logic                      prod_valid,
    input  logic [OWNER_IDX_BITS-1:0] prod_owner,
    input  logic [ RING_IDX_BITS-1:0] prod_value,
    input  logic [               7:0] prod_count,
    input  logic [     ADDR_BITS-1:2] prod_addr,
    output logic                      prod_go,

    // memory master
    output logic       evq_axim_aw_valid,
    input  logic       axim_evq_aw_ready,
    output axi_addr_t  evq_axim_aw,
    output logic       evq_axim_w_valid,
    input  logic       axim_evq_w_ready,
    output axi_wbeat_t evq_axim_w,
    input  logic       axim_evq_b_valid,
    input  axi_bresp_t axim_evq_b,

    // responses, one cycle after they arrive
    output logic                      b_event_s1,
    output logic                      b_prod_s1,
    output logic                      b_error_s1,
    output logic [OWNER_IDX_BITS-1:0] b_owner_s1,
    output logic [               7:0] b_count_s1,
    output logic                      b_expired_s1,
    output logic [ RING_IDX_BITS-1:0] b_value_s1,
    output logic [     ADDR_BITS-1:0] b_addr_s1
);

  localparam int unsigned EVENT_WRITES = 32;
  localparam int unsigned EVENT_WR_BITS = $clog2(EVENT_WRITES);
  localparam int unsigned PROD_WRITES = (OWNERS > 1) ? OWNERS : 2;
  localparam int unsigned PROD_WR_BITS = $clog2(PROD_WRITES);
  localparam logic [2:0] SIZE_EVENT = 3'd4;
  localparam logic [2:0] SIZE_PROD = 3'd2;

  typedef logic [OWNER_IDX_BITS-1:0] owner_idx_t;
  typedef logic [RING_IDX_BITS-1:0] ring_idx_t;

  typedef struct packed {
    owner_idx_t           owner;
    logic [7:0]           count;
    ring_idx_t            value;
    logic [ADDR_BITS-1:2] addr;
  } prod_write_t;

  localparam int unsigned PROD_WRITE_BITS = $bits(prod_write_t);

  typedef struct packed {
    owner_idx_t           owner;
    logic                 expired;
    logic [ADDR_BITS-1:0] addr;
  } event_write_t;

  // --------------------------------------------------------------------------
  // Write issue
  // --------------------------------------------------------------------------

  logic                       out_free;
  logic                       event_ok;
  logic                       prod_turn_q;
  logic                       aw_valid_q;
  logic                       w_valid_q;
  axi_addr_t                  aw_q;
  axi_wbeat_t                 w_q;
  logic       [ADDR_BITS-1:0] event_addr;
  logic                       event_room;

  // The address and the data of a write leave together, and the next write
  // waits until both were taken.
  assign out_free   = (!aw_valid_q || axim_evq_aw_ready) && (!w_valid_q || axim_evq_w_ready);
  assign event_ok   = event_valid && event_room && !event_drop;
  assign event_go   = out_free && event_ok && (!prod_valid || !prod_turn_q);
  assign prod_go    = out_free && prod_valid && (!event_ok || prod_turn_q);
  assign event_addr = {event_base + BASE_BITS'(event_slot), 4'h0};

  always_comb begin
    event_drop = 1'b0;
    for (int o = 0; o < OWNERS; o++) begin
      if (event_owner == owner_idx_t'(o)) begin
        event_drop = event_valid && failed[o];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_turn_q <= 1'b0;
      aw_valid_q  <= 1'b0;
      w_valid_q   <= 1'b0;
    end else begin
      if (event_go || prod_go) begin
        prod_turn_q <= event_go;
      end
      if (event_go || prod_go) begin
        aw_valid_q <= 1'b1;
      end else if (axim_evq_aw_ready) begin
        aw_valid_q <= 1'b0;
      end
      if (event_go || prod_go) begin
        w_valid_q <= 1'b1;
      end else if (axim_evq_w_ready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (event_go) begin
      aw_q.id   <= WID_EVENT;
      aw_q.addr <= event_addr;
      aw_q.len  <= '0;
      aw_q.size <= SIZE_EVENT;
      w_q.data  <= {(AXI_DATA_BITS / 128) {event_data}};
      w_q.strb  <= AXI_STRB_BITS'(16'hFFFF) << {event_addr[5:4], 4'h0};
      w_q.last  <= 1'b1;
    end else if (prod_go) begin
      aw_q.id   <= WID_PROD;
      aw_q.addr <= {prod_addr, 2'b00};
      aw_q.len  <= '0;
      aw_q.size <= SIZE_PROD;
      w_q.data  <= {(AXI_DATA_BITS / 32) {32'(prod_value)}};
      w_q.strb  <= AXI_STRB_BITS'(4'hF) << {prod_addr[5:2], 2'b00};
      w_q.last  <= 1'b1;
    end
  end

  assign evq_axim_aw_valid = aw_valid_q;
  assign evq_axim_aw       = aw_q;
  assign evq_axim_w_valid  = w_valid_q;
  assign evq_axim_w        = w_q;

  // --------------------------------------------------------------------------
  // Writes awaiting their responses
  // --------------------------------------------------------------------------

  // Responses of one ID return in issue order, so each queue head names the
  // owner of the next response.
  event_write_t                     event_wr_q        [EVENT_WRITES];
  event_write_t                     event_wr_in;
  logic         [EVENT_WR_BITS-1:0] event_wr_write_q;
  logic         [EVENT_WR_BITS-1:0] event_wr_read_q;
  logic         [  EVENT_WR_BITS:0] event_wr_count_q;
  logic         [ PROD_WR_BITS-1:0] prod_wr_write_q;
  logic         [ PROD_WR_BITS-1:0] prod_wr_read_q;
  logic         [ PROD_WR_BITS-1:0] prod_wr_read_next;
  logic         [ PROD_WR_BITS-1:0] prod_wr_read_addr;
  logic         [   PROD_WR_BITS:0] prod_wr_count_q;
  logic                             b_event;
  logic                             b_prod;
  prod_write_t                      prod_wr_in;

  assign event_room          = event_wr_count_q != (EVENT_WR_BITS + 1)'(EVENT_WRITES);
  assign b_event             = axim_evq_b_valid && axim_evq_b.id == WID_EVENT;
  assign b_prod              = axim_evq_b_valid && axim_evq_b.id == WID_PROD;

  assign prod_wr_in.owner    = prod_owner;
  assign prod_wr_in.count    = prod_count;
  assign prod_wr_in.value    = prod_value;
  assign prod_wr_in.addr     = prod_addr;

  assign event_wr_in.owner   = event_owner;
  assign event_wr_in.expired = event_data.status == EV_EXPIRED;
  assign event_wr_in.addr    = event_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_wr_write_q <= '0;
      event_wr_read_q  <= '0;
      event_wr_count_q <= '0;
      prod_wr_write_q  <= '0;
      prod_wr_read_q   <= '0;
      prod_wr_count_q  <= '0;
    end else begin
      if (event_go) begin
        event_wr_write_q <= event_wr_write_q + 1'b1;
      end
      if (b_event) begin
        event_wr_read_q <= event_wr_read_q + 1'b1;
      end
      if (event_go != b_event) begin
        event_wr_count_q <= event_go ? event_wr_count_q + 1'b1 : event_wr_count_q - 1'b1;
      end

      if (prod_go) begin
        prod_wr_write_q <= prod_wr_write_q == PROD_WR_BITS'(PROD_WRITES - 1) ? '0
                                                                             : prod_wr_write_q + 1'b1;
      end
      if (b_prod) begin
        prod_wr_read_q <= prod_wr_read_next;
      end
      if (prod_go != b_prod) begin
        prod_wr_count_q <= prod_go ? prod_wr_count_q + 1'b1 : prod_wr_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (event_go) begin
      event_wr_q[event_wr_write_q] <= event_wr_in;
    end
  end

  // --------------------------------------------------------------------------
  // Producer-index queue
  // --------------------------------------------------------------------------

  // The queue head is read again in every cycle, so the RAM output holds it
  // whenever a response arrives. A write to the head address collides with
  // that read only in its own cycle, and its response cannot return before
  // the next read.
  logic [PROD_WRITE_BITS-1:0] prod_ram_rd_data;

  assign prod_wr_read_next = prod_wr_read_q == PROD_WR_BITS'(PROD_WRITES - 1) ? '0
                                                                               : prod_wr_read_q + 1'b1;
  assign prod_wr_read_addr = b_prod ? prod_wr_read_next : prod_wr_read_q;

  utm_ram_1r1w #(
      .WIDTH(PROD_WRITE_BITS),
      .DEPTH(PROD_WRITES)
  ) u_prod_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(prod_wr_read_addr),
      .rd_data(prod_ram_rd_data),
      .wr_en  (prod_go),
      .wr_addr(prod_wr_write_q),
      .wr_data(prod_wr_in)
  );

  // --------------------------------------------------------------------------
  // Write responses
  // --------------------------------------------------------------------------

  logic                         b_event_s1_q;
  logic                         b_prod_s1_q;
  logic                         b_error_s1_q;
  owner_idx_t                   b_owner_s1_q;
  logic         [          7:0] b_count_s1_q;
  logic                         b_expired_s1_q;
  ring_idx_t                    b_value_s1_q;
  logic         [ADDR_BITS-1:0] b_addr_s1_q;
  prod_write_t                  prod_wr_head;
  event_write_t                 event_wr_head;

  assign event_wr_head = event_wr_q[event_wr_read_q];
  assign prod_wr_head  = prod_write_t'(prod_ram_rd_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_event_s1_q <= 1'b0;
      b_prod_s1_q  <= 1'b0;
    end else begin
      b_event_s1_q <= b_event;
      b_prod_s1_q  <= b_prod;
    end
  end

  always_ff @(posedge clk) begin
    if (b_event || b_prod) begin
      b_error_s1_q   <= axim_evq_b.resp == RESP_SLVERR || axim_evq_b.resp == RESP_DECERR;
      b_owner_s1_q   <= b_event ? event_wr_head.owner : prod_wr_head.owner;
      b_count_s1_q   <= prod_wr_head.count;
      b_expired_s1_q <= event_wr_head.expired;
      b_value_s1_q   <= prod_wr_head.value;
      b_addr_s1_q    <= b_event ? event_wr_head.addr : {prod_wr_head.addr, 2'b00};
    end
  end

  assign b_event_s1   = b_event_s1_q;
  assign b_prod_s1    = b_prod_s1_q;
  assign b_error_s1   = b_error_s1_q;
  assign b_owner_s1   = b_owner_s1_q;
  assign b_count_s1   = b_count_s1_q;
  assign b_expired_s1 = b_expired_s1_q;
  assign b_value_s1   = b_value_s1_q;
  assign b_addr_s1    = b_addr_s1_q;

endmodule
