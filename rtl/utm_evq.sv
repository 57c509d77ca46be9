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
  localparam int unsigned EVENT_WRITES = 32;
  localparam int unsigned EVENT_WR_BITS = $clog2(EVENT_WRITES);
  localparam int unsigned PROD_WRITES = (OWNERS > 1) ? OWNERS : 2;
  localparam int unsigned PROD_WR_BITS = $clog2(PROD_WRITES);
  localparam logic [2:0] SIZE_EVENT = 3'd4;
  localparam logic [2:0] SIZE_PROD = 3'd2;

  typedef logic [OWNER_IDX_BITS-1:0] owner_idx_t;
  typedef logic [RING_IDX_BITS-1:0] ring_idx_t;

  typedef struct packed {
    owner_idx_t               owner;
    logic [7:0]               count;
    ring_idx_t                value;
    logic [ADDR_BITS-1:2]     addr;
  } prod_write_t;

  typedef struct packed {
    owner_idx_t           owner;
    logic                 expired;
    logic [ADDR_BITS-1:0] addr;
  } event_write_t;

  // indices count modulo twice the ring size
  function automatic ring_idx_t index_mask(logic [4:0] log2);
    return ring_idx_t'((32'd2 << log2) - 32'd1);
  endfunction

  // --------------------------------------------------------------------------
  // Per-owner state
  // --------------------------------------------------------------------------

  ring_idx_t [OWNERS-1:0] issue_q;
  ring_idx_t [OWNERS-1:0] done_q;
  ring_idx_t [OWNERS-1:0] cons_q;
  ring_idx_t [OWNERS-1:0] sent_q;
  ring_idx_t [OWNERS-1:0] written_q;
  ring_idx_t [OWNERS-1:0] acked_q;
  ring_idx_t [OWNERS-1:0] prod_shown;
  logic      [OWNERS-1:0] fail_pending_q;
  logic      [OWNERS-1:0] flush_reset;
  logic      [OWNERS-1:0] ring_fail_q;

  // failed rings and flushes, decided after the write responses
  logic                  fail_take;
  owner_idx_t            fail_owner;
  logic                  drain_release_valid;
  owner_idx_t            drain_release_owner;
  logic [COUNT_BITS-1:0] drain_release_amount;
  logic      [OWNERS-1:0] dirty_q;
  logic      [OWNERS-1:0] busy_q;
  logic      [OWNERS-1:0] stale_q;
  logic      [OWNERS-1:0] failed_q;
  logic      [OWNERS-1:0] ring_reset;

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
  assign head_discard  = head_valid && slot_failed_s2;
  assign head_take     = head_discard ? discard_room : head_valid && (!event_s3_valid_q || event_leave);
  assign head_to_s3    = head_take && !head_discard;

  always_comb begin
    slot_issue_s2  = '0;
    slot_base_s2   = '0;
    slot_log2_s2   = '0;
    slot_failed_s2 = 1'b0;
    for (int o = 0; o < OWNERS; o++) begin
      if (slot_owner_s2 == owner_idx_t'(o)) begin
        slot_failed_s2 = failed_q[o];
        slot_issue_s2 = issue_q[o];
        slot_base_s2  = owner_cfg[o].ring_base[ADDR_BITS-1:4];
        slot_log2_s2  = owner_cfg[o].ring_log2;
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

  logic       [   OWNERS-1:0] prod_candidates;
  logic                       prod_pick_valid;
  owner_idx_t                 prod_pick_owner;
  logic                       prod_pick;
  logic                       prod_s1_valid_q;
  owner_idx_t                 prod_owner_s1_q;
  logic                       prod_s1_take;
  logic                       prod_go;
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
  assign prod_candidates = dirty_q & ~busy_q & ~failed_q;
  assign prod_pick_valid = prod_candidates != '0;

  always_comb begin
    prod_pick_owner = '0;
    for (int o = OWNERS - 1; o >= 0; o--) begin
      if (prod_candidates[o]) begin
        prod_pick_owner = owner_idx_t'(o);
      end
    end
  end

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
        prod_value_s1 = done_q[o];
        prod_sent_s1  = sent_q[o];
        prod_log2_s1  = owner_cfg[o].ring_log2;
        prod_addr_s1  = owner_cfg[o].prod_addr[ADDR_BITS-1:2];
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
  logic       [ADDR_BITS-1:0] event_addr_s3;
  logic                       event_room;

  // The address and the data of a write leave together, and the next write
  // waits until both were taken.
  assign out_free      = (!aw_valid_q || axim_evq_aw_ready) && (!w_valid_q || axim_evq_w_ready);
  assign event_ok      = event_s3_valid_q && event_room && !event_drop;
  assign event_leave   = event_go || event_drop;
  assign event_go      = out_free && event_ok && (!prod_s3_valid_q || !prod_turn_q);
  assign prod_go       = out_free && prod_s3_valid_q && (!event_ok || prod_turn_q);
  assign event_addr_s3 = {event_base_s3_q + BASE_BITS'(event_slot_s3_q), 4'h0};

  always_comb begin
    event_drop = 1'b0;
    for (int o = 0; o < OWNERS; o++) begin
      if (event_owner_s3_q == owner_idx_t'(o)) begin
        event_drop = event_s3_valid_q && failed_q[o];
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
      aw_q.addr <= event_addr_s3;
      aw_q.len  <= '0;
      aw_q.size <= SIZE_EVENT;
      w_q.data  <= {(AXI_DATA_BITS / 128) {event_s3_q}};
      w_q.strb  <= AXI_STRB_BITS'(16'hFFFF) << {event_addr_s3[5:4], 4'h0};
      w_q.last  <= 1'b1;
    end else if (prod_go) begin
      aw_q.id   <= WID_PROD;
      aw_q.addr <= {prod_addr_s3_q, 2'b00};
      aw_q.len  <= '0;
      aw_q.size <= SIZE_PROD;
      w_q.data  <= {(AXI_DATA_BITS / 32) {32'(prod_value_s3_q)}};
      w_q.strb  <= AXI_STRB_BITS'(4'hF) << {prod_addr_s3_q[5:2], 2'b00};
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
  event_write_t                    event_wr_q       [EVENT_WRITES];
  event_write_t                    event_wr_in;
  logic        [EVENT_WR_BITS-1:0] event_wr_write_q;
  logic        [EVENT_WR_BITS-1:0] event_wr_read_q;
  logic        [  EVENT_WR_BITS:0] event_wr_count_q;
  prod_write_t                     prod_wr_q        [ PROD_WRITES];
  logic        [ PROD_WR_BITS-1:0] prod_wr_write_q;
  logic        [ PROD_WR_BITS-1:0] prod_wr_read_q;
  logic        [   PROD_WR_BITS:0] prod_wr_count_q;
  logic                            b_event;
  logic                            b_prod;
  prod_write_t                     prod_wr_in;

  assign event_room       = event_wr_count_q != (EVENT_WR_BITS + 1)'(EVENT_WRITES);
  assign b_event          = axim_evq_b_valid && axim_evq_b.id == WID_EVENT;
  assign b_prod           = axim_evq_b_valid && axim_evq_b.id == WID_PROD;

  assign prod_wr_in.owner = prod_owner_s3_q;
  assign prod_wr_in.count = prod_count_s3_q;
  assign prod_wr_in.value = prod_value_s3_q;
  assign prod_wr_in.addr  = prod_addr_s3_q;

  assign event_wr_in.owner   = event_owner_s3_q;
  assign event_wr_in.expired = event_s3_q.status == EV_EXPIRED;
  assign event_wr_in.addr    = event_addr_s3;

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
        prod_wr_read_q <= prod_wr_read_q == PROD_WR_BITS'(PROD_WRITES - 1) ? '0
                                                                           : prod_wr_read_q + 1'b1;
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
    for (int i = 0; i < PROD_WRITES; i++) begin
      if (prod_go && prod_wr_write_q == PROD_WR_BITS'(i)) begin
        prod_wr_q[i] <= prod_wr_in;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write responses
  // --------------------------------------------------------------------------

  logic                       b_event_s1_q;
  logic                       b_prod_s1_q;
  logic                       b_error_s1_q;
  owner_idx_t                 b_owner_s1_q;
  logic       [          7:0] b_count_s1_q;
  logic                       b_expired_s1_q;
  ring_idx_t                  b_value_s1_q;
  logic       [ADDR_BITS-1:0] b_addr_s1_q;
  prod_write_t                prod_wr_head;
  event_write_t               event_wr_head;

  assign event_wr_head = event_wr_q[event_wr_read_q];

  always_comb begin
    prod_wr_head = '0;
    for (int i = 0; i < PROD_WRITES; i++) begin
      if (prod_wr_read_q == PROD_WR_BITS'(i)) begin
        prod_wr_head = prod_wr_q[i];
      end
    end
  end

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
      b_error_s1_q <= axim_evq_b.resp == RESP_SLVERR || axim_evq_b.resp == RESP_DECERR;
      b_owner_s1_q <= b_event ? event_wr_head.owner : prod_wr_head.owner;
      b_count_s1_q <= prod_wr_head.count;
      b_expired_s1_q <= event_wr_head.expired;
      b_value_s1_q <= prod_wr_head.value;
      b_addr_s1_q  <= b_event ? event_wr_head.addr : {prod_wr_head.addr, 2'b00};
    end
  end

  ring_idx_t done_s1;
  ring_idx_t done_mask_s1;
  logic      stale_s1;

  always_comb begin
    done_s1      = '0;
    done_mask_s1 = '0;
    stale_s1     = 1'b0;
    for (int o = 0; o < OWNERS; o++) begin
      if (b_owner_s1_q == owner_idx_t'(o)) begin
        done_s1      = done_q[o];
        done_mask_s1 = index_mask(owner_cfg[o].ring_log2);
        stale_s1     = stale_q[o];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Consumer-index writes
  // --------------------------------------------------------------------------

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
  logic             cons_apply;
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
        cons_old_s0  = cons_q[o];
        cons_done_s0 = prod_shown[o];
        cons_log2_s0 = owner_cfg[o].ring_log2;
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
  assign cons_apply = cons_s2_valid_q && !cons_refused_s2_q;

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

  assign evq_csr_cons_ready         = cons_s2_valid_q;
  assign evq_csr_cons_refused       = cons_refused_s2_q;

  logic cons_release;

  // Drain releases never meet a consumer-index release, because they are
  // decided only while no write is in the consumer-index check.
  assign cons_release               = cons_s2_valid_q && cons_amount_s2_q != '0;
  assign evq_ingress_release_valid  = cons_release || drain_release_valid;
  assign evq_ingress_release.owner  = cons_release ? OWNER_BITS'(cons_owner_s2_q)
                                                   : OWNER_BITS'(drain_release_owner);
  assign evq_ingress_release.amount = cons_release ? COUNT_BITS'(cons_amount_s2_q)
                                                   : drain_release_amount;

  // --------------------------------------------------------------------------
  // Index updates
  // --------------------------------------------------------------------------

  ring_idx_t slot_next_s2;
  ring_idx_t done_next_s1;

  assign slot_next_s2 = (slot_issue_s2 + 1'b1) & index_mask_s2;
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
    assign done_hit  = b_event_s1_q && b_owner_s1_q == owner_idx_t'(o);
    assign pick_hit  = prod_pick && prod_pick_owner == owner_idx_t'(o);
    assign sent_hit  = prod_s1_take && prod_owner_s1_q == owner_idx_t'(o);
    assign cons_hit  = cons_apply && cons_owner_s2_q == owner_idx_t'(o);
    assign prod_ack  = b_prod_s1_q && b_owner_s1_q == owner_idx_t'(o);

    // A writeback issued before a ring change cannot fail the new ring.
    assign fail_now  = b_error_s1_q && !failed_q[o] && (done_hit || (prod_ack && !stale_q[o]));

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
        issue_q[o]        <= '0;
        written_q[o]      <= '0;
        done_q[o]         <= '0;
        acked_q[o]        <= '0;
        cons_q[o]         <= '0;
        sent_q[o]         <= '0;
        dirty_q[o]        <= 1'b0;
        busy_q[o]         <= (busy_q[o] || pick_hit) && !prod_ack;
        stale_q[o]        <= (busy_q[o] || pick_hit) && !prod_ack;
        if (ring_reset[o]) begin
          failed_q[o]       <= 1'b0;
          fail_pending_q[o] <= 1'b0;
        end
      end else begin
        if (issue_hit) begin
          issue_q[o] <= slot_next_s2;
        end
        if (write_hit) begin
          written_q[o] <= (written_q[o] + 1'b1) & index_mask(owner_cfg[o].ring_log2);
        end
        if (done_hit) begin
          done_q[o] <= done_next_s1;
        end
        if (cons_hit) begin
          cons_q[o] <= cons_index_s2_q;
        end
        if (sent_hit) begin
          sent_q[o] <= prod_value_s1;
        end
        if (prod_ack && !b_error_s1_q && !stale_q[o]) begin
          acked_q[o] <= b_value_s1_q;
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
      error_valid_q <= (b_event_s1_q || b_prod_s1_q) && b_error_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if ((b_event_s1_q || b_prod_s1_q) && b_error_s1_q) begin
      error_q.kind        <= b_event_s1_q ? ERR_EVENT : ERR_PROD;
      error_q.addr        <= b_addr_s1_q;
      error_q.owner_known <= 1'b1;
      error_q.owner       <= OWNER_BITS'(b_owner_s1_q);
    end
  end

  assign evq_csr_err_valid = error_valid_q;
  assign evq_csr_err       = error_q;

  // --------------------------------------------------------------------------
  // Failed rings and owner flush
  // --------------------------------------------------------------------------

  logic [OWNERS-1:0][4:0] ring_log2;

  for (genvar o = 0; o < OWNERS; o++) begin : g_ring_log2
    assign ring_log2[o] = owner_cfg[o].ring_log2;
  end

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
      .b_event        (b_event_s1_q),
      .b_error        (b_error_s1_q),
      .b_expired      (b_expired_s1_q),
      .b_owner        (b_owner_s1_q),
      .cons_valid     (csr_evq_cons_valid),
      .cons_busy      (cons_busy_q),
      .cons_check     (cons_s1_valid_q),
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
                          || (cons_s2_valid_q && !cons_refused_s2_q
                              && cons_owner_s2_q == owner_idx_t'(o));
  end

  // a writeback issued before a ring change counts nothing
  assign mod_add = b_prod_s1_q && !stale_s1;

  utm_evq_moderate u_moderate (
      .clk       (clk),
      .rst_n     (rst_n),
      .tick      (tick),
      .mod_count (mod_count),
      .mod_ticks (mod_ticks),
      .add_valid (mod_add),
      .add_owner (b_owner_s1_q),
      .add_amount(b_count_s1_q),
      .clear     (mod_clear),
      .irq_event (irq_event)
  );

endmodule
