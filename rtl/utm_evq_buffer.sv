// ============================================================================
// utm_evq_buffer.sv
// Event buffer between the leaf cache and the ring writer
// ============================================================================

module utm_evq_buffer
  import utm_pkg::*;
#(
    parameter int unsigned DEPTH = 2 * D
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   push_valid,
    output logic   push_ready,
    input  event_t push_event,
    output logic   room,
    output logic   head_valid,
    output event_t head_event,
    input  logic   head_take
);

  localparam int unsigned PTR_BITS = $clog2(DEPTH);
  localparam int unsigned HEAD_DEPTH = 3;
  localparam int unsigned HEAD_BITS = 2;

  // --------------------------------------------------------------------------
  // RAM occupancy
  // --------------------------------------------------------------------------

  logic [ PTR_BITS-1:0] write_q;
  logic [ PTR_BITS-1:0] read_q;
  logic [   PTR_BITS:0] used_q;
  logic [   PTR_BITS:0] used_next;
  logic                 push_ready_q;
  logic                 room_q;
  logic                 push;
  logic                 read;
  logic                 read_pending_q;
  logic [HEAD_BITS-1:0] head_count_q;

  assign push = push_valid && push_ready_q;

  // A read is started only while the head queue has room for it and for the
  // read already in flight, so the RAM output is always taken.
  assign read = used_q != '0
                && (HEAD_BITS + 1)'(head_count_q) + (HEAD_BITS + 1)'(read_pending_q)
                   < (HEAD_BITS + 1)'(HEAD_DEPTH);

  always_comb begin
    used_next = used_q;
    if (push && !read) begin
      used_next = used_q + 1'b1;
    end else if (!push && read) begin
      used_next = used_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q        <= '0;
      read_q         <= '0;
      used_q         <= '0;
      push_ready_q   <= 1'b0;
      room_q         <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      if (push) begin
        write_q <= write_q == PTR_BITS'(DEPTH - 1) ? '0 : write_q + 1'b1;
      end
      if (read) begin
        read_q <= read_q == PTR_BITS'(DEPTH - 1) ? '0 : read_q + 1'b1;
      end
      used_q         <= used_next;
      push_ready_q   <= used_next < (PTR_BITS + 1)'(DEPTH);
      room_q         <= used_next <= (PTR_BITS + 1)'(DEPTH - D);
      read_pending_q <= read;
    end
  end

  assign push_ready = push_ready_q;
  assign room       = room_q;

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  event_t ram_read_data;

  utm_ram_1r1w #(
      .WIDTH($bits(event_t)),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (read),
      .rd_addr(read_q),
      .rd_data(ram_read_data),
      .wr_en  (push),
      .wr_addr(write_q),
      .wr_data(push_event)
  );

  // --------------------------------------------------------------------------
  // Head queue
  // --------------------------------------------------------------------------

  event_t                 head_q       [HEAD_DEPTH];
  logic   [HEAD_BITS-1:0] head_write_q;
  logic   [HEAD_BITS-1:0] head_read_q;
  logic                   head_pop;

  assign head_pop = head_take && head_count_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_write_q <= '0;
      head_read_q  <= '0;
      head_count_q <= '0;
    end else begin
      if (read_pending_q) begin
        head_write_q <= head_write_q == HEAD_BITS'(HEAD_DEPTH - 1) ? '0 : head_write_q + 1'b1;
      end
      if (head_pop) begin
        head_read_q <= head_read_q == HEAD_BITS'(HEAD_DEPTH - 1) ? '0 : head_read_q + 1'b1;
      end
      if (read_pending_q && !head_pop) begin
        head_count_q <= head_count_q + 1'b1;
      end else if (!read_pending_q && head_pop) begin
        head_count_q <= head_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < HEAD_DEPTH; i++) begin
      if (read_pending_q && head_write_q == HEAD_BITS'(i)) begin
        head_q[i] <= ram_read_data;
      end
    end
  end

  assign head_valid = head_count_q != '0;
  always_comb begin
    head_event = head_q[0];
    for (int i = 1; i < HEAD_DEPTH; i++) begin
      if (head_read_q == HEAD_BITS'(i)) begin
        head_event = head_q[i];
      end
    end
  end

endmodule
