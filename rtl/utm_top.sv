// ============================================================================
// utm_top.sv
// Timer manager top level
// ============================================================================

module utm_top
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // --------------------------------------------------------------------------
    // Command and response streams
    // --------------------------------------------------------------------------

    input  logic [PORTS-1:0]        s_cmd_tvalid,
    output logic [PORTS-1:0]        s_cmd_tready,
    input  logic [PORTS-1:0][127:0] s_cmd_tdata,
    output logic [PORTS-1:0]        m_rsp_tvalid,
    input  logic [PORTS-1:0]        m_rsp_tready,
    output logic [PORTS-1:0][ 63:0] m_rsp_tdata,

    // --------------------------------------------------------------------------
    // AXI4 memory master
    // --------------------------------------------------------------------------

    output logic [  AXI_ID_BITS-1:0] m_axi_awid,
    output logic [    ADDR_BITS-1:0] m_axi_awaddr,
    output logic [              7:0] m_axi_awlen,
    output logic [              2:0] m_axi_awsize,
    output logic [              1:0] m_axi_awburst,
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic [AXI_DATA_BITS-1:0] m_axi_wdata,
    output logic [AXI_STRB_BITS-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    input  logic [  AXI_ID_BITS-1:0] m_axi_bid,
    input  logic [              1:0] m_axi_bresp,
    input  logic                     m_axi_bvalid,
    output logic                     m_axi_bready,
    output logic [  AXI_ID_BITS-1:0] m_axi_arid,
    output logic [    ADDR_BITS-1:0] m_axi_araddr,
    output logic [              7:0] m_axi_arlen,
    output logic [              2:0] m_axi_arsize,
    output logic [              1:0] m_axi_arburst,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [  AXI_ID_BITS-1:0] m_axi_rid,
    input  logic [AXI_DATA_BITS-1:0] m_axi_rdata,
    input  logic [              1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,

    // --------------------------------------------------------------------------
    // AXI4-Lite register slave
    // --------------------------------------------------------------------------

    input  logic [  AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    input  logic                        s_axil_awvalid,
    output logic                        s_axil_awready,
    input  logic [  AXIL_DATA_BITS-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_BITS/8-1:0] s_axil_wstrb,
    input  logic                        s_axil_wvalid,
    output logic                        s_axil_wready,
    output logic [                 1:0] s_axil_bresp,
    output logic                        s_axil_bvalid,
    input  logic                        s_axil_bready,
    input  logic [  AXIL_ADDR_BITS-1:0] s_axil_araddr,
    input  logic                        s_axil_arvalid,
    output logic                        s_axil_arready,
    output logic [  AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [                 1:0] s_axil_rresp,
    output logic                        s_axil_rvalid,
    input  logic                        s_axil_rready,

    // --------------------------------------------------------------------------
    // Interrupts
    // --------------------------------------------------------------------------

    output logic [OWNERS-1:0] irq_event,
    output logic              irq_error
);

  // --------------------------------------------------------------------------
  // Geometry checks
  // --------------------------------------------------------------------------

  if (!(D inside {4, 8, 16, 32, 64})) begin : g_bad_d
    $error("D must be a power of two from 4 to 64");
  end
  if (LEVELS < 2 || LEVELS > 4) begin : g_bad_levels
    $error("LEVELS must be 2 to 4");
  end
  if (BLOCKS > 65536) begin : g_bad_size
    $error("on-chip levels are limited to 65,536 entries");
  end
  if (PORTS < 1 || PORTS > 8) begin : g_bad_ports
    $error("PORTS must be 1 to 8");
  end
  if (OWNERS < 1 || OWNERS > 64) begin : g_bad_owners
    $error("OWNERS must be 1 to 64");
  end
  if (CACHE_BLOCKS < 4 || CACHE_BLOCKS > 64 || CACHE_BLOCKS % 4 != 0) begin : g_bad_cache
    $error("CACHE_BLOCKS must be a multiple of 4 from 4 to 64");
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  logic rst_sync_n;

  utm_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // --------------------------------------------------------------------------
  // Nets between units
  // --------------------------------------------------------------------------

  // time base
  logic           [    TIME_BITS-1:0]                 root_all_now;
  logic                                               root_all_tick;

  // registers
  global_cfg_t                                        csr_all_cfg;
  owner_cfg_t     [       OWNERS-1:0]                 csr_all_owner_cfg;
  logic                                               csr_evq_cons_valid;
  cons_write_t                                        csr_evq_cons;
  logic                                               evq_csr_cons_ready;
  logic                                               evq_csr_cons_refused;
  ring_state_t    [       OWNERS-1:0]                 evq_csr_ring;
  logic           [       OWNERS-1:0]                 csr_evq_ring_reset;
  logic           [       OWNERS-1:0][COUNT_BITS-1:0] ingress_csr_count;
  logic                                               all_csr_init_done;
  min_t                                               root_csr_min;
  logic                                               root_csr_idle;
  logic                                               csr_root_now_valid;
  logic           [    TIME_BITS-1:0]                 csr_root_now;

  // errors, fences and counters
  logic                                               lcache_csr_err_valid;
  err_report_t                                        lcache_csr_err;
  logic                                               evq_csr_err_valid;
  err_report_t                                        evq_csr_err;
  logic           [       OWNERS-1:0]                 evq_csr_ring_fail;
  logic                                               lcache_alloc_fence_valid;
  fence_notice_t                                      lcache_alloc_fence;
  logic                                               csr_order_fence_valid;
  logic                                               order_csr_fence_ready;
  fence_clear_t                                       csr_order_fence;
  logic                                               ingress_csr_stat_valid;
  cmd_stat_t                                          ingress_csr_stat;
  logic                                               evq_csr_stat_valid;
  event_stat_t                                        evq_csr_stat;
  logic                                               ingress_csr_idle;

  // sweep
  logic                                               csr_sweep_start_valid;
  sweep_ctrl_t                                        csr_sweep_start;
  sweep_status_t                                      sweep_csr_status;
  logic           [       OWNERS-1:0]                 ingress_sweep_busy;
  logic                                               sweep_alloc_rd_valid;
  logic                                               alloc_sweep_rd_ready;
  logic           [ROW_BITS_LEAF-1:0]                 sweep_alloc_rd_row;
  logic                                               alloc_sweep_rd_valid;
  logic           [            D-1:0]                 alloc_sweep_rd_used;
  logic                                               sweep_order_op_valid;
  logic                                               order_sweep_op_ready;
  sweep_op_t                                          sweep_order_op;
  logic                                               order_sweep_done_valid;
  sweep_done_t                                        order_sweep_done;
  logic                                               sweep_ingress_release_valid;
  quota_release_t                                     sweep_ingress_release;
  logic                                               sweep_evq_flush_valid;
  logic                                               evq_sweep_flush_ready;
  logic           [   OWNER_BITS-1:0]                 sweep_evq_flush;
  logic                                               evq_sweep_flush_done;

  // initialization
  logic           [       LEVELS-2:0]                 level_init_done;
  logic                                               lcache_init_done;
  logic                                               alloc_init_done;

  // command path
  logic                                               ingress_order_cmd_valid;
  logic                                               order_ingress_cmd_ready;
  win_cmd_t                                           ingress_order_cmd;
  logic                                               order_ingress_cpl_valid;
  completion_t                                        order_ingress_cpl;
  logic                                               ingress_root_gate_valid;
  logic           [    TIME_BITS-1:0]                 ingress_root_gate_deadline;
  logic                                               root_ingress_gate_ready;
  logic           [    GATE_BITS-1:0]                 root_ingress_gate_id;
  logic                                               evq_ingress_release_valid;
  quota_release_t                                     evq_ingress_release;

  // expiry
  logic                                               root_order_expire_valid;
  logic                                               order_root_expire_ready;
  expire_req_t                                        root_order_expire;
  logic                                               order_root_retire_valid;
  gate_retire_t                                       order_root_retire;

  // allocator
  logic                                               alloc_order_stash_valid;
  stash_slot_t                                        alloc_order_stash;
  logic                                               order_alloc_stash_take;
  logic                                               alloc_order_full;
  logic                                               alloc_order_harvest_valid;
  logic                                               order_alloc_harvest_ready;
  harvest_req_t                                       alloc_order_harvest;
  logic                                               lcache_alloc_harvest_valid;
  harvest_rsp_t                                       lcache_alloc_harvest;
  logic                                               lcache_alloc_count_valid;
  count_delta_t                                       lcache_alloc_count;
  logic                                               lcache_alloc_line_valid;
  line_notice_t                                       lcache_alloc_line;

  // leaf operations
  logic                                               order_lcache_op_valid;
  logic                                               lcache_order_op_ready;
  leaf_op_t                                           order_lcache_op;
  logic                                               lcache_order_result_valid;
  leaf_result_t                                       lcache_order_result;
  logic                                               lcache_order_fill_valid;
  fill_notice_t                                       lcache_order_fill;

  // prefetch
  logic                                               root_lcache_prefetch_valid;
  logic                                               lcache_root_prefetch_ready;
  logic           [   BLOCK_BITS-1:0]                 root_lcache_prefetch_block;
  logic           [    TIME_BITS-1:0]                 root_lcache_prefetch_deadline;
  logic                                               root_lcache_group_valid;
  logic           [    TIME_BITS-1:0]                 root_lcache_group_deadline;
  logic           [       LEVELS-2:0]                 root_level_rd_valid;
  logic           [       LEVELS-2:0][BLOCK_BITS-1:0] root_level_rd_row;
  logic           [       LEVELS-2:0]                 level_root_rd_ready;
  logic           [       LEVELS-2:0]                 level_root_rd_valid;
  min_t           [       LEVELS-2:0][         D-1:0] level_root_rd_data;

  // heap updates: index l carries updates into level l, index LEVELS-1 comes
  // from lcache and index 0 goes to the root
  logic           [       LEVELS-1:0]                 upd_valid;
  update_t        [       LEVELS-1:0]                 upd;

  // events
  logic                                               lcache_evq_event_valid;
  logic                                               evq_lcache_event_ready;
  event_t                                             lcache_evq_event;
  logic                                               evq_lcache_room;

  // memory master clients
  logic                                               lcache_axim_ar_valid;
  logic                                               axim_lcache_ar_ready;
  axi_addr_t                                          lcache_axim_ar;
  logic                                               axim_lcache_r_valid;
  axi_rbeat_t                                         axim_lcache_r;
  logic                                               lcache_axim_aw_valid;
  logic                                               axim_lcache_aw_ready;
  axi_addr_t                                          lcache_axim_aw;
  logic                                               lcache_axim_w_valid;
  logic                                               axim_lcache_w_ready;
  axi_wbeat_t                                         lcache_axim_w;
  logic                                               axim_lcache_b_valid;
  axi_bresp_t                                         axim_lcache_b;
  logic                                               evq_axim_aw_valid;
  logic                                               axim_evq_aw_ready;
  axi_addr_t                                          evq_axim_aw;
  logic                                               evq_axim_w_valid;
  logic                                               axim_evq_w_ready;
  axi_wbeat_t                                         evq_axim_w;
  logic                                               axim_evq_b_valid;
  axi_bresp_t                                         axim_evq_b;

  // --------------------------------------------------------------------------
  // Ingress
  // --------------------------------------------------------------------------

  utm_ingress u_ingress (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .now                        (root_all_now),
      .cfg                        (csr_all_cfg),
      .owner_cfg                  (csr_all_owner_cfg),
      .init_done                  (all_csr_init_done),
      .s_cmd_tvalid               (s_cmd_tvalid),
      .s_cmd_tready               (s_cmd_tready),
      .s_cmd_tdata                (s_cmd_tdata),
      .m_rsp_tvalid               (m_rsp_tvalid),
      .m_rsp_tready               (m_rsp_tready),
      .m_rsp_tdata                (m_rsp_tdata),
      .ingress_order_cmd_valid    (ingress_order_cmd_valid),
      .order_ingress_cmd_ready    (order_ingress_cmd_ready),
      .ingress_order_cmd          (ingress_order_cmd),
      .order_ingress_cpl_valid    (order_ingress_cpl_valid),
      .order_ingress_cpl          (order_ingress_cpl),
      .ingress_root_gate_valid    (ingress_root_gate_valid),
      .ingress_root_gate_deadline (ingress_root_gate_deadline),
      .root_ingress_gate_ready    (root_ingress_gate_ready),
      .root_ingress_gate_id       (root_ingress_gate_id),
      .evq_ingress_release_valid  (evq_ingress_release_valid),
      .evq_ingress_release        (evq_ingress_release),
      .sweep_ingress_release_valid(sweep_ingress_release_valid),
      .sweep_ingress_release      (sweep_ingress_release),
      .ingress_csr_count          (ingress_csr_count),
      .ingress_csr_idle           (ingress_csr_idle),
      .ingress_sweep_busy         (ingress_sweep_busy),
      .ingress_csr_stat_valid     (ingress_csr_stat_valid),
      .ingress_csr_stat           (ingress_csr_stat)
  );

  // --------------------------------------------------------------------------
  // Ordering window
  // --------------------------------------------------------------------------

  utm_order u_order (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .ingress_order_cmd_valid  (ingress_order_cmd_valid),
      .order_ingress_cmd_ready  (order_ingress_cmd_ready),
      .ingress_order_cmd        (ingress_order_cmd),
      .order_ingress_cpl_valid  (order_ingress_cpl_valid),
      .order_ingress_cpl        (order_ingress_cpl),
      .root_order_expire_valid  (root_order_expire_valid),
      .order_root_expire_ready  (order_root_expire_ready),
      .root_order_expire        (root_order_expire),
      .order_root_retire_valid  (order_root_retire_valid),
      .order_root_retire        (order_root_retire),
      .alloc_order_stash_valid  (alloc_order_stash_valid),
      .alloc_order_stash        (alloc_order_stash),
      .order_alloc_stash_take   (order_alloc_stash_take),
      .alloc_order_full         (alloc_order_full),
      .alloc_order_harvest_valid(alloc_order_harvest_valid),
      .order_alloc_harvest_ready(order_alloc_harvest_ready),
      .alloc_order_harvest      (alloc_order_harvest),
      .order_lcache_op_valid    (order_lcache_op_valid),
      .lcache_order_op_ready    (lcache_order_op_ready),
      .order_lcache_op          (order_lcache_op),
      .lcache_order_result_valid(lcache_order_result_valid),
      .lcache_order_result      (lcache_order_result),
      .lcache_order_fill_valid  (lcache_order_fill_valid),
      .lcache_order_fill        (lcache_order_fill),
      .csr_order_fence_valid    (csr_order_fence_valid),
      .order_csr_fence_ready    (order_csr_fence_ready),
      .csr_order_fence          (csr_order_fence),
      .sweep_order_op_valid     (sweep_order_op_valid),
      .order_sweep_op_ready     (order_sweep_op_ready),
      .sweep_order_op           (sweep_order_op),
      .order_sweep_done_valid   (order_sweep_done_valid),
      .order_sweep_done         (order_sweep_done)
  );

  // --------------------------------------------------------------------------
  // Allocator
  // --------------------------------------------------------------------------

  utm_alloc u_alloc (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .enable                    (csr_all_cfg.enable),
      .init_done                 (alloc_init_done),
      .alloc_order_stash_valid   (alloc_order_stash_valid),
      .alloc_order_stash         (alloc_order_stash),
      .order_alloc_stash_take    (order_alloc_stash_take),
      .alloc_order_full          (alloc_order_full),
      .alloc_order_harvest_valid (alloc_order_harvest_valid),
      .order_alloc_harvest_ready (order_alloc_harvest_ready),
      .alloc_order_harvest       (alloc_order_harvest),
      .lcache_alloc_harvest_valid(lcache_alloc_harvest_valid),
      .lcache_alloc_harvest      (lcache_alloc_harvest),
      .lcache_alloc_count_valid  (lcache_alloc_count_valid),
      .lcache_alloc_count        (lcache_alloc_count),
      .lcache_alloc_line_valid   (lcache_alloc_line_valid),
      .lcache_alloc_line         (lcache_alloc_line),
      .lcache_alloc_fence_valid  (lcache_alloc_fence_valid),
      .lcache_alloc_fence        (lcache_alloc_fence),
      .sweep_alloc_rd_valid      (sweep_alloc_rd_valid),
      .alloc_sweep_rd_ready      (alloc_sweep_rd_ready),
      .sweep_alloc_rd_row        (sweep_alloc_rd_row),
      .alloc_sweep_rd_valid      (alloc_sweep_rd_valid),
      .alloc_sweep_rd_used       (alloc_sweep_rd_used)
  );

  // --------------------------------------------------------------------------
  // Leaf cache
  // --------------------------------------------------------------------------

  utm_lcache u_lcache (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .now                          (root_all_now),
      .cfg                          (csr_all_cfg),
      .init_done                    (lcache_init_done),
      .order_lcache_op_valid        (order_lcache_op_valid),
      .lcache_order_op_ready        (lcache_order_op_ready),
      .order_lcache_op              (order_lcache_op),
      .lcache_order_result_valid    (lcache_order_result_valid),
      .lcache_order_result          (lcache_order_result),
      .lcache_order_fill_valid      (lcache_order_fill_valid),
      .lcache_order_fill            (lcache_order_fill),
      .lcache_level_upd_valid       (upd_valid[LEVELS-1]),
      .lcache_level_upd             (upd[LEVELS-1]),
      .lcache_alloc_harvest_valid   (lcache_alloc_harvest_valid),
      .lcache_alloc_harvest         (lcache_alloc_harvest),
      .lcache_alloc_count_valid     (lcache_alloc_count_valid),
      .lcache_alloc_count           (lcache_alloc_count),
      .lcache_alloc_line_valid      (lcache_alloc_line_valid),
      .lcache_alloc_line            (lcache_alloc_line),
      .lcache_alloc_fence_valid     (lcache_alloc_fence_valid),
      .lcache_alloc_fence           (lcache_alloc_fence),
      .lcache_csr_err_valid         (lcache_csr_err_valid),
      .lcache_csr_err               (lcache_csr_err),
      .lcache_evq_event_valid       (lcache_evq_event_valid),
      .evq_lcache_event_ready       (evq_lcache_event_ready),
      .lcache_evq_event             (lcache_evq_event),
      .evq_lcache_room              (evq_lcache_room),
      .root_lcache_prefetch_valid   (root_lcache_prefetch_valid),
      .lcache_root_prefetch_ready   (lcache_root_prefetch_ready),
      .root_lcache_prefetch_block   (root_lcache_prefetch_block),
      .root_lcache_prefetch_deadline(root_lcache_prefetch_deadline),
      .root_lcache_group_valid      (root_lcache_group_valid),
      .root_lcache_group_deadline   (root_lcache_group_deadline),
      .csr_order_fence_valid        (csr_order_fence_valid),
      .order_csr_fence_ready        (order_csr_fence_ready),
      .csr_order_fence              (csr_order_fence),
      .lcache_axim_ar_valid         (lcache_axim_ar_valid),
      .axim_lcache_ar_ready         (axim_lcache_ar_ready),
      .lcache_axim_ar               (lcache_axim_ar),
      .axim_lcache_r_valid          (axim_lcache_r_valid),
      .axim_lcache_r                (axim_lcache_r),
      .lcache_axim_aw_valid         (lcache_axim_aw_valid),
      .axim_lcache_aw_ready         (axim_lcache_aw_ready),
      .lcache_axim_aw               (lcache_axim_aw),
      .lcache_axim_w_valid          (lcache_axim_w_valid),
      .axim_lcache_w_ready          (axim_lcache_w_ready),
      .lcache_axim_w                (lcache_axim_w),
      .axim_lcache_b_valid          (axim_lcache_b_valid),
      .axim_lcache_b                (axim_lcache_b)
  );

  // --------------------------------------------------------------------------
  // On-chip levels, level 1 nearest the root
  // --------------------------------------------------------------------------

  for (genvar l = 1; l < LEVELS; l++) begin : g_level
    utm_level #(
        .LEVEL(l)
    ) u_level (
        .clk             (clk),
        .rst_n           (rst_sync_n),
        .now             (root_all_now),
        .init_done       (level_init_done[l-1]),
        .child_upd_valid (upd_valid[l]),
        .child_upd       (upd[l]),
        .parent_upd_valid(upd_valid[l-1]),
        .parent_upd      (upd[l-1]),
        .root_rd_valid   (root_level_rd_valid[l-1]),
        .root_rd_row     (root_level_rd_row[l-1]),
        .root_rd_ready   (level_root_rd_ready[l-1]),
        .root_rd_ack     (level_root_rd_valid[l-1]),
        .root_rd_data    (level_root_rd_data[l-1])
    );
  end

  // --------------------------------------------------------------------------
  // Root and time base
  // --------------------------------------------------------------------------

  utm_root u_root (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .cfg                          (csr_all_cfg),
      .now                          (root_all_now),
      .tick                         (root_all_tick),
      .root_min                     (root_csr_min),
      .csr_root_now_valid           (csr_root_now_valid),
      .csr_root_now                 (csr_root_now),
      .root_csr_idle                (root_csr_idle),
      .level_root_upd_valid         (upd_valid[0]),
      .level_root_upd               (upd[0]),
      .lcache_root_upd_valid        (upd_valid[LEVELS-1]),
      .lcache_root_upd              (upd[LEVELS-1]),
      .ingress_root_gate_valid      (ingress_root_gate_valid),
      .ingress_root_gate_deadline   (ingress_root_gate_deadline),
      .root_ingress_gate_ready      (root_ingress_gate_ready),
      .root_ingress_gate_id         (root_ingress_gate_id),
      .order_root_retire_valid      (order_root_retire_valid),
      .order_root_retire            (order_root_retire),
      .root_order_expire_valid      (root_order_expire_valid),
      .order_root_expire_ready      (order_root_expire_ready),
      .root_order_expire            (root_order_expire),
      .root_lcache_prefetch_valid   (root_lcache_prefetch_valid),
      .lcache_root_prefetch_ready   (lcache_root_prefetch_ready),
      .root_lcache_prefetch_block   (root_lcache_prefetch_block),
      .root_lcache_prefetch_deadline(root_lcache_prefetch_deadline),
      .root_lcache_group_valid      (root_lcache_group_valid),
      .root_lcache_group_deadline   (root_lcache_group_deadline),
      .root_level_rd_valid          (root_level_rd_valid),
      .root_level_rd_row            (root_level_rd_row),
      .level_root_rd_ready          (level_root_rd_ready),
      .level_root_rd_valid          (level_root_rd_valid),
      .level_root_rd_data           (level_root_rd_data)
  );

  // --------------------------------------------------------------------------
  // Event rings
  // --------------------------------------------------------------------------

  utm_evq u_evq (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .now                      (root_all_now),
      .tick                     (root_all_tick),
      .owner_cfg                (csr_all_owner_cfg),
      .csr_evq_ring_reset       (csr_evq_ring_reset),
      .lcache_evq_event_valid   (lcache_evq_event_valid),
      .evq_lcache_event_ready   (evq_lcache_event_ready),
      .lcache_evq_event         (lcache_evq_event),
      .evq_lcache_room          (evq_lcache_room),
      .csr_evq_cons_valid       (csr_evq_cons_valid),
      .evq_csr_cons_ready       (evq_csr_cons_ready),
      .csr_evq_cons             (csr_evq_cons),
      .evq_csr_cons_refused     (evq_csr_cons_refused),
      .evq_csr_ring             (evq_csr_ring),
      .evq_ingress_release_valid(evq_ingress_release_valid),
      .evq_ingress_release      (evq_ingress_release),
      .evq_csr_err_valid        (evq_csr_err_valid),
      .evq_csr_err              (evq_csr_err),
      .evq_csr_ring_fail        (evq_csr_ring_fail),
      .evq_csr_stat_valid       (evq_csr_stat_valid),
      .evq_csr_stat             (evq_csr_stat),
      .sweep_evq_flush_valid    (sweep_evq_flush_valid),
      .evq_sweep_flush_ready    (evq_sweep_flush_ready),
      .sweep_evq_flush          (sweep_evq_flush),
      .evq_sweep_flush_done     (evq_sweep_flush_done),
      .evq_axim_aw_valid        (evq_axim_aw_valid),
      .axim_evq_aw_ready        (axim_evq_aw_ready),
      .evq_axim_aw              (evq_axim_aw),
      .evq_axim_w_valid         (evq_axim_w_valid),
      .axim_evq_w_ready         (axim_evq_w_ready),
      .evq_axim_w               (evq_axim_w),
      .axim_evq_b_valid         (axim_evq_b_valid),
      .axim_evq_b               (axim_evq_b),
      .irq_event                (irq_event)
  );

  // --------------------------------------------------------------------------
  // Memory master
  // --------------------------------------------------------------------------

  utm_axim u_axim (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .lcache_axim_ar_valid(lcache_axim_ar_valid),
      .axim_lcache_ar_ready(axim_lcache_ar_ready),
      .lcache_axim_ar      (lcache_axim_ar),
      .axim_lcache_r_valid (axim_lcache_r_valid),
      .axim_lcache_r       (axim_lcache_r),
      .lcache_axim_aw_valid(lcache_axim_aw_valid),
      .axim_lcache_aw_ready(axim_lcache_aw_ready),
      .lcache_axim_aw      (lcache_axim_aw),
      .lcache_axim_w_valid (lcache_axim_w_valid),
      .axim_lcache_w_ready (axim_lcache_w_ready),
      .lcache_axim_w       (lcache_axim_w),
      .axim_lcache_b_valid (axim_lcache_b_valid),
      .axim_lcache_b       (axim_lcache_b),
      .evq_axim_aw_valid   (evq_axim_aw_valid),
      .axim_evq_aw_ready   (axim_evq_aw_ready),
      .evq_axim_aw         (evq_axim_aw),
      .evq_axim_w_valid    (evq_axim_w_valid),
      .axim_evq_w_ready    (axim_evq_w_ready),
      .evq_axim_w          (evq_axim_w),
      .axim_evq_b_valid    (axim_evq_b_valid),
      .axim_evq_b          (axim_evq_b),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready)
  );

  // --------------------------------------------------------------------------
  // Owner flush and rebuild
  // --------------------------------------------------------------------------

  utm_sweep u_sweep (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .csr_sweep_start_valid      (csr_sweep_start_valid),
      .csr_sweep_start            (csr_sweep_start),
      .sweep_csr_status           (sweep_csr_status),
      .ingress_sweep_busy         (ingress_sweep_busy),
      .ingress_csr_count          (ingress_csr_count),
      .sweep_alloc_rd_valid       (sweep_alloc_rd_valid),
      .alloc_sweep_rd_ready       (alloc_sweep_rd_ready),
      .sweep_alloc_rd_row         (sweep_alloc_rd_row),
      .alloc_sweep_rd_valid       (alloc_sweep_rd_valid),
      .alloc_sweep_rd_used        (alloc_sweep_rd_used),
      .sweep_order_op_valid       (sweep_order_op_valid),
      .order_sweep_op_ready       (order_sweep_op_ready),
      .sweep_order_op             (sweep_order_op),
      .order_sweep_done_valid     (order_sweep_done_valid),
      .order_sweep_done           (order_sweep_done),
      .sweep_ingress_release_valid(sweep_ingress_release_valid),
      .sweep_ingress_release      (sweep_ingress_release),
      .sweep_evq_flush_valid      (sweep_evq_flush_valid),
      .evq_sweep_flush_ready      (evq_sweep_flush_ready),
      .sweep_evq_flush            (sweep_evq_flush),
      .evq_sweep_flush_done       (evq_sweep_flush_done)
  );

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  assign all_csr_init_done = (&level_init_done) & lcache_init_done & alloc_init_done;

  utm_csr u_csr (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .now                   (root_all_now),
      .root_min              (root_csr_min),
      .init_done             (all_csr_init_done),
      .root_csr_idle         (root_csr_idle),
      .ingress_csr_idle      (ingress_csr_idle),
      .csr_root_now_valid    (csr_root_now_valid),
      .csr_root_now          (csr_root_now),
      .cfg                   (csr_all_cfg),
      .owner_cfg             (csr_all_owner_cfg),
      .owner_count           (ingress_csr_count),
      .csr_evq_cons_valid    (csr_evq_cons_valid),
      .evq_csr_cons_ready    (evq_csr_cons_ready),
      .csr_evq_cons          (csr_evq_cons),
      .evq_csr_cons_refused  (evq_csr_cons_refused),
      .evq_csr_ring          (evq_csr_ring),
      .csr_evq_ring_reset    (csr_evq_ring_reset),
      .evq_csr_ring_fail     (evq_csr_ring_fail),
      .lcache_csr_err_valid  (lcache_csr_err_valid),
      .lcache_csr_err        (lcache_csr_err),
      .evq_csr_err_valid     (evq_csr_err_valid),
      .evq_csr_err           (evq_csr_err),
      .ingress_csr_stat_valid(ingress_csr_stat_valid),
      .ingress_csr_stat      (ingress_csr_stat),
      .evq_csr_stat_valid    (evq_csr_stat_valid),
      .evq_csr_stat          (evq_csr_stat),
      .csr_order_fence_valid (csr_order_fence_valid),
      .order_csr_fence_ready (order_csr_fence_ready),
      .csr_order_fence       (csr_order_fence),
      .csr_sweep_start_valid (csr_sweep_start_valid),
      .csr_sweep_start       (csr_sweep_start),
      .sweep_csr_status      (sweep_csr_status),
      .irq_error             (irq_error),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready)
  );

endmodule
