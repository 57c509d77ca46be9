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
    input  logic [    PORTS-1:0]      room,
    input  logic                      advance,
    output logic                      select_valid,
    output logic                      grant_valid,
    output logic [    PORTS-1:0]      grant,
    output logic [    PORTS-1:0]      select,
    output logic [PORT_BITS-1:0]      grant_port
);

  logic [  PORTS-1:0] current_q;
  logic [  PORTS-1:0] later_q;
  logic [        3:0] used_q;
  logic [  PORTS-1:0] below_weight;
  logic               stay;
  logic [2*PORTS-1:0] search;
  logic [2*PORTS-1:0] search_first;
  logic [  PORTS-1:0] next_select;
  logic [  PORTS-1:0] later_next;

  // --------------------------------------------------------------------------
  // Burst on the current port
  // --------------------------------------------------------------------------

  // a weight of 0 acts as 1
  for (genvar p = 0; p < PORTS; p++) begin : g_below
    assign below_weight[p] = used_q == 4'd0 || used_q < weight[p];
  end

  assign stay   = |(current_q & request & below_weight);

  // --------------------------------------------------------------------------
  // Next requesting port after the current one
  // --------------------------------------------------------------------------

  // The lower half holds the requests above the current port and the upper
  // half every request, so the first set bit is the next port in rotating
  // order, with the current port searched last.
  assign search = {request, request & later_q};

  always_comb begin
    for (int b = 0; b < 2 * PORTS; b++) begin
      logic lower;
      lower = 1'b0;
      for (int c = 0; c < b; c++) begin
        lower |= search[c];
      end
      search_first[b] = search[b] && !lower;
    end
  end

  assign next_select  = search_first[PORTS-1:0] | search_first[2*PORTS-1:PORTS];

  // --------------------------------------------------------------------------
  // One-hot grant
  // --------------------------------------------------------------------------

  // The select is the grant without the late advance, which only the final
  // AND sees. It is all zero while no port requests. A selected port without
  // room keeps its turn, and the grant waits for it.
  assign select       = stay ? current_q : next_select;
  assign grant        = select & room & {PORTS{advance}};
  assign select_valid = advance && |request;
  assign grant_valid  = advance && |(select & room);

  always_comb begin
    grant_port = '0;
    for (int p = 0; p < PORTS; p++) begin
      grant_port |= select[p] ? PORT_BITS'(p) : '0;
    end
  end

  // ports above the selected one, for the next search
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      later_next[p] = 1'b0;
      for (int q = 0; q < p; q++) begin
        later_next[p] |= select[q];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Burst state
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q <= PORTS'(1);
      later_q   <= ~PORTS'(1);
      used_q    <= '0;
    end else if (grant_valid) begin
      current_q <= select;
      later_q   <= later_next;
      used_q    <= stay ? used_q + 4'd1 : 4'd1;
    end
  end

endmodule
