// ============================================================================
// utm_csr.sv
// AXI4-Lite register block
// ============================================================================

module utm_csr
  import utm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [TIME_BITS-1:0] now,
    input min_t                 root_min,
    input logic                 init_done,

    // time base writes
    input  logic                 root_csr_idle,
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
    output logic                     irq_error,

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

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  localparam logic [31:0] ID_VALUE = 32'h544D_5531;
  localparam int unsigned DATA_BITS = AXIL_DATA_BITS;

  typedef enum logic [4:0] {
    REG_UNMAPPED,
    REG_ID,
    REG_GEOMETRY,
    REG_CTRL,
    REG_STATUS,
    REG_PRESCALE,
    REG_NOW,
    REG_ROOT_DL,
    REG_ROOT_SLOT,
    REG_LEAF_BASE_LO,
    REG_LEAF_BASE_HI,
    REG_WRR_WEIGHT,
    REG_LATER_RW,
    REG_LATER_RO,
    REG_OWNER_CTRL,
    REG_QUOTA,
    REG_RING_BASE_LO,
    REG_RING_BASE_HI,
    REG_RING_SIZE,
    REG_PROD_ADDR_LO,
    REG_PROD_ADDR_HI,
    REG_MODERATION,
    REG_PROD_INDEX,
    REG_CONS_INDEX,
    REG_COUNT,
    REG_RING_STATUS
  } reg_e;

  typedef struct packed {
    reg_e                  name;
    logic [OWNER_BITS-1:0] owner;
  } target_t;

  // Sweep, fence clear, interrupt and error log registers answer as
  // REG_LATER_RW or REG_LATER_RO until their features exist.
  function automatic target_t decode(logic [AXIL_ADDR_BITS-1:2] addr);
    target_t target;
    target.name  = REG_UNMAPPED;
    target.owner = addr[6+:OWNER_BITS];
    if (addr[15:12] == 4'h0) begin
      case (addr[11:2])
        10'h000: target.name = REG_ID;
        10'h001: target.name = REG_GEOMETRY;
        10'h002: target.name = REG_CTRL;
        10'h003: target.name = REG_STATUS;
        10'h004: target.name = REG_PRESCALE;
        10'h005: target.name = REG_NOW;
        10'h006: target.name = REG_ROOT_DL;
        10'h007: target.name = REG_ROOT_SLOT;
        10'h008: target.name = REG_LEAF_BASE_LO;
        10'h009: target.name = REG_LEAF_BASE_HI;
        10'h00A: target.name = REG_WRR_WEIGHT;
        10'h00C: target.name = REG_LATER_RW;  // FENCE_CLEAR
        10'h00D: target.name = REG_LATER_RW;  // SWEEP_CTRL
        10'h00E: target.name = REG_LATER_RO;  // SWEEP_STATUS
        10'h010: target.name = REG_LATER_RW;  // IRQ_STATUS
        10'h011: target.name = REG_LATER_RW;  // IRQ_ENABLE
        10'h014: target.name = REG_LATER_RO;  // ERR_INFO
        10'h015: target.name = REG_LATER_RO;  // ERR_ADDR_LO
        10'h016: target.name = REG_LATER_RO;  // ERR_ADDR_HI
        10'h017: target.name = REG_LATER_RO;  // ERR_COUNT
        default: target.name = REG_UNMAPPED;
      endcase
    end else if (addr[15:12] == 4'h1 && 32'(addr[11:6]) < OWNERS) begin
      case (addr[5:2])
        4'h0:    target.name = REG_OWNER_CTRL;
        4'h1:    target.name = REG_QUOTA;
        4'h2:    target.name = REG_RING_BASE_LO;
        4'h3:    target.name = REG_RING_BASE_HI;
        4'h4:    target.name = REG_RING_SIZE;
        4'h5:    target.name = REG_PROD_ADDR_LO;
        4'h6:    target.name = REG_PROD_ADDR_HI;
        4'h7:    target.name = REG_MODERATION;
        4'h8:    target.name = REG_PROD_INDEX;
        4'h9:    target.name = REG_CONS_INDEX;
        4'hA:    target.name = REG_COUNT;
        4'hB:    target.name = REG_RING_STATUS;
        default: target.name = REG_LATER_RO;  // per-owner counters
      endcase
    end
    return target;
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  logic                                  enable_q;
  logic [ TIME_BITS-1:0]                 prescaler_q;
  logic [ADDR_BITS-1:12]                 leaf_base_q;
  logic [     PORTS-1:0][           3:0] wrr_weight_q;

  logic [    OWNERS-1:0]                 owner_enable_q;
  logic [    OWNERS-1:0][           7:0] port_mask_q;
  logic [    OWNERS-1:0][COUNT_BITS-1:0] quota_q;
  logic [    OWNERS-1:0][ ADDR_BITS-1:4] ring_base_q;
  logic [    OWNERS-1:0][           4:0] ring_log2_q;
  logic [    OWNERS-1:0][ ADDR_BITS-1:2] prod_addr_q;
  logic [    OWNERS-1:0][           7:0] mod_count_q;
  logic [    OWNERS-1:0][          15:0] mod_ticks_q;

  always_comb begin
    cfg.enable     = enable_q;
    cfg.prescaler  = prescaler_q;
    cfg.leaf_base  = {leaf_base_q, 12'h000};
    cfg.wrr_weight = wrr_weight_q;
    for (int o = 0; o < OWNERS; o++) begin
      owner_cfg[o].enable    = owner_enable_q[o];
      owner_cfg[o].port_mask = port_mask_q[o];
      owner_cfg[o].quota     = quota_q[o];
      owner_cfg[o].ring_base = {ring_base_q[o], 4'h0};
      owner_cfg[o].ring_log2 = ring_log2_q[o];
      owner_cfg[o].prod_addr = {prod_addr_q[o], 2'b00};
      owner_cfg[o].mod_count = mod_count_q[o];
      owner_cfg[o].mod_ticks = mod_ticks_q[o];
    end
  end

  assign irq_error = 1'b0;

  // --------------------------------------------------------------------------
  // Write channel
  // --------------------------------------------------------------------------

  logic                             live_q;
  logic                             aw_full_q;
  logic        [AXIL_ADDR_BITS-1:2] aw_addr_q;
  logic                             w_full_q;
  logic        [     DATA_BITS-1:0] w_data_q;
  logic                             b_valid_q;
  logic        [               1:0] b_resp_q;
  logic                             cons_valid_q;
  cons_write_t                      cons_q;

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
  logic                     write_apply;

  assign write_target = decode(aw_addr_q);
  assign write_owner  = write_target.owner;
  assign write_go     = aw_full_q && w_full_q && !b_valid_q && !cons_valid_q;

  always_comb begin
    write_owner_idle = 1'b0;
    write_ring_log2  = '0;
    write_quota      = '0;
    for (int o = 0; o < OWNERS; o++) begin
      if (write_owner == OWNER_BITS'(o)) begin
        write_owner_idle = !owner_enable_q[o] && owner_count[o] == '0;
        write_ring_log2  = ring_log2_q[o];
        write_quota      = quota_q[o];
      end
    end
  end

  assign write_ring_events = DATA_BITS'(1) << write_ring_log2;
  assign write_size_events = DATA_BITS'(1) << w_data_q[4:0];
  assign write_index_limit = DATA_BITS'(2) << write_ring_log2;

  always_comb begin
    case (write_target.name)
      REG_UNMAPPED, REG_ID, REG_GEOMETRY, REG_STATUS, REG_ROOT_DL, REG_ROOT_SLOT,
      REG_LATER_RO, REG_PROD_INDEX, REG_COUNT, REG_RING_STATUS: begin
        write_refused = 1'b1;
      end
      REG_NOW: begin
        write_refused = enable_q || !root_csr_idle;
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
  assign write_apply   = write_go && !write_refused && write_target.name != REG_CONS_INDEX;

  // --------------------------------------------------------------------------
  // Write handshakes and consumer-index forwarding
  // --------------------------------------------------------------------------

  logic cons_fire;
  logic write_done;

  assign cons_fire  = cons_valid_q && evq_csr_cons_ready;
  assign write_done = cons_fire || (write_go && !write_forward);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q    <= 1'b0;
      w_full_q     <= 1'b0;
      b_valid_q    <= 1'b0;
      b_resp_q     <= RESP_OKAY;
      cons_valid_q <= 1'b0;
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

      if (write_done) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= (cons_fire ? evq_csr_cons_refused : write_refused) ? RESP_SLVERR : RESP_OKAY;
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
  end

  assign csr_evq_cons_valid = cons_valid_q;
  assign csr_evq_cons       = cons_q;

  // --------------------------------------------------------------------------
  // Register writes
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      prescaler_q  <= TIME_BITS'(1);
      leaf_base_q  <= '0;
      wrr_weight_q <= {PORTS{4'd1}};
    end else if (write_apply) begin
      case (write_target.name)
        REG_CTRL:         enable_q <= w_data_q[0];
        REG_PRESCALE:     prescaler_q <= w_data_q;
        REG_LEAF_BASE_LO: leaf_base_q[31:12] <= w_data_q[31:12];
        REG_LEAF_BASE_HI: leaf_base_q[ADDR_BITS-1:32] <= w_data_q[ADDR_BITS-33:0];
        REG_WRR_WEIGHT:   wrr_weight_q <= w_data_q[4*PORTS-1:0];
        default:          ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_enable_q <= '0;
      port_mask_q    <= {OWNERS{8'hFF}};
      quota_q        <= '0;
      ring_base_q    <= '0;
      ring_log2_q    <= {OWNERS{5'(RING_LOG_MIN)}};
      prod_addr_q    <= '0;
      mod_count_q    <= '0;
      mod_ticks_q    <= '0;
    end else if (write_apply) begin
      for (int o = 0; o < OWNERS; o++) begin
        if (write_owner == OWNER_BITS'(o)) begin
          case (write_target.name)
            REG_OWNER_CTRL: begin
              owner_enable_q[o] <= w_data_q[0];
              port_mask_q[o]    <= w_data_q[15:8];
            end
            REG_QUOTA:        quota_q[o] <= w_data_q[COUNT_BITS-1:0];
            REG_RING_BASE_LO: ring_base_q[o][31:4] <= w_data_q[31:4];
            REG_RING_BASE_HI: ring_base_q[o][ADDR_BITS-1:32] <= w_data_q[ADDR_BITS-33:0];
            REG_RING_SIZE:    ring_log2_q[o] <= w_data_q[4:0];
            REG_PROD_ADDR_LO: prod_addr_q[o][31:2] <= w_data_q[31:2];
            REG_PROD_ADDR_HI: prod_addr_q[o][ADDR_BITS-1:32] <= w_data_q[ADDR_BITS-33:0];
            REG_MODERATION: begin
              mod_count_q[o] <= w_data_q[7:0];
              mod_ticks_q[o] <= w_data_q[31:16];
            end
            default:          ;
          endcase
        end
      end
    end
  end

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

  always_comb begin
    case (read_target.name)
      REG_ID:           read_data = ID_VALUE;
      REG_GEOMETRY: begin
        read_data = {8'(CACHE_BLOCKS), 8'(OWNERS), 4'(PORTS), 4'(LEVELS), 8'(D)};
      end
      REG_CTRL:         read_data = DATA_BITS'(enable_q);
      REG_STATUS:       read_data = DATA_BITS'(init_done);
      REG_PRESCALE:     read_data = prescaler_q;
      REG_NOW:          read_data = now;
      REG_ROOT_DL:      read_data = root_min.deadline;
      REG_ROOT_SLOT: begin
        read_data = {root_min.valid, 11'h000, HSLOT_BITS'(root_min.slot)};
      end
      REG_LEAF_BASE_LO: read_data = {leaf_base_q[31:12], 12'h000};
      REG_LEAF_BASE_HI: read_data = DATA_BITS'(leaf_base_q[ADDR_BITS-1:32]);
      REG_WRR_WEIGHT:   read_data = DATA_BITS'(wrr_weight_q);
      REG_OWNER_CTRL:   read_data = {16'h0000, read_cfg.port_mask, 7'h00, read_cfg.enable};
      REG_QUOTA:        read_data = DATA_BITS'(read_cfg.quota);
      REG_RING_BASE_LO: read_data = read_cfg.ring_base[31:0];
      REG_RING_BASE_HI: read_data = DATA_BITS'(read_cfg.ring_base[ADDR_BITS-1:32]);
      REG_RING_SIZE:    read_data = DATA_BITS'(read_cfg.ring_log2);
      REG_PROD_ADDR_LO: read_data = read_cfg.prod_addr[31:0];
      REG_PROD_ADDR_HI: read_data = DATA_BITS'(read_cfg.prod_addr[ADDR_BITS-1:32]);
      REG_MODERATION:   read_data = {read_cfg.mod_ticks, 8'h00, read_cfg.mod_count};
      REG_PROD_INDEX:   read_data = DATA_BITS'(read_ring.prod);
      REG_CONS_INDEX:   read_data = DATA_BITS'(read_ring.cons);
      REG_COUNT:        read_data = DATA_BITS'(read_count);
      REG_RING_STATUS:  read_data = DATA_BITS'(read_ring.failed);
      default:          read_data = '0;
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
      end else if (ar_full_q) begin
        ar_full_q <= 1'b0;
      end

      if (ar_full_q) begin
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
    if (ar_full_q) begin
      r_data_q <= read_data;
    end
  end

endmodule
