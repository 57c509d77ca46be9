// ============================================================================
// utm_lcache_retry.sv
// Retry records that keep one block's operations in order
// ============================================================================

module utm_lcache_retry
  import utm_pkg::*;
  import utm_lcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  s0_op,
    input  logic [BLOCK_BITS-1:0] s0_block,
    input  logic [  WIN_BITS-1:0] s0_win,
    input  logic                  s0_replay,
    input  logic                  s0_retry,
    output logic                  s0_shadow
);

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------

  // A retry made in s0 at cycle t reaches the window at t + 4, and the window
  // may already hold one more operation of the block in its issue register
  // then, which it hands over at t + 5 or later. A record therefore shadows
  // every operation of its block until the first operation that reaches s0
  // at t + 6 or later has been checked against it. Records made by the
  // shadow itself are not kept, or a younger operation could shadow the
  // reissue of the older one it was retried behind.
  localparam int unsigned RECORDS = 4;
  localparam int unsigned RECORD_AGE_BITS = 3;
  localparam logic [RECORD_AGE_BITS-1:0] AGE_SPENT = 3'd5;

  logic [RECORDS-1:0]                      valid_q;
  logic [RECORDS-1:0][     BLOCK_BITS-1:0] block_q;
  logic [RECORDS-1:0][       WIN_BITS-1:0] win_q;
  logic [RECORDS-1:0][RECORD_AGE_BITS-1:0] age_q;

  logic [RECORDS-1:0]                      hit;
  logic [RECORDS-1:0]                      spent;
  logic [RECORDS-1:0]                      free;
  logic [RECORDS-1:0]                      place;

  always_comb begin
    for (int index = 0; index < RECORDS; index++) begin
      hit[index]   = valid_q[index] && block_q[index] == s0_block && win_q[index] != s0_win;
      spent[index] = s0_op && valid_q[index] && age_q[index] >= AGE_SPENT;
      free[index]  = !valid_q[index] || spent[index];
    end
    place = free & ~(free - 1'b1);
  end

  // Replays are older than every operation a record can shadow
  assign s0_shadow = s0_op && !s0_replay && (hit != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      block_q <= '0;
      win_q   <= '0;
      age_q   <= '0;
    end else begin
      for (int index = 0; index < RECORDS; index++) begin
        if (s0_retry && place[index]) begin
          valid_q[index] <= 1'b1;
          block_q[index] <= s0_block;
          win_q[index]   <= s0_win;
          age_q[index]   <= '0;
        end else if (spent[index]) begin
          valid_q[index] <= 1'b0;
        end else if (valid_q[index] && age_q[index] != '1) begin
          age_q[index] <= age_q[index] + 1'b1;
        end
      end
    end
  end

endmodule
