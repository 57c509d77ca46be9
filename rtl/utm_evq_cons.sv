// ============================================================================
// utm_evq_cons.sv
// Consumer-index check and quota release
// ============================================================================

module utm_evq_cons
  import utm_pkg::*;
#(
    localparam int unsigned OWNER_IDX_BITS = (OWNERS > 1) ? $clog2(OWNERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // ring state
    input logic [OWNERS-1:0][RING_IDX_BITS-1:0] cons,
    input logic [OWNERS-1:0][RING_IDX_BITS-1:0] prod_shown,
    input logic [OWNERS-1:0][              4:0] ring_log2,
    input logic [OWNERS-1:0]                    ring_reset,

    // registers
    input  logic        csr_evq_cons_valid,
    output logic        evq_csr_cons_ready,
    input  cons_write_t csr_evq_cons,
    output logic        evq_csr_cons_refused,

    // accepted index, one cycle after the answer's check
    output logic                      busy,
    output logic                      check,
    output logic                      apply,
    output logic [OWNER_IDX_BITS-1:0] apply_owner,
    output logic [ RING_IDX_BITS-1:0] apply_index,

    // quota release, shared with the drain of failed rings and flushes
    input  logic                                drain_release_valid,
    input  logic           [OWNER_IDX_BITS-1:0] drain_release_owner,
    input  logic           [    COUNT_BITS-1:0] drain_release_amount,
    output logic                                evq_ingress_release_valid,
    output quota_release_t                      evq_ingress_release
);

  typedef logic [OWNER_IDX_BITS-1:0] owner_idx_t;
  typedef logic [RING_IDX_BITS-1:0] ring_idx_t;

  // indices count modulo twice the ring size
  function automatic ring_idx_t index_mask(logic [4:0] log2);
    return ring_idx_t'((32'd2 << log2) - 32'd1);
  endfunction

  // One write at a time: read the indices, check, then answer
  logic             cons_busy_q;
  logic             cons_capture;
  logic             cons_s1_valid_q;
  owner_idx_t       cons_owner_s1_q;
  ring_idx_t        cons_index_s1_q;
  ring_idx_t        cons_old_s1_q;
  ring_idx_t        cons_done_s1_q;
  logic       [4:0] cons_log2_s1_q;
  ring_idx_t        cons_old_s0;
  ring_idx_t        cons_done_s0;
  logic       [4:0] cons_log2_s0;
  owner_idx_t       cons_owner_s0;
  ring_idx_t        cons_mask_s1;
  ring_idx_t        cons_amount_s1;
  ring_idx_t        cons_avail_s1;
  logic             cons_refused_s1;
  logic             cons_ring_reset_s1;
  logic             cons_s2_valid_q;
  logic             cons_refused_s2_q;
  owner_idx_t       cons_owner_s2_q;
  ring_idx_t        cons_amount_s2_q;
  ring_idx_t        cons_index_s2_q;

  assign cons_owner_s0 = owner_idx_t'(csr_evq_cons.owner);
  assign cons_capture  = csr_evq_cons_valid && !cons_busy_q;

  always_comb begin
    cons_old_s0  = '0;
    cons_done_s0 = '0;
    cons_log2_s0 = '0;
    for (int o = 0; o < OWNERS; o++) begin
      if (cons_owner_s0 == owner_idx_t'(o)) begin
        cons_old_s0  = cons[o];
        cons_done_s0 = prod_shown[o];
        cons_log2_s0 = ring_log2[o];
      end
    end
  end

  always_comb begin
    cons_ring_reset_s1 = 1'b0;
    for (int o = 0; o < OWNERS; o++) begin
      if (cons_owner_s1_q == owner_idx_t'(o)) begin
        cons_ring_reset_s1 = ring_reset[o];
      end
    end
  end

  assign cons_mask_s1 = index_mask(cons_log2_s1_q);
  assign cons_amount_s1 = (cons_index_s1_q - cons_old_s1_q) & cons_mask_s1;
  assign cons_avail_s1 = (cons_done_s1_q - cons_old_s1_q) & cons_mask_s1;
  assign cons_refused_s1 = (cons_index_s1_q & ~cons_mask_s1) != '0
                           || cons_amount_s1 > cons_avail_s1
                           || cons_ring_reset_s1;

  // The index is stored one cycle after the check, because the compare is
  // too slow to feed the enables of every owner in the same cycle. The next
  // write is captured only after the stored value is visible.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_busy_q     <= 1'b0;
      cons_s1_valid_q <= 1'b0;
      cons_s2_valid_q <= 1'b0;
    end else begin
      if (cons_capture) begin
        cons_busy_q <= 1'b1;
      end else if (cons_s2_valid_q) begin
        cons_busy_q <= 1'b0;
      end
      cons_s1_valid_q <= cons_capture;
      cons_s2_valid_q <= cons_s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (cons_capture) begin
      cons_owner_s1_q <= cons_owner_s0;
      cons_index_s1_q <= csr_evq_cons.index;
      cons_old_s1_q   <= cons_old_s0;
      cons_done_s1_q  <= cons_done_s0;
      cons_log2_s1_q  <= cons_log2_s0;
    end
    if (cons_s1_valid_q) begin
      cons_refused_s2_q <= cons_refused_s1;
      cons_owner_s2_q   <= cons_owner_s1_q;
      cons_amount_s2_q  <= cons_refused_s1 ? '0 : cons_amount_s1;
      cons_index_s2_q   <= cons_index_s1_q;
    end
  end

  assign evq_csr_cons_ready   = cons_s2_valid_q;
  assign evq_csr_cons_refused = cons_refused_s2_q;
  assign busy                 = cons_busy_q;
  assign check                = cons_s1_valid_q;
  assign apply                = cons_s2_valid_q && !cons_refused_s2_q;
  assign apply_owner          = cons_owner_s2_q;
  assign apply_index          = cons_index_s2_q;

  // --------------------------------------------------------------------------
  // Quota release
  // --------------------------------------------------------------------------

  // Drain releases never meet a consumer-index release, because they are
  // decided only while no write is in the consumer-index check.
  logic cons_release;

  assign cons_release = cons_s2_valid_q && cons_amount_s2_q != '0;
  assign evq_ingress_release_valid = cons_release || drain_release_valid;
  assign evq_ingress_release.owner  = cons_release ? OWNER_BITS'(cons_owner_s2_q)
                                                   : OWNER_BITS'(drain_release_owner);
  assign evq_ingress_release.amount = cons_release ? COUNT_BITS'(cons_amount_s2_q)
                                                   : drain_release_amount;

endmodule
