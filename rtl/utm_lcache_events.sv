// ============================================================================
// utm_lcache_events.sv
// Expiry event emitter in slot order
// ============================================================================

module utm_lcache_events
  import utm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [TIME_BITS-1:0] now,

    input logic                         load,
    input logic        [         D-1:0] load_mask,
    input leaf_entry_t [         D-1:0] load_row,
    input logic        [BLOCK_BITS-1:0] load_block,
    input logic        [ TIME_BITS-1:0] load_deadline,

    output logic done,

    output logic   lcache_evq_event_valid,
    input  logic   evq_lcache_event_ready,
    output event_t lcache_evq_event
);

  // --------------------------------------------------------------------------
  // Held block
  // --------------------------------------------------------------------------

  logic [         D-1:0]                 pending_q;
  logic [         D-1:0][  GEN_BITS-1:0] gen_q;
  logic [         D-1:0][OWNER_BITS-1:0] owner_q;
  logic [         D-1:0][  TAG_BITS-1:0] tag_q;
  logic [BLOCK_BITS-1:0]                 block_q;
  logic [ TIME_BITS-1:0]                 deadline_q;

  always_ff @(posedge clk) begin
    if (load) begin
      for (int index = 0; index < D; index++) begin
        gen_q[index]   <= load_row[index].gen;
        owner_q[index] <= load_row[index].owner;
        tag_q[index]   <= load_row[index].tag;
      end
      block_q    <= load_block;
      deadline_q <= load_deadline;
    end
  end

  // --------------------------------------------------------------------------
  // Emission
  // --------------------------------------------------------------------------

  logic              advance;
  logic [D_BITS-1:0] next;

  always_comb begin
    next = '0;
    for (int index = D - 1; index >= 0; index--) begin
      if (pending_q[index]) begin
        next = D_BITS'(index);
      end
    end
  end

  assign advance = (pending_q != '0) && (!lcache_evq_event_valid || evq_lcache_event_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q              <= '0;
      lcache_evq_event_valid <= 1'b0;
    end else begin
      if (load) begin
        pending_q <= load_mask;
      end else if (advance) begin
        pending_q[next] <= 1'b0;
      end
      if (advance) begin
        lcache_evq_event_valid <= 1'b1;
      end else if (evq_lcache_event_ready) begin
        lcache_evq_event_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      lcache_evq_event.reserved    <= '0;
      lcache_evq_event.tag         <= tag_q[next];
      lcache_evq_event.owner       <= 8'(owner_q[next]);
      lcache_evq_event.status      <= EV_EXPIRED;
      lcache_evq_event.fire_tick   <= now;
      lcache_evq_event.deadline    <= deadline_q;
      lcache_evq_event.handle.gen  <= gen_q[next];
      lcache_evq_event.handle.slot <= HSLOT_BITS'({block_q, next});
    end
  end

  assign done = lcache_evq_event_valid && evq_lcache_event_ready && pending_q == '0;

endmodule
