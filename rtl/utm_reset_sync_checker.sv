// ============================================================================
// utm_reset_sync_checker.sv
// Assertions of the reset synchronizer
// ============================================================================

// Simulation only
`ifndef SYNTHESIS
module utm_reset_sync_checker #(
    parameter int unsigned STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic rst_out_n
);

  // --------------------------------------------------------------------------
  // Reference count of clock edges since the reset input rose
  // --------------------------------------------------------------------------

  // Checks start with the first reset, as the flops start unknown
  logic        seen_reset;
  int unsigned edges_since_release;

  initial begin
    seen_reset = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset          <= 1'b1;
      edges_since_release <= 0;
    end else if (edges_since_release <= STAGES) begin
      edges_since_release <= edges_since_release + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_known :
  assert property (@(posedge clk) seen_reset |-> !$isunknown(rst_out_n))
  else $error("reset output is X");

  a_release :
  assert property (@(posedge clk) seen_reset |-> rst_out_n == (edges_since_release >= STAGES))
  else
    $error("reset output %b after %0d edges, %0d stages", rst_out_n, edges_since_release, STAGES);

  c_release :
  cover property (@(posedge clk) seen_reset && $rose(rst_out_n));

endmodule

bind utm_reset_sync utm_reset_sync_checker #(
    .STAGES(STAGES)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .rst_out_n(rst_out_n)
);

`endif
