// ============================================================================
// utm_lcache_events.sv
// Expiry and lost-timer event emitter
// ============================================================================

module utm_lcache_events
  import utm_pkg::*;
  import utm_lcache_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [TIME_BITS-1:0] now,

    // --------------------------------------------------------------------------
    // Events of one block, in slot order
    // --------------------------------------------------------------------------

    input logic                         load,
    input logic        [         D-1:0] load_mask,
    input leaf_entry_t [         D-1:0] load_row,
    input logic        [BLOCK_BITS-1:0] load_block,
    input logic                         load_lost,

    output logic done,

    // --------------------------------------------------------------------------
    // Lost STARTs
    // --------------------------------------------------------------------------

    input  logic        single_push,
    input  lost_start_t single,
    output logic        single_pop,

    // --------------------------------------------------------------------------
    // Event queue
    // --------------------------------------------------------------------------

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
  logic [         D-1:0][ TIME_BITS-1:0] deadline_q;
  logic [BLOCK_BITS-1:0]                 block_q;
  logic                                  lost_q;

  always_ff @(posedge clk) begin
    if (load) begin
      for (int index = 0; index < D; index++) begin
        gen_q[index]      <= load_row[index].gen;
        owner_q[index]    <= load_row[index].owner;
        tag_q[index]      <= load_row[index].tag;
        deadline_q[index] <= load_row[index].deadline;
      end
      block_q <= load_block;
      lost_q  <= load_lost;
    end
  end

  // --------------------------------------------------------------------------
  // Lost STARTs queue
  // --------------------------------------------------------------------------

  localparam int unsigned QUEUE_BITS = $clog2(LOST_DEPTH);

  lost_start_t [LOST_DEPTH-1:0] queue_q;
  logic        [QUEUE_BITS-1:0] queue_read_q;
  logic        [QUEUE_BITS-1:0] queue_write_q;
  logic        [  QUEUE_BITS:0] queue_count_q;
  lost_start_t                  queue_head;

  assign queue_head = queue_q[queue_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (single_push) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (single_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QUEUE_BITS + 1)'(single_push)
                       - (QUEUE_BITS + 1)'(single_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (single_push) begin
      queue_q[queue_write_q] <= single;
    end
  end

  // --------------------------------------------------------------------------
  // Emission
  // --------------------------------------------------------------------------

  // Lost STARTs go ahead of a held block. They lie outside the deadline order.
  logic              advance;
  logic              block_advance;
  logic [D_BITS-1:0] next;
  logic              from_block_q;

  utm_first_set #(
      .WIDTH(D)
  ) u_next (
      .bits (pending_q),
      .index(next)
  );

  assign advance       = (pending_q != '0 || queue_count_q != '0)
                         && (!lcache_evq_event_valid || evq_lcache_event_ready);
  assign single_pop = advance && queue_count_q != '0;
  assign block_advance = advance && queue_count_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q              <= '0;
      lcache_evq_event_valid <= 1'b0;
      from_block_q           <= 1'b0;
    end else begin
      if (load) begin
        pending_q <= load_mask;
      end else if (block_advance) begin
        pending_q[next] <= 1'b0;
      end
      if (advance) begin
        lcache_evq_event_valid <= 1'b1;
        from_block_q           <= block_advance;
      end else if (evq_lcache_event_ready) begin
        lcache_evq_event_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (single_pop) begin
      lcache_evq_event.reserved    <= '0;
      lcache_evq_event.tag         <= queue_head.tag;
      lcache_evq_event.owner       <= 8'(queue_head.owner);
      lcache_evq_event.status      <= EV_LOST;
      lcache_evq_event.fire_tick   <= now;
      lcache_evq_event.deadline    <= queue_head.deadline;
      lcache_evq_event.handle.gen  <= queue_head.gen;
      lcache_evq_event.handle.slot <= HSLOT_BITS'(queue_head.slot);
    end else if (block_advance) begin
      lcache_evq_event.reserved    <= '0;
      lcache_evq_event.tag         <= tag_q[next];
      lcache_evq_event.owner       <= 8'(owner_q[next]);
      lcache_evq_event.status      <= lost_q ? EV_LOST : EV_EXPIRED;
      lcache_evq_event.fire_tick   <= now;
      lcache_evq_event.deadline    <= deadline_q[next];
      lcache_evq_event.handle.gen  <= gen_q[next];
      lcache_evq_event.handle.slot <= HSLOT_BITS'({block_q, next});
    end
  end

  // The last event of the held block has been taken
  assign done = lcache_evq_event_valid && evq_lcache_event_ready && from_block_q && pending_q == '0;

endmodule
