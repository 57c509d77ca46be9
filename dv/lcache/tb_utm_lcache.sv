// ============================================================================
// tb_utm_lcache.sv
// Leaf cache testbench top with a memory-side AXI bus
// ============================================================================

module tb_utm_lcache
  import utm_pkg::*;
  import utm_lcache_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic [TIME_BITS-1:0]          now,
  input  logic [ADDR_BITS-1:0]          leaf_base,
  output logic                          init_done,

  // --------------------------------------------------------------------------
  // Geometry seen by the test
  // --------------------------------------------------------------------------

  output logic [7:0]                    geo_d,
  output logic [7:0]                    geo_levels,
  output logic [7:0]                    geo_cache_blocks,

  // --------------------------------------------------------------------------
  // Unit ports, structs as vectors
  // --------------------------------------------------------------------------

  input  logic                          op_valid,
  output logic                          op_ready,
  input  logic [$bits(leaf_op_t)-1:0]   op,
  output logic                          result_valid,
  output logic [$bits(leaf_result_t)-1:0] result,
  output logic                          fill_valid,
  output logic [$bits(fill_notice_t)-1:0] fill,
  output logic                          upd_valid,
  output logic [$bits(update_t)-1:0]    upd,
  output logic                          harvest_valid,
  output logic [$bits(harvest_rsp_t)-1:0] harvest,
  output logic                          count_valid,
  output logic [$bits(count_delta_t)-1:0] count,
  output logic                          line_valid,
  output logic [$bits(line_notice_t)-1:0] line,
  output logic                          fence_valid,
  output logic [$bits(fence_notice_t)-1:0] fence,
  output logic                          err_valid,
  output logic [$bits(err_report_t)-1:0] err,
  output logic                          event_valid,
  input  logic                          event_ready,
  output logic [$bits(event_t)-1:0]     event_data,
  input  logic                          event_room,
  input  logic                          prefetch_valid,
  output logic                          prefetch_ready,
  input  logic [BLOCK_BITS-1:0]         prefetch_block,
  input  logic [TIME_BITS-1:0]          prefetch_deadline,
  input  logic                          group_valid,
  input  logic [TIME_BITS-1:0]          group_deadline,
  output logic                          ar_valid,
  input  logic                          ar_ready,
  output logic [$bits(axi_addr_t)-1:0]  ar,
  input  logic                          r_valid,
  input  logic [$bits(axi_rbeat_t)-1:0] r,
  output logic                          aw_valid,
  input  logic                          aw_ready,
  output logic [$bits(axi_addr_t)-1:0]  aw,
  output logic                          w_valid,
  input  logic                          w_ready,
  output logic [$bits(axi_wbeat_t)-1:0] w,
  input  logic                          b_valid,
  input  logic [$bits(axi_bresp_t)-1:0] b,

  // --------------------------------------------------------------------------
  // Memory-side AXI4, driven by the test shim and the memory model
  // --------------------------------------------------------------------------

  input  logic [AXI_ID_BITS-1:0]        mem_awid,
  input  logic [ADDR_BITS-1:0]          mem_awaddr,
  input  logic [7:0]                    mem_awlen,
  input  logic [2:0]                    mem_awsize,
  input  logic [1:0]                    mem_awburst,
  input  logic                          mem_awvalid,
  input  logic                          mem_awready,
  input  logic [AXI_DATA_BITS-1:0]      mem_wdata,
  input  logic [AXI_STRB_BITS-1:0]      mem_wstrb,
  input  logic                          mem_wlast,
  input  logic                          mem_wvalid,
  input  logic                          mem_wready,
  input  logic [AXI_ID_BITS-1:0]        mem_bid,
  input  logic [1:0]                    mem_bresp,
  input  logic                          mem_bvalid,
  input  logic                          mem_bready,
  input  logic [AXI_ID_BITS-1:0]        mem_arid,
  input  logic [ADDR_BITS-1:0]          mem_araddr,
  input  logic [7:0]                    mem_arlen,
  input  logic [2:0]                    mem_arsize,
  input  logic [1:0]                    mem_arburst,
  input  logic                          mem_arvalid,
  input  logic                          mem_arready,
  input  logic [AXI_ID_BITS-1:0]        mem_rid,
  input  logic [AXI_DATA_BITS-1:0]      mem_rdata,
  input  logic [1:0]                    mem_rresp,
  input  logic                          mem_rlast,
  input  logic                          mem_rvalid,
  input  logic                          mem_rready
);

  assign geo_d            = 8'(D);
  assign geo_levels       = 8'(LEVELS);
  assign geo_cache_blocks = 8'(CACHE_BLOCKS);

  global_cfg_t cfg;

  always_comb begin
    cfg           = '0;
    cfg.leaf_base = leaf_base;
  end

  utm_lcache u_lcache (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .now                        (now),
    .cfg                        (cfg),
    .init_done                  (init_done),
    .order_lcache_op_valid      (op_valid),
    .lcache_order_op_ready      (op_ready),
    .order_lcache_op            (op),
    .lcache_order_result_valid  (result_valid),
    .lcache_order_result        (result),
    .lcache_order_fill_valid    (fill_valid),
    .lcache_order_fill          (fill),
    .lcache_level_upd_valid     (upd_valid),
    .lcache_level_upd           (upd),
    .lcache_alloc_harvest_valid (harvest_valid),
    .lcache_alloc_harvest       (harvest),
    .lcache_alloc_count_valid   (count_valid),
    .lcache_alloc_count         (count),
    .lcache_alloc_line_valid    (line_valid),
    .lcache_alloc_line          (line),
    .lcache_alloc_fence_valid   (fence_valid),
    .lcache_alloc_fence         (fence),
    .lcache_csr_err_valid       (err_valid),
    .lcache_csr_err             (err),
    .lcache_evq_event_valid     (event_valid),
    .evq_lcache_event_ready     (event_ready),
    .lcache_evq_event           (event_data),
    .evq_lcache_room            (event_room),
    .root_lcache_prefetch_valid (prefetch_valid),
    .lcache_root_prefetch_ready (prefetch_ready),
    .root_lcache_prefetch_block (prefetch_block),
    .root_lcache_prefetch_deadline (prefetch_deadline),
    .root_lcache_group_valid    (group_valid),
    .root_lcache_group_deadline (group_deadline),
    .csr_order_fence_valid      (1'b0),
    .order_csr_fence_ready      (1'b0),
    .csr_order_fence            ('0),
    .lcache_axim_ar_valid       (ar_valid),
    .axim_lcache_ar_ready       (ar_ready),
    .lcache_axim_ar             (ar),
    .axim_lcache_r_valid        (r_valid),
    .axim_lcache_r              (r),
    .lcache_axim_aw_valid       (aw_valid),
    .axim_lcache_aw_ready       (aw_ready),
    .lcache_axim_aw             (aw),
    .lcache_axim_w_valid        (w_valid),
    .axim_lcache_w_ready        (w_ready),
    .lcache_axim_w              (w),
    .axim_lcache_b_valid        (b_valid),
    .axim_lcache_b              (b)
  );

endmodule
