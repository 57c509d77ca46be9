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

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = sync_q[STAGES-1];

endmodule
