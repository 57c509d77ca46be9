// ============================================================================
// utm_axim_slice.sv
// Full-rate register slice for one AXI channel
// ============================================================================

module utm_axim_slice #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             out_valid_q;
  logic [WIDTH-1:0] out_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_q;
  logic             in_ready_q;

  logic             in_take;
  logic             out_free;
  logic             out_load;
  logic             skid_load;
  logic             skid_valid_next;

  assign in_take         = in_valid && in_ready_q;
  assign out_free        = !out_valid_q || out_ready;
  assign out_load        = out_free && (skid_valid_q || in_take);
  assign skid_load       = !out_free && in_take;
  assign skid_valid_next = out_free ? 1'b0 : (skid_valid_q || in_take);

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  // Ready is a flop that is low in reset, so no transfer is taken before the
  // first cycle after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q <= skid_valid_q || in_take;
      end
      skid_valid_q <= skid_valid_next;
      in_ready_q   <= !skid_valid_next;
    end
  end

  // --------------------------------------------------------------------------
  // Payload
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_q <= skid_valid_q ? skid_q : in_data;
    end
    if (skid_load) begin
      skid_q <= in_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_q;

endmodule
