// ============================================================================
// utm_csr.sv
// AXI4-Lite register block
// ============================================================================

module utm_csr
  import utm_pkg::*;
  import utm_csr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [TIME_BITS-1:0] now,
    input min_t                 root_min,
    input logic                 init_done,

    // time base writes
    input  logic                 root_csr_idle,
    input  logic                 ingress_csr_idle,
    output logic                 csr_root_now_valid,
    output logic [TIME_BITS-1:0] csr_root_now,

    // configuration
    output global_cfg_t                              cfg,
    output owner_cfg_t  [OWNERS-1:0]                 owner_cfg,
    input  logic        [OWNERS-1:0][COUNT_BITS-1:0] owner_count,

    // event rings
    output logic                     csr_evq_cons_valid,
    input  logic                     evq_csr_cons_ready,
    output cons_write_t              csr_evq_cons,
    input  logic                     evq_csr_cons_refused,
    input  ring_state_t [OWNERS-1:0] evq_csr_ring,
    output logic        [OWNERS-1:0] csr_evq_ring_reset,
    input  logic        [OWNERS-1:0] evq_csr_ring_fail,

    // memory errors
    input  logic        lcache_csr_err_valid,
    input  err_report_t lcache_csr_err,
    input  logic        evq_csr_err_valid,
    input  err_report_t evq_csr_err,
    output logic        irq_error,

    // owner counters
    input logic        ingress_csr_stat_valid,
    input cmd_stat_t   ingress_csr_stat,
    input logic        evq_csr_stat_valid,
    input event_stat_t evq_csr_stat,

    // fence clear and sweep
    output logic          csr_order_fence_valid,
    input  logic          order_csr_fence_ready,
    output fence_clear_t  csr_order_fence,
    output logic          csr_sweep_start_valid,
    output sweep_ctrl_t   csr_sweep_start,
    input  sweep_status_t sweep_csr_status,

    // AXI4-Lite slave, address bits [1:0] ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXIL_ADDR_BITS-1:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        s_axil_awvalid,
    output logic                        s_axil_awready,
    input  logic [  AXIL_DATA_BITS-1:0] s_axil_wdata,
    // every write sets the whole register
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXIL_DATA_BITS/8-1:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        s_axil_wvalid,
    output logic                        s_axil_wready,
    output logic [                 1:0] s_axil_bresp,
    output logic                        s_axil_bvalid,
    input  logic                        s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXIL_ADDR_BITS-1:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        s_axil_arvalid,
    output logic                        s_axil_arready,
    output logic [  AXIL_DATA_BITS-1:0] s_axil_rdata,
    output logic [                 1:0] s_axil_rresp,
    output logic                        s_axil_rvalid,
    input  logic                        s_axil_rready
);

  localparam int unsigned DATA_BITS = AXIL_DATA_BITS;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  logic                                  enable_q;
  logic [ TIME_BITS-1:0]                 prescaler_q;
  logic [ADDR_BITS-1:12]                 leaf_base_q;
  logic [     PORTS-1:0][           3:0] wrr_weight_q;
  logic [ LEAD_BITS-1:0]                 prefetch_lead_q;
  logic [    OWNERS-1:0]                 owner_enable;
  logic [    OWNERS-1:0][           4:0] ring_log2;
  logic [    OWNERS-1:0][COUNT_BITS-1:0] quota;

  always_comb begin
    cfg.enable        = enable_q;
    cfg.prescaler     = prescaler_q;
    cfg.leaf_base     = {leaf_base_q, 12'h000};
    cfg.wrr_weight    = wrr_weight_q;
    cfg.prefetch_lead = prefetch_lead_q;
    for (int o = 0; o < OWNERS; o++) begin
      owner_enable[o] = owner_cfg[o].enable;
      ring_log2[o]    = owner_cfg[o].ring_log2;
      quota[o]        = owner_cfg[o].quota;
    end
  end

  // --------------------------------------------------------------------------
  // Write channel
  // --------------------------------------------------------------------------

  logic                              live_q;
  logic                              aw_full_q;
  logic         [AXIL_ADDR_BITS-1:2] aw_addr_q;
  logic                              w_full_q;
  logic         [     DATA_BITS-1:0] w_data_q;
  logic                              b_valid_q;
  logic         [               1:0] b_resp_q;
  logic                              cons_valid_q;
  cons_write_t                       cons_q;
  logic                              fence_valid_q;
  fence_clear_t                      fence_q;

  // the ports accept from the cycle after the unit's reset ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign s_axil_awready = live_q && !aw_full_q;
  assign s_axil_wready  = live_q && !w_full_q;
  assign s_axil_bvalid  = b_valid_q;
  assign s_axil_bresp   = b_resp_q;

  // --------------------------------------------------------------------------
  // Write decode and refusals
  // --------------------------------------------------------------------------

  target_t                  write_target;
  logic    [OWNER_BITS-1:0] write_owner;
  logic                     write_go;
  logic                     write_owner_idle;
  logic    [           4:0] write_ring_log2;
  logic    [COUNT_BITS-1:0] write_quota;
  logic    [ DATA_BITS-1:0] write_ring_events;
  logic    [ DATA_BITS-1:0] write_size_events;
  logic    [ DATA_BITS-1:0] write_index_limit;
  logic                     write_refused;
  logic                     write_forward;
  logic                     write_fence;
  logic                     write_apply;
  logic                     sweep_owner_enabled;
  logic                     sweep_refused;
  logic                     sweep_start_q;

  assign write_target = decode(aw_addr_q);
  assign write_owner  = write_target.owner;
  assign write_go     = aw_full_q && w_full_q && !b_valid_q && !cons_valid_q && !fence_valid_q;

  always_comb begin
    write_owner_idle = 1'b0;
    write_ring_log2  = '0;
    write_quota      = '0;
    for (int o = 0; o < OWNERS; o++) begin
      if (write_owner == OWNER_BITS'(o)) begin
        write_owner_idle = !owner_enable[o] && owner_count[o] == '0;
        write_ring_log2  = ring_log2[o];
        write_quota      = quota[o];
      end
    end
  end

  // SWEEP_CTRL names its owner in the data
  always_comb begin
    sweep_owner_enabled = 1'b0;
    for (int o = 0; o < OWNERS; o++) begin
      if (w_data_q[OWNER_BITS-1:0] == OWNER_BITS'(o)) begin
        sweep_owner_enabled = owner_enable[o];
      end
    end
  end

  // A start still on its way to the sweep counts as busy.
  assign sweep_refused = sweep_csr_status.busy || sweep_start_q ||
                         32'(w_data_q[OWNER_BITS-1:0]) >= OWNERS ||
                         w_data_q[8] == w_data_q[9] ||
                         (w_data_q[8] && sweep_owner_enabled);

  assign write_ring_events = DATA_BITS'(1) << write_ring_log2;
  assign write_size_events = DATA_BITS'(1) << w_data_q[4:0];
  assign write_index_limit = DATA_BITS'(2) << write_ring_log2;

  always_comb begin
    case (write_target.name)
      REG_UNMAPPED, REG_ID, REG_GEOMETRY, REG_STATUS, REG_ROOT_DL, REG_ROOT_SLOT,
      REG_SWEEP_STATUS, REG_ERR_INFO, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_ERR_COUNT,
      REG_PROD_INDEX, REG_COUNT, REG_RING_STATUS, REG_START_COUNT, REG_STOP_COUNT,
      REG_EXPIRE_COUNT, REG_ERROR_COUNT: begin
        write_refused = 1'b1;
      end
      REG_NOW: begin
        write_refused = enable_q || !root_csr_idle || !ingress_csr_idle;
      end
      REG_SWEEP_CTRL: begin
        write_refused = sweep_refused;
      end
      REG_QUOTA: begin
        write_refused = DATA_BITS'(w_data_q[COUNT_BITS-1:0]) > write_ring_events;
      end
      REG_RING_BASE_LO, REG_RING_BASE_HI, REG_PROD_ADDR_LO, REG_PROD_ADDR_HI: begin
        write_refused = !write_owner_idle;
      end
      REG_RING_SIZE: begin
        write_refused = !write_owner_idle ||
                        w_data_q[4:0] < 5'(RING_LOG_MIN) || w_data_q[4:0] > 5'(RING_LOG_MAX) ||
                        DATA_BITS'(write_quota) > write_size_events;
      end
      REG_CONS_INDEX: begin
        write_refused = w_data_q >= write_index_limit;
      end
      default: begin
        write_refused = 1'b0;
      end
    endcase
  end

  assign write_forward = write_go && !write_refused && write_target.name == REG_CONS_INDEX;
  assign write_fence = write_go && write_target.name == REG_FENCE_CLEAR;
  assign write_apply   = write_go && !write_refused &&
                         write_target.name != REG_CONS_INDEX && write_target.name != REG_FENCE_CLEAR;

  // --------------------------------------------------------------------------
  // Write handshakes and consumer-index forwarding
  // --------------------------------------------------------------------------

  logic cons_fire;
  logic fence_fire;
  logic write_done;

  assign cons_fire  = cons_valid_q && evq_csr_cons_ready;
  assign fence_fire = fence_valid_q && order_csr_fence_ready;
  assign write_done = cons_fire || fence_fire || (write_go && !write_forward && !write_fence);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q     <= 1'b0;
      w_full_q      <= 1'b0;
      b_valid_q     <= 1'b0;
      b_resp_q      <= RESP_OKAY;
      cons_valid_q  <= 1'b0;
      fence_valid_q <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_q <= 1'b1;
      end else if (write_done) begin
        aw_full_q <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_full_q <= 1'b1;
      end else if (write_done) begin
        w_full_q <= 1'b0;
      end

      if (write_forward) begin
        cons_valid_q <= 1'b1;
      end else if (cons_fire) begin
        cons_valid_q <= 1'b0;
      end

      if (write_fence) begin
        fence_valid_q <= 1'b1;
      end else if (fence_fire) begin
        fence_valid_q <= 1'b0;
      end

      if (write_done) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= (cons_fire ? evq_csr_cons_refused : !fence_fire && write_refused) ? RESP_SLVERR
                                                                                        : RESP_OKAY;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_q <= s_axil_awaddr[AXIL_ADDR_BITS-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
    end
    if (write_forward) begin
      cons_q.owner <= write_owner;
      cons_q.index <= w_data_q[RING_IDX_BITS-1:0];
    end
    if (write_fence) begin
      fence_q.block <= w_data_q[BLOCK_BITS-1:0];
    end
  end

  assign csr_evq_cons_valid    = cons_valid_q;
  assign csr_evq_cons          = cons_q;
  assign csr_order_fence_valid = fence_valid_q;
  assign csr_order_fence       = fence_q;

  // --------------------------------------------------------------------------
  // Register writes
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q        <= 1'b0;
      prescaler_q     <= TIME_BITS'(1);
      leaf_base_q     <= '0;
      wrr_weight_q    <= {PORTS{4'd1}};
      prefetch_lead_q <= LEAD_BITS'(PREFETCH_LEAD_RESET);
    end else if (write_apply) begin
      case (write_target.name)
        REG_CTRL:          enable_q <= w_data_q[0];
        REG_PRESCALE:      prescaler_q <= w_data_q;
        REG_LEAF_BASE_LO:  leaf_base_q[31:12] <= w_data_q[31:12];
        REG_LEAF_BASE_HI:  leaf_base_q[ADDR_BITS-1:32] <= w_data_q[ADDR_BITS-33:0];
        REG_WRR_WEIGHT:    wrr_weight_q <= w_data_q[4*PORTS-1:0];
        REG_PREFETCH_LEAD: prefetch_lead_q <= w_data_q[LEAD_BITS-1:0];
        default:           ;
      endcase
    end
  end

  reg_write_t register_write;

  assign register_write.name  = write_target.name;
  assign register_write.owner = write_owner;
  assign register_write.data  = w_data_q;

  utm_csr_owner u_owner (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_valid      (write_apply),
      .write            (register_write),
      .evq_csr_ring_fail(evq_csr_ring_fail),
      .owner_cfg        (owner_cfg)
  );

  // --------------------------------------------------------------------------
  // Ring restart pulse
  // --------------------------------------------------------------------------

  // The pulse leaves with the new ring registers, so the event queue zeroes
  // the indices in the same cycle as it sees the new ring. A rewrite of the
  // same value restarts the ring as well.
  logic              write_ring;
  logic [OWNERS-1:0] ring_reset_q;

  assign write_ring = write_apply && write_target.name inside {REG_RING_BASE_LO, REG_RING_BASE_HI,
                                                              REG_RING_SIZE, REG_PROD_ADDR_LO,
                                                              REG_PROD_ADDR_HI};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_reset_q <= '0;
    end else if (write_ring || ring_reset_q != '0) begin
      for (int o = 0; o < OWNERS; o++) begin
        ring_reset_q[o] <= write_ring && write_owner == OWNER_BITS'(o);
      end
    end
  end

  assign csr_evq_ring_reset = ring_reset_q;

  // --------------------------------------------------------------------------
  // Sweep control
  // --------------------------------------------------------------------------

  localparam int unsigned SWEEP_CTRL_BITS = 10;

  logic                              write_sweep;
  logic        [SWEEP_CTRL_BITS-1:0] sweep_ctrl_q;
  sweep_ctrl_t                       sweep_start_data_q;

  assign write_sweep = write_apply && write_target.name == REG_SWEEP_CTRL;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_ctrl_q  <= '0;
      sweep_start_q <= 1'b0;
    end else begin
      if (write_sweep) begin
        sweep_ctrl_q <= {w_data_q[9:8], 2'b00, w_data_q[5:0]};
      end
      if (write_sweep || sweep_start_q) begin
        sweep_start_q <= write_sweep;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_sweep) begin
      sweep_start_data_q.owner   <= w_data_q[OWNER_BITS-1:0];
      sweep_start_data_q.flush   <= w_data_q[8];
      sweep_start_data_q.rebuild <= w_data_q[9];
    end
  end

  assign csr_sweep_start_valid = sweep_start_q;
  assign csr_sweep_start       = sweep_start_data_q;

  // --------------------------------------------------------------------------
  // Error interrupt and error log
  // --------------------------------------------------------------------------

  logic                        irq_status;
  logic                        irq_enable;
  err_report_t                 error_log;
  logic        [DATA_BITS-1:0] error_count;

  utm_csr_errors u_errors (
      .clk                 (clk),
      .rst_n               (rst_n),
      .write_valid         (write_apply),
      .write               (register_write),
      .lcache_csr_err_valid(lcache_csr_err_valid),
      .lcache_csr_err      (lcache_csr_err),
      .evq_csr_err_valid   (evq_csr_err_valid),
      .evq_csr_err         (evq_csr_err),
      .irq_status          (irq_status),
      .irq_enable          (irq_enable),
      .irq_error           (irq_error),
      .error_log           (error_log),
      .error_count         (error_count)
  );

  // --------------------------------------------------------------------------
  // Time base write pulse
  // --------------------------------------------------------------------------

  // The pulse leaves with the write response, so a read of NOW issued after
  // the response already sees the new value.
  logic                 write_now;
  logic                 now_valid_q;
  logic [TIME_BITS-1:0] now_value_q;

  assign write_now = write_apply && write_target.name == REG_NOW;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_valid_q <= 1'b0;
    end else if (write_now || now_valid_q) begin
      now_valid_q <= write_now;
    end
  end

  always_ff @(posedge clk) begin
    if (write_now) begin
      now_value_q <= w_data_q[TIME_BITS-1:0];
    end
  end

  assign csr_root_now_valid = now_valid_q;
  assign csr_root_now       = now_value_q;

  // --------------------------------------------------------------------------
  // Read channel
  // --------------------------------------------------------------------------

  logic                         ar_full_q;
  logic    [AXIL_ADDR_BITS-1:2] ar_addr_q;
  logic                         r_valid_q;
  logic    [     DATA_BITS-1:0] r_data_q;
  logic    [               1:0] r_resp_q;
  target_t                      read_target;
  logic    [     DATA_BITS-1:0] read_data;

  assign s_axil_arready = live_q && !ar_full_q && !r_valid_q;
  assign s_axil_rvalid  = r_valid_q;
  assign s_axil_rdata   = r_data_q;
  assign s_axil_rresp   = r_resp_q;
  assign read_target    = decode(ar_addr_q);

  owner_cfg_t                   read_cfg;
  ring_state_t                  read_ring;
  logic        [COUNT_BITS-1:0] read_count;
  logic                         read_counter;
  logic                         read_ready;
  logic                         counter_read_valid;
  logic        [           1:0] counter_read_field;
  logic                         counter_read_done;
  logic        [ DATA_BITS-1:0] counter_read_data;

  always_comb begin
    read_cfg   = '0;
    read_ring  = '0;
    read_count = '0;
    for (int o = 0; o < OWNERS; o++) begin
      if (read_target.owner == OWNER_BITS'(o)) begin
        read_cfg   = owner_cfg[o];
        read_ring  = evq_csr_ring[o];
        read_count = owner_count[o];
      end
    end
  end

  // Counters sit in a RAM, so their reads wait for the counter pipeline.
  assign read_counter       = read_target.name inside {REG_START_COUNT, REG_STOP_COUNT,
                                                       REG_EXPIRE_COUNT, REG_ERROR_COUNT};
  assign counter_read_valid = ar_full_q && read_counter;
  assign read_ready = !read_counter || counter_read_done;

  always_comb begin
    case (read_target.name)
      REG_START_COUNT:  counter_read_field = 2'd0;
      REG_STOP_COUNT:   counter_read_field = 2'd1;
      REG_EXPIRE_COUNT: counter_read_field = 2'd2;
      default:          counter_read_field = 2'd3;
    endcase
  end

  always_comb begin
    case (read_target.name)
      REG_ID:            read_data = ID_VALUE;
      REG_GEOMETRY: begin
        read_data = {8'(CACHE_BLOCKS), 8'(OWNERS), 4'(PORTS), 4'(LEVELS), 8'(D)};
      end
      REG_CTRL:          read_data = DATA_BITS'(enable_q);
      REG_STATUS:        read_data = DATA_BITS'(init_done);
      REG_PRESCALE:      read_data = prescaler_q;
      REG_NOW:           read_data = now;
      REG_ROOT_DL:       read_data = root_min.deadline;
      REG_ROOT_SLOT: begin
        read_data = {root_min.valid, 11'h000, HSLOT_BITS'(root_min.slot)};
      end
      REG_LEAF_BASE_LO:  read_data = {leaf_base_q[31:12], 12'h000};
      REG_LEAF_BASE_HI:  read_data = DATA_BITS'(leaf_base_q[ADDR_BITS-1:32]);
      REG_WRR_WEIGHT:    read_data = DATA_BITS'(wrr_weight_q);
      REG_PREFETCH_LEAD: read_data = DATA_BITS'(prefetch_lead_q);
      REG_SWEEP_CTRL:    read_data = DATA_BITS'(sweep_ctrl_q);
      REG_SWEEP_STATUS: begin
        read_data = {sweep_csr_status.fenced, 7'h00, sweep_csr_status.busy || sweep_start_q};
      end
      REG_IRQ_STATUS:    read_data = DATA_BITS'(irq_status);
      REG_IRQ_ENABLE:    read_data = DATA_BITS'(irq_enable);
      REG_ERR_INFO: begin
        read_data = {
          irq_status, 14'h0000, error_log.owner_known, 2'b00, error_log.owner, 4'h0, error_log.kind
        };
      end
      REG_ERR_ADDR_LO:   read_data = error_log.addr[31:0];
      REG_ERR_ADDR_HI:   read_data = DATA_BITS'(error_log.addr[ADDR_BITS-1:32]);
      REG_ERR_COUNT:     read_data = error_count;
      REG_OWNER_CTRL:    read_data = {16'h0000, read_cfg.port_mask, 7'h00, read_cfg.enable};
      REG_QUOTA:         read_data = DATA_BITS'(read_cfg.quota);
      REG_RING_BASE_LO:  read_data = read_cfg.ring_base[31:0];
      REG_RING_BASE_HI:  read_data = DATA_BITS'(read_cfg.ring_base[ADDR_BITS-1:32]);
      REG_RING_SIZE:     read_data = DATA_BITS'(read_cfg.ring_log2);
      REG_PROD_ADDR_LO:  read_data = read_cfg.prod_addr[31:0];
      REG_PROD_ADDR_HI:  read_data = DATA_BITS'(read_cfg.prod_addr[ADDR_BITS-1:32]);
      REG_MODERATION:    read_data = {read_cfg.mod_ticks, 8'h00, read_cfg.mod_count};
      REG_PROD_INDEX:    read_data = DATA_BITS'(read_ring.prod);
      REG_CONS_INDEX:    read_data = DATA_BITS'(read_ring.cons);
      REG_COUNT:         read_data = DATA_BITS'(read_count);
      REG_RING_STATUS:   read_data = DATA_BITS'(read_ring.failed);
      REG_START_COUNT, REG_STOP_COUNT, REG_EXPIRE_COUNT, REG_ERROR_COUNT: begin
        read_data = counter_read_data;
      end
      default:           read_data = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_resp_q  <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full_q <= 1'b1;
      end else if (ar_full_q && read_ready) begin
        ar_full_q <= 1'b0;
      end

      if (ar_full_q && read_ready) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= read_target.name == REG_UNMAPPED ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr_q <= s_axil_araddr[AXIL_ADDR_BITS-1:2];
    end
    if (ar_full_q && read_ready) begin
      r_data_q <= read_data;
    end
  end

  // --------------------------------------------------------------------------
  // Owner counters
  // --------------------------------------------------------------------------

  utm_csr_counters u_counters (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ingress_csr_stat_valid(ingress_csr_stat_valid),
      .ingress_csr_stat      (ingress_csr_stat),
      .evq_csr_stat_valid    (evq_csr_stat_valid),
      .evq_csr_stat          (evq_csr_stat),
      .read_valid            (counter_read_valid),
      .read_owner            (read_target.owner),
      .read_field            (counter_read_field),
      .read_done             (counter_read_done),
      .read_data             (counter_read_data)
  );

endmodule
