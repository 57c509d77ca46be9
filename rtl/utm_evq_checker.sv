// ============================================================================
// utm_evq_checker.sv
// Assertions of the event rings
// ============================================================================

module utm_evq_checker
  import utm_pkg::*;
#(
    localparam int unsigned OWNER_IDX_BITS = (OWNERS > 1) ? $clog2(OWNERS) : 1
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 lcache_evq_event_valid,
    input logic                                                 evq_lcache_event_ready,
    input event_t                                               lcache_evq_event,
    input logic                                                 csr_evq_cons_valid,
    input logic                                                 evq_csr_cons_ready,
    input logic                                                 evq_ingress_release_valid,
    input quota_release_t                                       evq_ingress_release,
    input logic                                                 evq_axim_aw_valid,
    input logic                                                 axim_evq_aw_ready,
    input axi_addr_t                                            evq_axim_aw,
    input logic                                                 evq_axim_w_valid,
    input logic                                                 axim_evq_w_ready,
    input axi_wbeat_t                                           evq_axim_w,
    input logic                                                 axim_evq_b_valid,
    input axi_bresp_t                                           axim_evq_b,
    input logic           [             5:0]                    event_wr_count_q,
    input logic           [OWNER_IDX_BITS:0]                    prod_wr_count_q,
    input logic           [      OWNERS-1:0][RING_IDX_BITS-1:0] issue_q,
    input logic           [      OWNERS-1:0][RING_IDX_BITS-1:0] done_q,
    input logic           [      OWNERS-1:0][RING_IDX_BITS-1:0] cons_q,
    // only the ring size is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input owner_cfg_t     [      OWNERS-1:0]                    owner_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [      OWNERS-1:0]                    csr_evq_ring_reset,
    input logic           [      OWNERS-1:0]                    busy_q,
    input logic           [      OWNERS-1:0]                    irq_event,
    input logic           [      OWNERS-1:0][              7:0] irq_counted,
    input logic           [      OWNERS-1:0]                    failed_q,
    input logic           [      OWNERS-1:0]                    fail_pending_q,
    input logic           [      OWNERS-1:0][RING_IDX_BITS-1:0] written_q,
    input logic                                                 evq_csr_err_valid,
    input err_report_t                                          evq_csr_err,
    input logic           [      OWNERS-1:0]                    evq_csr_ring_fail,
    input logic                                                 evq_csr_stat_valid,
    input event_stat_t                                          evq_csr_stat,
    input logic                                                 sweep_evq_flush_valid,
    input logic                                                 evq_sweep_flush_ready,
    input logic           [  OWNER_BITS-1:0]                    sweep_evq_flush,
    input logic                                                 evq_sweep_flush_done,
    input logic                                                 flush_active_q,
    input logic                                                 cons_release
);

  localparam int unsigned EVENT_WRITES = 32;
  localparam int unsigned PROD_WRITES = (OWNERS > 1) ? OWNERS : 2;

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
  // Handshakes
  // --------------------------------------------------------------------------

  a_aw_hold :
  assert property (evq_axim_aw_valid && !axim_evq_aw_ready |=> evq_axim_aw_valid && $stable(
      evq_axim_aw
  ))
  else $error("event write address changed while stalled");

  a_w_hold :
  assert property (evq_axim_w_valid && !axim_evq_w_ready |=> evq_axim_w_valid && $stable(
      evq_axim_w
  ))
  else $error("event write data changed while stalled");

  a_event_hold :
  assert property (lcache_evq_event_valid && !evq_lcache_event_ready |=> lcache_evq_event_valid
                   && $stable(
      lcache_evq_event
  ))
  else $error("event changed while stalled");

  a_cons_answer :
  assert property (evq_csr_cons_ready |-> csr_evq_cons_valid)
  else $error("consumer-index answer without a write");

  a_release_amount :
  assert property (evq_ingress_release_valid |-> evq_ingress_release.amount != '0)
  else $error("quota release of nothing");

  a_cons_release_answer :
  assert property (cons_release |-> evq_csr_cons_ready)
  else $error("consumer-index release outside its answer");

  a_release_owner :
  assert property (evq_ingress_release_valid |-> 32'(evq_ingress_release.owner) < OWNERS)
  else $error("quota release for owner %0d beyond OWNERS", evq_ingress_release.owner);

  a_no_exokay :
  assert property (axim_evq_b_valid |-> axim_evq_b.resp != RESP_EXOKAY)
  else $error("EXOKAY on a write that was not exclusive");

  a_event_owner :
  assert property (lcache_evq_event_valid |-> 32'(lcache_evq_event.owner) < OWNERS)
  else $error("event of owner %0d beyond OWNERS", lcache_evq_event.owner);

  // --------------------------------------------------------------------------
  // Write shapes
  // --------------------------------------------------------------------------

  a_event_shape :
  assert property (evq_axim_aw_valid && evq_axim_aw.id == WID_EVENT |-> evq_axim_aw.len == '0
                   && evq_axim_aw.size == 3'd4 && evq_axim_aw.addr[3:0] == '0)
  else $error("event write not one aligned 16-byte beat");

  a_prod_shape :
  assert property (evq_axim_aw_valid && evq_axim_aw.id == WID_PROD |-> evq_axim_aw.len == '0
                   && evq_axim_aw.size == 3'd2 && evq_axim_aw.addr[1:0] == '0)
  else $error("producer-index write not one aligned 4-byte beat");

  a_id :
  assert property (evq_axim_aw_valid |-> evq_axim_aw.id == WID_EVENT || evq_axim_aw.id == WID_PROD)
  else $error("write with a foreign ID");

  a_w_single :
  assert property (evq_axim_w_valid |-> evq_axim_w.last && $countones(
      evq_axim_w.strb
  ) inside {4, 16})
  else $error("write data not a single beat of 4 or 16 bytes");

  // --------------------------------------------------------------------------
  // Outstanding writes
  // --------------------------------------------------------------------------

  a_event_queue_bound :
  assert property (event_wr_count_q <= 6'(EVENT_WRITES))
  else $error("event write queue overflow");

  a_prod_queue_bound :
  assert property (32'(prod_wr_count_q) <= PROD_WRITES)
  else $error("producer write queue overflow");

  a_event_response :
  assert property (axim_evq_b_valid && axim_evq_b.id == WID_EVENT |-> event_wr_count_q != '0)
  else $error("event write response with none outstanding");

  a_prod_response :
  assert property (axim_evq_b_valid && axim_evq_b.id == WID_PROD |-> prod_wr_count_q != '0)
  else $error("producer write response with none outstanding");

  a_prod_per_owner :
  assert property (32'(prod_wr_count_q) <= 32'($countones(busy_q)))
  else $error("more producer writes in flight than busy owners");

  // --------------------------------------------------------------------------
  // Ring indices
  // --------------------------------------------------------------------------

  // Quota keeps every ring within its size, so the issued index never runs
  // more than one ring ahead of the consumer.
  for (genvar o = 0; o < OWNERS; o++) begin : g_owner
    logic [RING_IDX_BITS-1:0] mask;
    logic [RING_IDX_BITS-1:0] size;

    assign mask = RING_IDX_BITS'((32'd2 << owner_cfg[o].ring_log2) - 32'd1);
    assign size = RING_IDX_BITS'(32'd1 << owner_cfg[o].ring_log2);

    a_in_range :
    assert property (((issue_q[o] | done_q[o] | cons_q[o]) & ~mask) == '0)
    else $error("owner %0d index beyond twice the ring size", o);

    a_no_overflow :
    assert property (((issue_q[o] - cons_q[o]) & mask) <= size)
    else $error("owner %0d ring overflow", o);

    a_done_behind_issue :
    assert property (((done_q[o] - cons_q[o]) & mask) <= ((issue_q[o] - cons_q[o]) & mask))
    else $error("owner %0d completed index ahead of the issued one", o);

    // The registers refuse a ring change while the owner holds quota, and
    // every written event holds quota until it is consumed.
    a_ring_reset_drained :
    assert property (csr_evq_ring_reset[o] && !failed_q[o] |-> issue_q[o] == cons_q[o]
                     && done_q[o] == cons_q[o])
    else $error("owner %0d ring restarted with unconsumed events", o);

    // a failed ring issues no more writes
    a_failed_no_write :
    assert property (failed_q[o] && !fail_pending_q[o] |-> written_q[o] == done_q[o])
    else $error("owner %0d wrote events after its discard", o);

    a_fail_pulse :
    assert property (evq_csr_ring_fail[o] |-> failed_q[o] && $past(!failed_q[o]))
    else $error("owner %0d ring fail pulse without a new failure", o);

    a_fail_reported :
    assert property (evq_csr_ring_fail[o] |-> evq_csr_err_valid && 32'(evq_csr_err.owner) == o)
    else $error("owner %0d ring failed with no error report", o);

    a_ring_reset_irq :
    assert property (csr_evq_ring_reset[o] |=> !irq_event[o])
    else $error("owner %0d interrupt survived a ring restart", o);
  end

  // --------------------------------------------------------------------------
  // Errors, reports and flush
  // --------------------------------------------------------------------------

  a_err_report :
  assert property (evq_csr_err_valid |-> evq_csr_err.owner_known
                   && evq_csr_err.kind inside {ERR_EVENT, ERR_PROD}
                   && 32'(evq_csr_err.owner) < OWNERS)
  else $error("error report with a bad kind or owner");

  a_err_from_response :
  assert property (evq_csr_err_valid |-> $past(
      axim_evq_b_valid && axim_evq_b.resp inside {RESP_SLVERR, RESP_DECERR}, 2
  ))
  else $error("error report without an error response");

  a_stat_report :
  assert property (evq_csr_stat_valid |-> (evq_csr_stat.expired || evq_csr_stat.discarded != '0)
                   && 32'(evq_csr_stat.owner) < OWNERS)
  else $error("counter report of nothing");

  a_flush_hold :
  assert property (sweep_evq_flush_valid && !evq_sweep_flush_ready |=> sweep_evq_flush_valid
                   && $stable(
      sweep_evq_flush
  ))
  else $error("flush request changed while stalled");

  a_flush_owner :
  assert property (sweep_evq_flush_valid |-> 32'(sweep_evq_flush) < OWNERS)
  else $error("flush of owner %0d beyond OWNERS", sweep_evq_flush);

  a_flush_done :
  assert property (evq_sweep_flush_done |-> $past(flush_active_q) && !flush_active_q)
  else $error("flush done without a flush");

  a_flush_done_pulse :
  assert property (evq_sweep_flush_done |=> !evq_sweep_flush_done)
  else $error("flush done held for two cycles");

  c_flush_wait :
  cover property (flush_active_q && !evq_sweep_flush_done ##1 flush_active_q);
  c_fail_pending :
  cover property (|fail_pending_q);

  // --------------------------------------------------------------------------
  // Interrupts
  // --------------------------------------------------------------------------

  for (genvar o = 0; o < OWNERS; o++) begin : g_irq
    a_irq_counted :
    assert property (irq_event[o] |-> irq_counted[o] != '0)
    else $error("owner %0d interrupt with no event counted", o);
  end

endmodule

bind utm_evq utm_evq_checker u_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .lcache_evq_event_valid   (lcache_evq_event_valid),
    .evq_lcache_event_ready   (evq_lcache_event_ready),
    .lcache_evq_event         (lcache_evq_event),
    .csr_evq_cons_valid       (csr_evq_cons_valid),
    .evq_csr_cons_ready       (evq_csr_cons_ready),
    .evq_ingress_release_valid(evq_ingress_release_valid),
    .evq_ingress_release      (evq_ingress_release),
    .evq_axim_aw_valid        (evq_axim_aw_valid),
    .axim_evq_aw_ready        (axim_evq_aw_ready),
    .evq_axim_aw              (evq_axim_aw),
    .evq_axim_w_valid         (evq_axim_w_valid),
    .axim_evq_w_ready         (axim_evq_w_ready),
    .evq_axim_w               (evq_axim_w),
    .axim_evq_b_valid         (axim_evq_b_valid),
    .axim_evq_b               (axim_evq_b),
    .event_wr_count_q         (u_write.event_wr_count_q),
    .prod_wr_count_q          (u_write.prod_wr_count_q),
    .issue_q                  (issue_q),
    .done_q                   (done_q),
    .cons_q                   (cons_q),
    .owner_cfg                (owner_cfg),
    .csr_evq_ring_reset       (csr_evq_ring_reset),
    .busy_q                   (busy_q),
    .irq_event                (irq_event),
    .irq_counted              (u_moderate.count_q),
    .failed_q                 (failed_q),
    .fail_pending_q           (fail_pending_q),
    .written_q                (written_q),
    .evq_csr_err_valid        (evq_csr_err_valid),
    .evq_csr_err              (evq_csr_err),
    .evq_csr_ring_fail        (evq_csr_ring_fail),
    .evq_csr_stat_valid       (evq_csr_stat_valid),
    .evq_csr_stat             (evq_csr_stat),
    .sweep_evq_flush_valid    (sweep_evq_flush_valid),
    .evq_sweep_flush_ready    (evq_sweep_flush_ready),
    .sweep_evq_flush          (sweep_evq_flush),
    .evq_sweep_flush_done     (evq_sweep_flush_done),
    .flush_active_q           (u_drain.flush_active_q),
    .cons_release             (u_cons.cons_release)
);
