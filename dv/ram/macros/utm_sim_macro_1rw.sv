// ============================================================================
// utm_sim_macro_1rw.sv
// Behavior of a one-port memory macro
// ============================================================================

module utm_sim_macro_1rw #(
  parameter  int unsigned WIDTH     = 32,
  parameter  int unsigned DEPTH     = 64,
  localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
  input  logic                 clk,
  input  logic                 ce_in,
  input  logic                 we_in,
  input  logic [ADDR_BITS-1:0] addr_in,
  input  logic [    WIDTH-1:0] wd_in,
  output logic [    WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // An unknown control corrupts the whole array, as the silicon may. The
  // output is known only after a read, so a tiling mux that picks an idle
  // macro shows X.
  always_ff @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else if ($isunknown({ce_in, we_in, addr_in})) begin
      for (int unsigned row = 0; row < DEPTH; row++) begin
        mem[row] <= 'x;
      end
      rd_out <= 'x;
    end else if (we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= 'x;
    end else begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
