// ============================================================================
// utm_evq_drain.sv
// Failed-ring discards, owner flush and drain releases
// ============================================================================

module utm_evq_drain
  import utm_pkg::*;
#(
    localparam int unsigned OWNER_IDX_BITS = (OWNERS > 1) ? $clog2(OWNERS) : 1
) (
    input logic clk,
    input logic rst_n,

    // ring state
    input logic [OWNERS-1:0][              4:0] ring_log2,
    input logic [OWNERS-1:0][RING_IDX_BITS-1:0] issue,
    input logic [OWNERS-1:0][RING_IDX_BITS-1:0] written,
    input logic [OWNERS-1:0][RING_IDX_BITS-1:0] done,
    input logic [OWNERS-1:0][RING_IDX_BITS-1:0] acked,
    input logic [OWNERS-1:0][RING_IDX_BITS-1:0] cons,
    input logic [OWNERS-1:0][RING_IDX_BITS-1:0] prod_shown,
    input logic [OWNERS-1:0]                    busy,
    input logic [OWNERS-1:0]                    dirty,
    input logic [OWNERS-1:0]                    failed,
    input logic [OWNERS-1:0]                    fail_pending,

    // event pipeline
    input  logic                      push,
    input  logic                      head_valid,
    input  logic                      head_take,
    input  logic                      head_discard,
    input  logic [OWNER_IDX_BITS-1:0] head_owner,
    output logic                      discard_room,
    input  logic                      s3_valid,
    input  logic [OWNER_IDX_BITS-1:0] s3_owner,

    // write responses
    input logic                      b_event,
    input logic                      b_error,
    input logic                      b_expired,
    input logic [OWNER_IDX_BITS-1:0] b_owner,

    // consumer-index check
    input logic cons_valid,
    input logic cons_busy,
    input logic cons_check,

    // discard of a failed ring
    output logic                      fail_take,
    output logic [OWNER_IDX_BITS-1:0] fail_owner,

    // owner flush
    input  logic                  flush_valid,
    output logic                  flush_ready_out,
    // only the bits of the owner index are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [OWNER_BITS-1:0] flush_owner,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [    OWNERS-1:0] flush_reset,
    output logic                  flush_done,

    // releases and counter reports
    output logic                             release_valid,
    output logic        [OWNER_IDX_BITS-1:0] release_owner,
    output logic        [    COUNT_BITS-1:0] release_amount,
    output logic                             stat_valid,
    output event_stat_t                      stat
);

  typedef logic [OWNER_IDX_BITS-1:0] owner_idx_t;
  typedef logic [RING_IDX_BITS-1:0] ring_idx_t;

  localparam int unsigned PICK_WIDTH = (OWNERS > 1) ? OWNERS : 2;

  function automatic ring_idx_t index_mask(logic [4:0] log2);
    return ring_idx_t'((32'd2 << log2) - 32'd1);
  endfunction

  // --------------------------------------------------------------------------
  // Failed rings: discard of undelivered events
  // --------------------------------------------------------------------------

  // A failed ring is discarded once none of its writes is outstanding, so
  // the last successful writeback is known. Every event from there to the
  // issue index is discarded with its quota.
  logic       [OWNERS-1:0] fail_ready;
  logic       [OWNERS-1:0] owner_in_s3;
  logic                    fail_pick_valid;
  owner_idx_t              fail_pick_owner;
  logic                    fail_s1_valid_q;
  logic                    fail_pending_s1;
  ring_idx_t               fail_amount_s1;
  logic                    fail_go;
  owner_idx_t              fail_owner_s1_q;

  for (genvar o = 0; o < OWNERS; o++) begin : g_fail_ready
    assign owner_in_s3[o] = s3_valid && s3_owner == owner_idx_t'(o);
    assign fail_ready[o]  = fail_pending[o] && !busy[o] && !owner_in_s3[o] && written[o] == done[o];
  end

  // The picker is padded to two bits with one owner, the least it takes.
  utm_first_set #(
      .WIDTH(PICK_WIDTH)
  ) u_fail_pick (
      .bits (PICK_WIDTH'(fail_ready)),
      .index(fail_pick_owner)
  );

  assign fail_pick_valid = fail_ready != '0;

  ring_idx_t fail_issue_s1;
  ring_idx_t fail_acked_s1;
  logic [4:0] fail_log2_s1;

  always_comb begin
    fail_pending_s1 = 1'b0;
    fail_issue_s1   = '0;
    fail_acked_s1   = '0;
    fail_log2_s1    = '0;
    for (int o = 0; o < OWNERS; o++) begin
      if (fail_owner_s1_q == owner_idx_t'(o)) begin
        fail_pending_s1 = fail_pending[o];
        fail_issue_s1   = issue[o];
        fail_acked_s1   = acked[o];
        fail_log2_s1    = ring_log2[o];
      end
    end
  end

  assign fail_amount_s1 = (fail_issue_s1 - fail_acked_s1) & index_mask(fail_log2_s1);

  assign fail_take = fail_s1_valid_q && fail_pending_s1 && fail_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_s1_valid_q <= 1'b0;
    end else if (!fail_s1_valid_q || !fail_pending_s1 || fail_go) begin
      fail_s1_valid_q <= fail_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!fail_s1_valid_q || !fail_pending_s1 || fail_go) begin
      fail_owner_s1_q <= fail_pick_owner;
    end
  end

  // --------------------------------------------------------------------------
  // Failed rings: events arriving after the failure
  // --------------------------------------------------------------------------

  logic                        late_valid_q;
  owner_idx_t                  late_owner_q;
  logic       [COUNT_BITS-1:0] late_count_q;
  logic                        late_go;

  assign discard_room = !late_valid_q || late_owner_q == head_owner;

  // A discard is taken on its own room, not on head_take, to keep the
  // write-stage handshake out of these enables.
  logic discard_take;

  assign discard_take = head_discard && discard_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
    end else if (late_go) begin
      late_valid_q <= discard_take;
    end else if (discard_take) begin
      late_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (discard_take) begin
      late_owner_q <= head_owner;
      late_count_q <= late_valid_q && !late_go ? late_count_q + 1'b1 : COUNT_BITS'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Owner flush
  // --------------------------------------------------------------------------

  localparam int unsigned BUFFERED_BITS = $clog2(2 * D + 8) + 1;

  logic                           push_fire;
  logic       [BUFFERED_BITS-1:0] buffered_q;
  logic       [BUFFERED_BITS-1:0] buffered_next;
  logic                           flush_active_q;
  owner_idx_t                     flush_owner_q;
  logic       [BUFFERED_BITS-1:0] flush_wait_q;
  logic                           flush_accept;
  logic                           flush_ready;
  ring_idx_t                      flush_amount;
  logic                           flush_some;
  logic                           flush_go;
  logic                           cons_quiet;

  assign push_fire     = push;
  assign buffered_next = buffered_q + BUFFERED_BITS'(push_fire) - BUFFERED_BITS'(head_take);
  assign flush_accept  = flush_valid && flush_ready_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffered_q     <= '0;
      flush_active_q <= 1'b0;
      flush_wait_q   <= '0;
    end else begin
      buffered_q <= buffered_next;
      if (flush_accept) begin
        flush_active_q <= 1'b1;
      end else if (flush_go) begin
        flush_active_q <= 1'b0;
      end
      // every event buffered before the request must pass the slot stage
      if (flush_accept) begin
        flush_wait_q <= buffered_next;
      end else if (head_take && flush_wait_q != '0) begin
        flush_wait_q <= flush_wait_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_accept) begin
      flush_owner_q <= owner_idx_t'(flush_owner);
    end
  end

  // Every event and writeback of the owner has its response, and a failed
  // ring has had its discard.
  ring_idx_t flush_prod;
  ring_idx_t flush_cons;
  logic [4:0] flush_log2;

  // The event and discard stage terms are kept out of the owner mux, because
  // they arrive late.
  logic flush_state_ready;

  always_comb begin
    flush_state_ready = 1'b0;
    flush_prod        = '0;
    flush_cons        = '0;
    flush_log2        = '0;
    for (int o = 0; o < OWNERS; o++) begin
      if (flush_owner_q == owner_idx_t'(o)) begin
        flush_state_ready = written[o] == done[o] && !busy[o]
                            && (!dirty[o] || failed[o]) && !fail_pending[o];
        flush_prod = prod_shown[o];
        flush_cons = cons[o];
        flush_log2 = ring_log2[o];
      end
    end
  end

  assign flush_ready = flush_state_ready && !(s3_valid && s3_owner == flush_owner_q)
                       && !(late_valid_q && late_owner_q == flush_owner_q);

  assign flush_amount = (flush_prod - flush_cons) & index_mask(flush_log2);

  // The amount is zero exactly when the indices agree under the mask, which
  // keeps the subtract off the release valid.
  assign flush_some = ((flush_prod ^ flush_cons) & index_mask(flush_log2)) != '0;

  // The indices are cleared only while no consumer-index write is checked
  // and no event of the owner is about to take an index.
  assign cons_quiet = !cons_busy && !cons_valid;
  assign flush_go   = flush_active_q && flush_wait_q == '0 && flush_ready && cons_quiet
                      && !(head_valid && head_owner == flush_owner_q);

  for (genvar o = 0; o < OWNERS; o++) begin : g_flush_reset
    assign flush_reset[o] = flush_go && flush_owner_q == owner_idx_t'(o);
  end

  // no flush is taken while the unit is in reset
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign flush_ready_out = live_q && !flush_active_q;

  // --------------------------------------------------------------------------
  // Drain releases and counter reports
  // --------------------------------------------------------------------------

  // One release and one report a cycle: a flush first, then a failed ring,
  // then late events. A discard shares the report with an EXPIRED response
  // only of the same owner.
  logic                         expired_now;
  logic                         release_free;
  logic                         flush_done_q;
  logic                         stat_valid_q;
  event_stat_t                  stat_q;
  logic                         drain_release_valid_q;
  owner_idx_t                   drain_release_owner_q;
  logic        [COUNT_BITS-1:0] drain_release_amount_q;

  assign expired_now = b_event && !b_error && b_expired;
  assign release_free = !cons_check;
  assign fail_go      = fail_s1_valid_q && fail_pending_s1 && release_free && !flush_go
                        && (!expired_now || b_owner == fail_owner_s1_q);
  assign late_go      = late_valid_q && release_free && !flush_go && !fail_take
                        && (!expired_now || b_owner == late_owner_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_release_valid_q <= 1'b0;
      flush_done_q          <= 1'b0;
      stat_valid_q          <= 1'b0;
    end else begin
      drain_release_valid_q <= (flush_go && flush_some) || (fail_take && fail_amount_s1 != '0)
                               || late_go;
      flush_done_q <= flush_go;
      stat_valid_q <= expired_now || (fail_take && fail_amount_s1 != '0) || late_go;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_go) begin
      drain_release_owner_q  <= flush_owner_q;
      drain_release_amount_q <= COUNT_BITS'(flush_amount);
    end else if (fail_take) begin
      drain_release_owner_q  <= fail_owner_s1_q;
      drain_release_amount_q <= COUNT_BITS'(fail_amount_s1);
    end else if (late_go) begin
      drain_release_owner_q  <= late_owner_q;
      drain_release_amount_q <= late_count_q;
    end

    stat_q.expired <= expired_now;
    if (fail_take) begin
      stat_q.owner     <= OWNER_BITS'(fail_owner_s1_q);
      stat_q.discarded <= COUNT_BITS'(fail_amount_s1);
    end else if (late_go) begin
      stat_q.owner     <= OWNER_BITS'(late_owner_q);
      stat_q.discarded <= late_count_q;
    end else begin
      stat_q.owner     <= OWNER_BITS'(b_owner);
      stat_q.discarded <= '0;
    end
  end

  assign stat_valid     = stat_valid_q;
  assign stat           = stat_q;
  assign flush_done     = flush_done_q;
  assign fail_owner     = fail_owner_s1_q;
  assign release_valid  = drain_release_valid_q;
  assign release_owner  = drain_release_owner_q;
  assign release_amount = drain_release_amount_q;

endmodule
