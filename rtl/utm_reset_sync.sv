// ============================================================================
// utm_reset_sync.sv
// Reset synchronizer, asynchronous assert
// ============================================================================

module utm_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_out_n
);

  if (STAGES < 2) begin : g_bad_stages
    $error("utm_reset_sync needs two or more stages");
  end

  // The last stage is a flop of its own because only its output is used as a
  // reset. One vector of every stage would read to lint as reset and data.
  logic [STAGES-2:0] chain_q;
  logic              out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= '0;
      out_q   <= 1'b0;
    end else begin
      chain_q <= (STAGES - 1)'({chain_q, 1'b1});
      out_q   <= chain_q[STAGES-2];
    end
  end

  assign rst_out_n = out_q;

endmodule
