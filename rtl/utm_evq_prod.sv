// ============================================================================
// utm_evq_prod.sv
// Producer-index writeback pick
// ============================================================================

module utm_evq_prod
  import utm_pkg::*;
#(
    localparam int unsigned OWNER_IDX_BITS = (OWNERS > 1) ? $clog2(OWNERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // ring state
    input logic [OWNERS-1:0]                    dirty,
    input logic [OWNERS-1:0]                    busy,
    input logic [OWNERS-1:0]                    failed,
    input logic [OWNERS-1:0][RING_IDX_BITS-1:0] done,
    input logic [OWNERS-1:0][RING_IDX_BITS-1:0] sent,
    input logic [OWNERS-1:0][              4:0] ring_log2,
    input logic [OWNERS-1:0][    ADDR_BITS-1:2] prod_addr,

    // pick, and the index sent when the pick is read
    output logic                      pick,
    output logic [OWNER_IDX_BITS-1:0] pick_owner,
    output logic                      sent_valid,
    output logic [OWNER_IDX_BITS-1:0] sent_owner,
    output logic [ RING_IDX_BITS-1:0] sent_value,

    // writeback ready to issue
    input  logic                      prod_go,
    output logic                      s3_valid,
    output logic [OWNER_IDX_BITS-1:0] s3_owner,
    output logic [ RING_IDX_BITS-1:0] s3_value,
    output logic [               7:0] s3_count,
    output logic [     ADDR_BITS-1:2] s3_addr
);

  typedef logic [OWNER_IDX_BITS-1:0] owner_idx_t;
  typedef logic [RING_IDX_BITS-1:0] ring_idx_t;

  localparam int unsigned PICK_WIDTH = (OWNERS > 1) ? OWNERS : 2;

  function automatic ring_idx_t index_mask(logic [4:0] log2);
    return ring_idx_t'((32'd2 << log2) - 32'd1);
  endfunction

  logic       [   OWNERS-1:0] prod_candidates;
  logic                       prod_pick_valid;
  owner_idx_t                 prod_pick_owner;
  logic                       prod_pick;
  logic                       prod_s1_valid_q;
  owner_idx_t                 prod_owner_s1_q;
  logic                       prod_s1_take;
  logic                       prod_s2_valid_q;
  logic                       prod_s2_take;
  owner_idx_t                 prod_owner_s2_q;
  ring_idx_t                  prod_value_s2_q;
  ring_idx_t                  prod_sent_s2_q;
  logic       [          4:0] prod_log2_s2_q;
  logic       [ADDR_BITS-1:2] prod_addr_s2_q;
  ring_idx_t                  prod_delta_s2;
  logic                       prod_s3_valid_q;
  owner_idx_t                 prod_owner_s3_q;
  ring_idx_t                  prod_value_s3_q;
  logic       [          7:0] prod_count_s3_q;
  logic       [ADDR_BITS-1:2] prod_addr_s3_q;
  ring_idx_t                  prod_value_s1;
  ring_idx_t                  prod_sent_s1;
  logic       [          4:0] prod_log2_s1;
  logic       [ADDR_BITS-1:2] prod_addr_s1;

  // One writeback per owner in flight, each carrying the latest index
  assign prod_candidates = dirty & ~busy & ~failed;
  assign prod_pick_valid = prod_candidates != '0;

  // The picker is padded to two bits with one owner, the least it takes.
  utm_first_set #(
      .WIDTH(PICK_WIDTH)
  ) u_prod_pick (
      .bits (PICK_WIDTH'(prod_candidates)),
      .index(prod_pick_owner)
  );

  assign prod_s2_take = prod_s2_valid_q && (!prod_s3_valid_q || prod_go);
  assign prod_s1_take = prod_s1_valid_q && (!prod_s2_valid_q || prod_s2_take);
  assign prod_pick    = prod_pick_valid && (!prod_s1_valid_q || prod_s1_take);

  always_comb begin
    prod_value_s1 = '0;
    prod_sent_s1  = '0;
    prod_log2_s1  = '0;
    prod_addr_s1  = '0;
    for (int o = 0; o < OWNERS; o++) begin
      if (prod_owner_s1_q == owner_idx_t'(o)) begin
        prod_value_s1 = done[o];
        prod_sent_s1  = sent[o];
        prod_log2_s1  = ring_log2[o];
        prod_addr_s1  = prod_addr[o];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_s1_valid_q <= 1'b0;
      prod_s2_valid_q <= 1'b0;
      prod_s3_valid_q <= 1'b0;
    end else begin
      if (!prod_s1_valid_q || prod_s1_take) begin
        prod_s1_valid_q <= prod_pick_valid;
      end
      if (!prod_s2_valid_q || prod_s2_take) begin
        prod_s2_valid_q <= prod_s1_valid_q;
      end
      if (!prod_s3_valid_q || prod_go) begin
        prod_s3_valid_q <= prod_s2_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prod_pick) begin
      prod_owner_s1_q <= prod_pick_owner;
    end
    if (prod_s1_take) begin
      prod_owner_s2_q <= prod_owner_s1_q;
      prod_value_s2_q <= prod_value_s1;
      prod_sent_s2_q  <= prod_sent_s1;
      prod_log2_s2_q  <= prod_log2_s1;
      prod_addr_s2_q  <= prod_addr_s1;
    end
    if (prod_s2_take) begin
      prod_owner_s3_q <= prod_owner_s2_q;
      prod_value_s3_q <= prod_value_s2_q;
      prod_count_s3_q <= prod_delta_s2 > RING_IDX_BITS'(8'hFF) ? 8'hFF : 8'(prod_delta_s2);
      prod_addr_s3_q  <= prod_addr_s2_q;
    end
  end

  // Events this writeback newly covers, for the interrupt count, which
  // saturates at 255
  assign prod_delta_s2 = (prod_value_s2_q - prod_sent_s2_q) & index_mask(prod_log2_s2_q);

  assign pick          = prod_pick;
  assign pick_owner    = prod_pick_owner;
  assign sent_valid    = prod_s1_take;
  assign sent_owner    = prod_owner_s1_q;
  assign sent_value    = prod_value_s1;
  assign s3_valid      = prod_s3_valid_q;
  assign s3_owner      = prod_owner_s3_q;
  assign s3_value      = prod_value_s3_q;
  assign s3_count      = prod_count_s3_q;
  assign s3_addr       = prod_addr_s3_q;

endmodule
