// ============================================================================
// utm_csr_counters_checker.sv
// Assertions of the owner counters
// ============================================================================

module utm_csr_counters_checker
  import utm_pkg::*;
#(
    localparam int unsigned FIELDS = 3
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          init_done_q,
    input logic [OWNERS-1:0][FIELDS-1:0] carry_q,
    input logic [OWNERS-1:0][FIELDS-1:0] carry_new,
    input logic [OWNERS-1:0][FIELDS-1:0] carry_taken,
    input logic                          read_valid,
    input logic                          read_pending_q,
    input logic                          read_done,
    input logic                          s2_valid_q,
    input logic                          s2_update_q
);

  default clocking cb @(posedge clk);
  endclocking

  logic reset_seen_q;

  utm_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen_q)
  );

  default disable iff (!rst_n || !reset_seen_q); a_carry_kept :
  assert property ((carry_new & carry_q & ~carry_taken) == '0)
  else $error("a counter carried again before its last carry reached the RAM");

  a_no_carry_in_init :
  assert property (!init_done_q |-> carry_q == '0)
  else $error("counter carry during the RAM initialization walk");

  a_read_answered_once :
  assert property (read_done |-> read_pending_q && read_valid)
  else $error("counter read answered without a read waiting");

  a_update_not_answered :
  assert property (s2_valid_q && s2_update_q |-> !read_done)
  else $error("carry update taken as a read answer");

  c_carry :
  cover property (carry_new != '0);

  c_read_behind_carry :
  cover property (read_valid && !read_pending_q && carry_q != '0);

endmodule

bind utm_csr_counters utm_csr_counters_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done_q   (init_done_q),
    .carry_q       (carry_q),
    .carry_new     (carry_new),
    .carry_taken   (carry_taken),
    .read_valid    (read_valid),
    .read_pending_q(read_pending_q),
    .read_done     (read_done),
    .s2_valid_q    (s2_valid_q),
    .s2_update_q   (s2_update_q)
);
