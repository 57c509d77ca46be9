// ============================================================================
// utm_sim_macro_1r1w.sv
// Behavior of a one-read one-write memory macro
// ============================================================================

module utm_sim_macro_1r1w #(
  parameter  int unsigned WIDTH     = 32,
  parameter  int unsigned DEPTH     = 64,
  localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
  input  logic                 rclk,
  input  logic                 ren_in,
  input  logic [ADDR_BITS-1:0] raddr_in,
  output logic [    WIDTH-1:0] rdata_out,
  input  logic                 wclk,
  input  logic                 wen_in,
  input  logic [ADDR_BITS-1:0] waddr_in,
  input  logic [    WIDTH-1:0] wdata_in,
  input  logic [    WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write port
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int unsigned row = 0; row < DEPTH; row++) begin
        mem[row] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read port. With both clocks on one net, a read of the row written on the
  // same edge returns X.
  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b1 || $isunknown(raddr_in)) begin
      rdata_out <= 'x;
    end else if (wen_in !== 1'b0 && waddr_in == raddr_in) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
