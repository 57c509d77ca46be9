// ============================================================================
// utm_reset_seen.sv
// Checker gate until a first reset is seen
// ============================================================================

// Simulation only. A simulator with a random start state can show a clock
// edge before the first reset reaches the flops, so the checkers hold their
// assertions until this flag rises.
module utm_reset_seen (
    input  logic clk,
    input  logic rst_n,
    output logic seen
);

  initial seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b1;
    end
  end

endmodule
