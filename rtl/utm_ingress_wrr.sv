// ============================================================================
// utm_ingress_wrr.sv
// Weighted round-robin over the command ports
// ============================================================================

module utm_ingress_wrr
  import utm_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic [    PORTS-1:0][3:0] weight,
    input  logic [    PORTS-1:0]      request,
    input  logic                      advance,
    output logic                      grant_valid,
    output logic [    PORTS-1:0]      grant,
    output logic [PORT_BITS-1:0]      grant_port
);

  logic [PORT_BITS-1:0] current_q;
  logic [          3:0] used_q;
  logic [          3:0] current_weight;
  logic                 current_request;
  logic                 stay;
  logic [PORT_BITS-1:0] next_port;
  logic                 next_found;

  // --------------------------------------------------------------------------
  // Burst on the current port
  // --------------------------------------------------------------------------

  // Ports are selected by compare rather than by index, so no read passes
  // the end of the vectors when PORTS is not a power of two.
  always_comb begin
    current_weight  = 4'd1;
    current_request = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (current_q == PORT_BITS'(p)) begin
        current_weight  = (weight[p] == 4'd0) ? 4'd1 : weight[p];
        current_request = request[p];
      end
    end
  end

  assign stay = current_request && used_q < current_weight;

  // --------------------------------------------------------------------------
  // Next requesting port after the current one
  // --------------------------------------------------------------------------

  // The current port is searched last, so it keeps the grant when it is the
  // only requester.
  always_comb begin
    next_port  = current_q;
    next_found = 1'b0;
    for (int step = 1; step <= PORTS; step++) begin
      int unsigned candidate;
      candidate = int'(current_q) + step;
      if (candidate >= PORTS) begin
        candidate -= PORTS;
      end
      for (int p = 0; p < PORTS; p++) begin
        if (!next_found && candidate == p && request[p]) begin
          next_port  = PORT_BITS'(p);
          next_found = 1'b1;
        end
      end
    end
  end

  assign grant_valid = advance && next_found;
  assign grant_port  = stay ? current_q : next_port;

  always_comb begin
    grant = '0;
    grant[grant_port] = grant_valid;
  end

  // --------------------------------------------------------------------------
  // Burst state
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= '0;
      used_q    <= '0;
    end else if (grant_valid) begin
      current_q <= grant_port;
      used_q    <= stay ? used_q + 4'd1 : 4'd1;
    end
  end

endmodule
