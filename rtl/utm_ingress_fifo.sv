// ============================================================================
// utm_ingress_fifo.sv
// Two-entry queue with a registered room flag
// ============================================================================

module utm_ingress_fifo #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic             room,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    input  logic             pop
);

  localparam int unsigned DEPTH = 2;

  logic [WIDTH-1:0] slot_q  [DEPTH];
  logic             write_q;
  logic             read_q;
  logic [      1:0] count_q;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
      read_q  <= 1'b0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_q <= ~write_q;
      end
      if (pop) begin
        read_q <= ~read_q;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 2'd1 : count_q - 2'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push && write_q == 1'(i)) begin
        slot_q[i] <= push_data;
      end
    end
  end

  // A push is taken only with one entry free at the start of the cycle, so
  // room never depends on this cycle's pop.
  assign room       = count_q < 2'd2;
  assign head_valid = count_q != 2'd0;
  assign head_data  = slot_q[read_q];

endmodule
