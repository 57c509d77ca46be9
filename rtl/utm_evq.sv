// ============================================================================
// utm_evq.sv
// Per-owner event rings and producer-index writeback
// ============================================================================

module utm_evq
  import utm_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // The fire tick arrives with each event, so the time base is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [TIME_BITS-1:0] now,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       tick,
    input owner_cfg_t [   OWNERS-1:0] owner_cfg,
    input logic       [   OWNERS-1:0] csr_evq_ring_reset,

    // events from the leaf cache
    input  logic   lcache_evq_event_valid,
    output logic   evq_lcache_event_ready,
    input  event_t lcache_evq_event,
    output logic   evq_lcache_room,

    // consumer-index writes
    input  logic                        csr_evq_cons_valid,
    output logic                        evq_csr_cons_ready,
    input  cons_write_t                 csr_evq_cons,
    output logic                        evq_csr_cons_refused,
    output ring_state_t    [OWNERS-1:0] evq_csr_ring,
    output logic                        evq_ingress_release_valid,
    output quota_release_t              evq_ingress_release,

    // memory writes
    output logic       evq_axim_aw_valid,
    input  logic       axim_evq_aw_ready,
    output axi_addr_t  evq_axim_aw,
    output logic       evq_axim_w_valid,
    input  logic       axim_evq_w_ready,
    output axi_wbeat_t evq_axim_w,
    input  logic       axim_evq_b_valid,
    input  axi_bresp_t axim_evq_b,

    output logic [OWNERS-1:0] irq_event,

    // ring failures and counters
    output logic                     evq_csr_err_valid,
    output err_report_t              evq_csr_err,
    output logic        [OWNERS-1:0] evq_csr_ring_fail,
    output logic                     evq_csr_stat_valid,
    output event_stat_t              evq_csr_stat,

    // owner flush
    input  logic                  sweep_evq_flush_valid,
    output logic                  evq_sweep_flush_ready,
    input  logic [OWNER_BITS-1:0] sweep_evq_flush,
    output logic                  evq_sweep_flush_done
);

  localparam int unsigned OWNER_IDX_BITS = (OWNERS > 1) ? $clog2(OWNERS) : 1;
  localparam int unsigned SLOT_MAX_BITS = RING_IDX_BITS - 1;
  localparam int unsigned BASE_BITS = ADDR_BITS - 4;

  typedef logic [OWNER_IDX_BITS-1:0] owner_idx_t;
  typedef logic [RING_IDX_BITS-1:0] ring_idx_t;

  // indices count modulo twice the ring size
  function automatic ring_idx_t index_mask(logic [4:0] log2);
    return ring_idx_t'((32'd2 << log2) - 32'd1);
  endfunction

  // --------------------------------------------------------------------------
  // Per-owner state
  // --------------------------------------------------------------------------

  ring_idx_t  [    OWNERS-1:0]                issue_q;
  ring_idx_t  [    OWNERS-1:0]                done_q;
  ring_idx_t  [    OWNERS-1:0]                cons_q;
  ring_idx_t  [    OWNERS-1:0]                sent_q;
  ring_idx_t  [    OWNERS-1:0]                written_q;
  ring_idx_t  [    OWNERS-1:0]                acked_q;
  ring_idx_t  [    OWNERS-1:0]                prod_shown;
  logic       [    OWNERS-1:0]                fail_pending_q;
  logic       [    OWNERS-1:0]                flush_reset;
  logic       [    OWNERS-1:0]                ring_fail_q;

  // failed rings and flushes, decided after the write responses
  logic                                       fail_take;
  owner_idx_t                                 fail_owner;
  logic                                       drain_release_valid;
  owner_idx_t                                 drain_release_owner;
  logic       [COUNT_BITS-1:0]                drain_release_amount;
  logic       [    OWNERS-1:0]                dirty_q;
  logic       [    OWNERS-1:0]                busy_q;
  logic       [    OWNERS-1:0]                stale_q;
  logic       [    OWNERS-1:0]                failed_q;
  logic       [    OWNERS-1:0]                ring_reset;

  logic       [    OWNERS-1:0][          4:0] ring_log2;
  logic       [    OWNERS-1:0][ADDR_BITS-1:2] prod_addr;

  for (genvar o = 0; o < OWNERS; o++) begin : g_ring_cfg
    assign ring_log2[o] = owner_cfg[o].ring_log2;
    assign prod_addr[o] = owner_cfg[o].prod_addr[ADDR_BITS-1:2];
  end

  // An accepted ring register write restarts the owner's indices. The
  // registers allow it only while the owner is disabled and holds no quota,
  // so no event of the owner is in flight.
  assign ring_reset = csr_evq_ring_reset;

  // --------------------------------------------------------------------------
  // Event buffer
  // --------------------------------------------------------------------------

  logic   head_valid;
  event_t head_event;
  logic   head_take;

  utm_evq_buffer #(
      .DEPTH(2 * D)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(lcache_evq_event_valid),
      .push_ready(evq_lcache_event_ready),
      .push_event(lcache_evq_event),
      .room      (evq_lcache_room),
      .head_valid(head_valid),
      .head_event(head_event),
      .head_take (head_take)
  );

  // --------------------------------------------------------------------------
  // Slot stage: producer slot of the head event
  // --------------------------------------------------------------------------

  owner_idx_t                     slot_owner_s2;
  logic                           slot_failed_s2;
  logic                           head_discard;
  logic                           head_to_s3;
  logic                           discard_room;
  logic                           event_leave;
  logic                           event_drop;
  ring_idx_t                      slot_issue_s2;
  logic       [    BASE_BITS-1:0] slot_base_s2;
  logic       [              4:0] slot_log2_s2;
  ring_idx_t                      index_mask_s2;
  logic                           event_go;
  logic                           event_s3_valid_q;
  event_t                         event_s3_q;
  owner_idx_t                     event_owner_s3_q;
  logic       [    BASE_BITS-1:0] event_base_s3_q;
  logic       [SLOT_MAX_BITS-1:0] event_slot_s3_q;

  assign slot_owner_s2 = owner_idx_t'(head_event.owner);

  // Events of a failed ring take no ring index and are counted as they go.
  assign head_discard = head_valid && slot_failed_s2;
  assign head_take = head_discard ? discard_room : head_valid && (!event_s3_valid_q || event_leave);
  assign head_to_s3 = head_take && !head_discard;

  always_comb begin
    slot_issue_s2  = '0;
    slot_base_s2   = '0;
    slot_log2_s2   = '0;
    slot_failed_s2 = 1'b0;
    for (int o = 0; o < OWNERS; o++) begin
      if (slot_owner_s2 == owner_idx_t'(o)) begin
        slot_failed_s2 = failed_q[o];
        slot_issue_s2  = issue_q[o];
        slot_base_s2   = owner_cfg[o].ring_base[ADDR_BITS-1:4];
        slot_log2_s2   = owner_cfg[o].ring_log2;
      end
    end
  end

  assign index_mask_s2 = index_mask(slot_log2_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_s3_valid_q <= 1'b0;
    end else if (!event_s3_valid_q || event_leave) begin
      event_s3_valid_q <= head_to_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (head_to_s3) begin
      event_s3_q          <= head_event;
      event_s3_q.reserved <= '0;
      event_owner_s3_q    <= slot_owner_s2;
      event_base_s3_q     <= slot_base_s2;
      event_slot_s3_q     <= SLOT_MAX_BITS'(slot_issue_s2 & (index_mask_s2 >> 1));
    end
  end

  // --------------------------------------------------------------------------
  // Producer-index writeback pick
  // --------------------------------------------------------------------------

  logic                       prod_pick;
  owner_idx_t                 prod_pick_owner;
  logic                       prod_sent_valid;
  owner_idx_t                 prod_sent_owner;
  ring_idx_t                  prod_sent_value;
  logic                       prod_go;
  logic                       prod_s3_valid;
  owner_idx_t                 prod_owner_s3;
  ring_idx_t                  prod_value_s3;
  logic       [          7:0] prod_count_s3;
  logic       [ADDR_BITS-1:2] prod_addr_s3;

  utm_evq_prod u_prod (
      .clk       (clk),
      .rst_n     (rst_n),
      .dirty     (dirty_q),
      .busy      (busy_q),
      .failed    (failed_q),
      .done      (done_q),
      .sent      (sent_q),
      .ring_log2 (ring_log2),
      .prod_addr (prod_addr),
      .pick      (prod_pick),
      .pick_owner(prod_pick_owner),
      .sent_valid(prod_sent_valid),
      .sent_owner(prod_sent_owner),
      .sent_value(prod_sent_value),
      .prod_go   (prod_go),
      .s3_valid  (prod_s3_valid),
      .s3_owner  (prod_owner_s3),
      .s3_value  (prod_value_s3),
      .s3_count  (prod_count_s3),
      .s3_addr   (prod_addr_s3)
  );

  // --------------------------------------------------------------------------
  // Writes and responses
  // --------------------------------------------------------------------------

  logic                       b_event_s1;
  logic                       b_prod_s1;
  logic                       b_error_s1;
  owner_idx_t                 b_owner_s1;
  logic       [          7:0] b_count_s1;
  logic                       b_expired_s1;
  ring_idx_t                  b_value_s1;
  logic       [ADDR_BITS-1:0] b_addr_s1;

  assign event_leave = event_go || event_drop;

  utm_evq_write u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .event_valid      (event_s3_valid_q),
      .event_data       (event_s3_q),
      .event_owner      (event_owner_s3_q),
      .event_base       (event_base_s3_q),
      .event_slot       (event_slot_s3_q),
      .failed           (failed_q),
      .event_go         (event_go),
      .event_drop       (event_drop),
      .prod_valid       (prod_s3_valid),
      .prod_owner       (prod_owner_s3),
      .prod_value       (prod_value_s3),
      .prod_count       (prod_count_s3),
      .prod_addr        (prod_addr_s3),
      .prod_go          (prod_go),
      .evq_axim_aw_valid(evq_axim_aw_valid),
      .axim_evq_aw_ready(axim_evq_aw_ready),
      .evq_axim_aw      (evq_axim_aw),
      .evq_axim_w_valid (evq_axim_w_valid),
      .axim_evq_w_ready (axim_evq_w_ready),
      .evq_axim_w       (evq_axim_w),
      .axim_evq_b_valid (axim_evq_b_valid),
      .axim_evq_b       (axim_evq_b),
      .b_event_s1       (b_event_s1),
      .b_prod_s1        (b_prod_s1),
      .b_error_s1       (b_error_s1),
      .b_owner_s1       (b_owner_s1),
      .b_count_s1       (b_count_s1),
      .b_expired_s1     (b_expired_s1),
      .b_value_s1       (b_value_s1),
      .b_addr_s1        (b_addr_s1)
  );

  ring_idx_t done_s1;
  ring_idx_t done_mask_s1;
  logic      stale_s1;

  always_comb begin
    done_s1      = '0;
    done_mask_s1 = '0;
    stale_s1     = 1'b0;
    for (int o = 0; o < OWNERS; o++) begin
      if (b_owner_s1 == owner_idx_t'(o)) begin
        done_s1      = done_q[o];
        done_mask_s1 = index_mask(ring_log2[o]);
        stale_s1     = stale_q[o];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Consumer-index writes
  // --------------------------------------------------------------------------

  logic       cons_busy;
  logic       cons_check;
  logic       cons_apply;
  owner_idx_t cons_apply_owner;
  ring_idx_t  cons_apply_index;

  utm_evq_cons u_cons (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .cons                     (cons_q),
      .prod_shown               (prod_shown),
      .ring_log2                (ring_log2),
      .ring_reset               (ring_reset),
      .csr_evq_cons_valid       (csr_evq_cons_valid),
      .evq_csr_cons_ready       (evq_csr_cons_ready),
      .csr_evq_cons             (csr_evq_cons),
      .evq_csr_cons_refused     (evq_csr_cons_refused),
      .busy                     (cons_busy),
      .check                    (cons_check),
      .apply                    (cons_apply),
      .apply_owner              (cons_apply_owner),
      .apply_index              (cons_apply_index),
      .drain_release_valid      (drain_release_valid),
      .drain_release_owner      (drain_release_owner),
      .drain_release_amount     (drain_release_amount),
      .evq_ingress_release_valid(evq_ingress_release_valid),
      .evq_ingress_release      (evq_ingress_release)
  );

  // --------------------------------------------------------------------------
  // Index updates
  // --------------------------------------------------------------------------

  ring_idx_t done_next_s1;

  assign done_next_s1 = (done_s1 + 1'b1) & done_mask_s1;

  for (genvar o = 0; o < OWNERS; o++) begin : g_index
    logic issue_hit;
    logic write_hit;
    logic done_hit;
    logic pick_hit;
    logic sent_hit;
    logic cons_hit;
    logic prod_ack;
    logic fail_now;

    assign issue_hit = head_to_s3 && slot_owner_s2 == owner_idx_t'(o);
    assign write_hit = event_go && event_owner_s3_q == owner_idx_t'(o);
    assign done_hit  = b_event_s1 && b_owner_s1 == owner_idx_t'(o);
    assign pick_hit  = prod_pick && prod_pick_owner == owner_idx_t'(o);
    assign sent_hit  = prod_sent_valid && prod_sent_owner == owner_idx_t'(o);
    assign cons_hit  = cons_apply && cons_apply_owner == owner_idx_t'(o);
    assign prod_ack  = b_prod_s1 && b_owner_s1 == owner_idx_t'(o);

    // A writeback issued before a ring change cannot fail the new ring.
    assign fail_now  = b_error_s1 && !failed_q[o] && (done_hit || (prod_ack && !stale_q[o]));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issue_q[o]        <= '0;
        written_q[o]      <= '0;
        done_q[o]         <= '0;
        acked_q[o]        <= '0;
        cons_q[o]         <= '0;
        sent_q[o]         <= '0;
        dirty_q[o]        <= 1'b0;
        busy_q[o]         <= 1'b0;
        stale_q[o]        <= 1'b0;
        failed_q[o]       <= 1'b0;
        fail_pending_q[o] <= 1'b0;
      end else if (ring_reset[o] || flush_reset[o]) begin
        // A writeback already picked still completes, and its response must
        // not count towards the interrupt of the new ring.
        issue_q[o]   <= '0;
        written_q[o] <= '0;
        done_q[o]    <= '0;
        acked_q[o]   <= '0;
        cons_q[o]    <= '0;
        sent_q[o]    <= '0;
        dirty_q[o]   <= 1'b0;
        busy_q[o]    <= (busy_q[o] || pick_hit) && !prod_ack;
        stale_q[o]   <= (busy_q[o] || pick_hit) && !prod_ack;
        if (ring_reset[o]) begin
          failed_q[o]       <= 1'b0;
          fail_pending_q[o] <= 1'b0;
        end
      end else begin
        // Each owner increments its own index, so the owner pick of the head
        // event only enables the register and no adder lies behind the pick.
        if (issue_hit) begin
          issue_q[o] <= (issue_q[o] + 1'b1) & index_mask(ring_log2[o]);
        end
        if (write_hit) begin
          written_q[o] <= (written_q[o] + 1'b1) & index_mask(ring_log2[o]);
        end
        if (done_hit) begin
          done_q[o] <= done_next_s1;
        end
        if (cons_hit) begin
          cons_q[o] <= cons_apply_index;
        end
        if (sent_hit) begin
          sent_q[o] <= prod_sent_value;
        end
        if (prod_ack && !b_error_s1 && !stale_q[o]) begin
          acked_q[o] <= b_value_s1;
        end

        if (done_hit) begin
          dirty_q[o] <= 1'b1;
        end else if (pick_hit) begin
          dirty_q[o] <= 1'b0;
        end

        if (pick_hit) begin
          busy_q[o] <= 1'b1;
        end else if (prod_ack) begin
          busy_q[o] <= 1'b0;
        end

        if (prod_ack) begin
          stale_q[o] <= 1'b0;
        end

        if (fail_now) begin
          failed_q[o]       <= 1'b1;
          fail_pending_q[o] <= 1'b1;
        end else if (fail_take && fail_owner == owner_idx_t'(o)) begin
          fail_pending_q[o] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_fail_q[o] <= 1'b0;
      end else begin
        ring_fail_q[o] <= fail_now && !ring_reset[o];
      end
    end

    // A failed ring shows the index of its last successful writeback.
    assign prod_shown[o]          = failed_q[o] ? acked_q[o] : done_q[o];
    assign evq_csr_ring[o].prod   = prod_shown[o];
    assign evq_csr_ring[o].cons   = cons_q[o];
    assign evq_csr_ring[o].failed = failed_q[o];
  end

  assign evq_csr_ring_fail = ring_fail_q;

  // --------------------------------------------------------------------------
  // Error reports
  // --------------------------------------------------------------------------

  logic        error_valid_q;
  err_report_t error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
    end else begin
      error_valid_q <= (b_event_s1 || b_prod_s1) && b_error_s1;
    end
  end

  always_ff @(posedge clk) begin
    if ((b_event_s1 || b_prod_s1) && b_error_s1) begin
      error_q.kind        <= b_event_s1 ? ERR_EVENT : ERR_PROD;
      error_q.addr        <= b_addr_s1;
      error_q.owner_known <= 1'b1;
      error_q.owner       <= OWNER_BITS'(b_owner_s1);
    end
  end

  assign evq_csr_err_valid = error_valid_q;
  assign evq_csr_err       = error_q;

  // --------------------------------------------------------------------------
  // Failed rings and owner flush
  // --------------------------------------------------------------------------

  utm_evq_drain u_drain (
      .clk            (clk),
      .rst_n          (rst_n),
      .ring_log2      (ring_log2),
      .issue          (issue_q),
      .written        (written_q),
      .done           (done_q),
      .acked          (acked_q),
      .cons           (cons_q),
      .prod_shown     (prod_shown),
      .busy           (busy_q),
      .dirty          (dirty_q),
      .failed         (failed_q),
      .fail_pending   (fail_pending_q),
      .push           (lcache_evq_event_valid && evq_lcache_event_ready),
      .head_valid     (head_valid),
      .head_take      (head_take),
      .head_discard   (head_discard),
      .head_owner     (slot_owner_s2),
      .discard_room   (discard_room),
      .s3_valid       (event_s3_valid_q),
      .s3_owner       (event_owner_s3_q),
      .b_event        (b_event_s1),
      .b_error        (b_error_s1),
      .b_expired      (b_expired_s1),
      .b_owner        (b_owner_s1),
      .cons_valid     (csr_evq_cons_valid),
      .cons_busy      (cons_busy),
      .cons_check     (cons_check),
      .fail_take      (fail_take),
      .fail_owner     (fail_owner),
      .flush_valid    (sweep_evq_flush_valid),
      .flush_ready_out(evq_sweep_flush_ready),
      .flush_owner    (sweep_evq_flush),
      .flush_reset    (flush_reset),
      .flush_done     (evq_sweep_flush_done),
      .release_valid  (drain_release_valid),
      .release_owner  (drain_release_owner),
      .release_amount (drain_release_amount),
      .stat_valid     (evq_csr_stat_valid),
      .stat           (evq_csr_stat)
  );

  // --------------------------------------------------------------------------
  // Interrupt moderation
  // --------------------------------------------------------------------------

  logic [OWNERS-1:0][ 7:0] mod_count;
  logic [OWNERS-1:0][15:0] mod_ticks;
  logic [OWNERS-1:0]       mod_clear;
  logic                    mod_add;

  for (genvar o = 0; o < OWNERS; o++) begin : g_moderation
    assign mod_count[o] = owner_cfg[o].mod_count;
    assign mod_ticks[o] = owner_cfg[o].mod_ticks;
    assign mod_clear[o] = ring_reset[o] || flush_reset[o]
                          || (cons_apply && cons_apply_owner == owner_idx_t'(o));
  end

  // a writeback issued before a ring change counts nothing
  assign mod_add = b_prod_s1 && !stale_s1;

  utm_evq_moderate u_moderate (
      .clk       (clk),
      .rst_n     (rst_n),
      .tick      (tick),
      .mod_count (mod_count),
      .mod_ticks (mod_ticks),
      .add_valid (mod_add),
      .add_owner (b_owner_s1),
      .add_amount(b_count_s1),
      .clear     (mod_clear),
      .irq_event (irq_event)
  );

endmodule
