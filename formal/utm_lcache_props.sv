// ============================================================================
// utm_lcache_props.sv
// Notice rate of the leaf cache
// ============================================================================

module utm_lcache_props (
    input logic clk,
    input logic rst_n,
    input logic lcache_alloc_count_valid,
    input logic lcache_alloc_fence_valid
);

  // Every input of the leaf cache is free after a reset in the first cycle
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init_q);
  end

  logic notice_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_q <= 1'b0;
    end else begin
      notice_q <= lcache_alloc_count_valid || lcache_alloc_fence_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      a_notice_single : assert (!(lcache_alloc_count_valid && lcache_alloc_fence_valid));
      a_notice_rate : assert (!notice_q || !(lcache_alloc_count_valid || lcache_alloc_fence_valid));
    end
  end

endmodule

bind utm_lcache utm_lcache_props u_props (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .lcache_alloc_count_valid(lcache_alloc_count_valid),
    .lcache_alloc_fence_valid(lcache_alloc_fence_valid)
);
