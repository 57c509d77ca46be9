// ============================================================================
// tb_utm_reset_sync.sv
// Random test of the reset synchronizer
// ============================================================================

`ifndef RESET_STAGES
`define RESET_STAGES 2
`endif

module tb_utm_reset_sync;

  localparam int unsigned STAGES = `RESET_STAGES;
  localparam int unsigned PULSES = 400;

  logic clk;
  logic rst_n;
  logic rst_out_n;

  utm_reset_sync #(
    .STAGES(STAGES)
  ) u_dut (
    .clk      (clk),
    .rst_n    (rst_n),
    .rst_out_n(rst_out_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Reference: rising edges seen with the input high
  // --------------------------------------------------------------------------

  int unsigned edges_high;
  int unsigned errors;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      edges_high <= edges_high + 1;
    end
  end

  // Output sampled just after each edge
  always @(posedge clk) begin
    #1;
    if (rst_out_n !== (rst_n === 1'b1 && edges_high >= STAGES)) begin
      errors++;
      $error("output %b with input %b after %0d edges", rst_out_n, rst_n, edges_high);
    end
  end

  // --------------------------------------------------------------------------
  // Pulses of random length at random phases
  // --------------------------------------------------------------------------

  initial begin
    int unsigned releases;

    errors     = 0;
    releases   = 0;
    edges_high = 0;
    rst_n      = 1'b0;
    #23;

    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      // Every change falls 2 time units before a rising edge, so the check
      // 1 unit after a fall sees no edge
      rst_n = 1'b1;
      #(10 * $urandom_range(STAGES + 3));
      if (rst_out_n === 1'b1) begin
        releases++;
      end

      // the output must fall with the input, before any clock edge
      rst_n      = 1'b0;
      edges_high = 0;
      #1;
      if (rst_out_n !== 1'b0) begin
        errors++;
        $error("output %b did not fall with the input", rst_out_n);
      end
      #(10 * $urandom_range(3) + 9);
    end

    if (releases < PULSES / 8) begin
      $error("only %0d of %0d pulses released the output", releases, PULSES);
    end
    if (errors == 0) begin
      $display("tb_utm_reset_sync STAGES=%0d: %0d pulses, %0d releases", STAGES, PULSES, releases);
    end
    $finish;
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  initial begin
    repeat (PULSES * (STAGES + 8) + 100) @(posedge clk);
    $fatal(1, "watchdog: still running after %0d cycles", PULSES * (STAGES + 8) + 100);
  end

endmodule
