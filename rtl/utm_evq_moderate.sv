// ============================================================================
// utm_evq_moderate.sv
// Per-owner event interrupt moderation
// ============================================================================

module utm_evq_moderate
  import utm_pkg::*;
#(
    localparam int unsigned OWNER_IDX_BITS = (OWNERS > 1) ? $clog2(OWNERS) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            tick,
    input  logic [        OWNERS-1:0][ 7:0] mod_count,
    input  logic [        OWNERS-1:0][15:0] mod_ticks,
    input  logic                            add_valid,
    input  logic [OWNER_IDX_BITS-1:0]       add_owner,
    input  logic [               7:0]       add_amount,
    input  logic [        OWNERS-1:0]       clear,
    output logic [        OWNERS-1:0]       irq_event
);

  localparam logic [7:0] COUNT_MAX = 8'hFF;
  localparam logic [15:0] AGE_MAX = 16'hFFFF;

  logic [OWNERS-1:0][ 7:0] count_q;
  logic [OWNERS-1:0][15:0] age_q;
  logic [OWNERS-1:0]       irq_q;

  for (genvar o = 0; o < OWNERS; o++) begin : g_owner
    logic       add;
    logic [8:0] count_sum;
    logic [7:0] count_added;
    logic [7:0] count_start;
    logic [7:0] count_next;
    logic [7:0] threshold;
    logic       count_reached;
    logic       age_reached;

    assign add           = add_valid && add_owner == OWNER_IDX_BITS'(o);
    // clear selects after the adder, because it arrives late
    assign count_sum     = {1'b0, count_q[o]} + {1'b0, add_amount};
    assign count_added   = count_sum[8] ? COUNT_MAX : count_sum[7:0];
    assign count_start   = add ? add_amount : 8'd0;
    assign count_next    = clear[o] ? count_start : (add ? count_added : count_q[o]);
    assign threshold     = mod_count[o] > 8'd1 ? mod_count[o] : 8'd1;

    // Both raise conditions look at registered state, so the interrupt
    // follows a count or an age by one cycle.
    assign count_reached = count_q[o] >= threshold;
    assign age_reached   = mod_ticks[o] != '0 && count_q[o] != '0 && age_q[o] >= mod_ticks[o];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[o] <= '0;
        age_q[o]   <= '0;
        irq_q[o]   <= 1'b0;
      end else begin
        count_q[o] <= count_next;

        // age of the oldest counted event, in ticks
        if (clear[o] || count_q[o] == '0) begin
          age_q[o] <= '0;
        end else if (tick && age_q[o] != AGE_MAX) begin
          age_q[o] <= age_q[o] + 1'b1;
        end

        if (clear[o]) begin
          irq_q[o] <= 1'b0;
        end else if (count_reached || age_reached) begin
          irq_q[o] <= 1'b1;
        end
      end
    end
  end

  assign irq_event = irq_q;

endmodule
