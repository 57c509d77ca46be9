// ============================================================================
// utm_csr_owner.sv
// Per-owner configuration registers
// ============================================================================

module utm_csr_owner
  import utm_pkg::*;
  import utm_csr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    write_valid,
    input  reg_write_t              write,
    input  logic       [OWNERS-1:0] evq_csr_ring_fail,
    output owner_cfg_t [OWNERS-1:0] owner_cfg
);

  logic [OWNERS-1:0]                 owner_enable_q;
  logic [OWNERS-1:0][           7:0] port_mask_q;
  logic [OWNERS-1:0][COUNT_BITS-1:0] quota_q;
  logic [OWNERS-1:0][ ADDR_BITS-1:4] ring_base_q;
  logic [OWNERS-1:0][           4:0] ring_log2_q;
  logic [OWNERS-1:0][ ADDR_BITS-1:2] prod_addr_q;
  logic [OWNERS-1:0][           7:0] mod_count_q;
  logic [OWNERS-1:0][          15:0] mod_ticks_q;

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
    end else begin
      for (int o = 0; o < OWNERS; o++) begin
        if (write_valid && write.owner == OWNER_BITS'(o)) begin
          case (write.name)
            REG_OWNER_CTRL: begin
              owner_enable_q[o] <= write.data[0];
              port_mask_q[o]    <= write.data[15:8];
            end
            REG_QUOTA:        quota_q[o] <= write.data[COUNT_BITS-1:0];
            REG_RING_BASE_LO: ring_base_q[o][31:4] <= write.data[31:4];
            REG_RING_BASE_HI: ring_base_q[o][ADDR_BITS-1:32] <= write.data[ADDR_BITS-33:0];
            REG_RING_SIZE:    ring_log2_q[o] <= write.data[4:0];
            REG_PROD_ADDR_LO: prod_addr_q[o][31:2] <= write.data[31:2];
            REG_PROD_ADDR_HI: prod_addr_q[o][ADDR_BITS-1:32] <= write.data[ADDR_BITS-33:0];
            REG_MODERATION: begin
              mod_count_q[o] <= write.data[7:0];
              mod_ticks_q[o] <= write.data[31:16];
            end
            default:          ;
          endcase
        end

        // a failed ring wins over an enable written in the same cycle
        if (evq_csr_ring_fail[o]) begin
          owner_enable_q[o] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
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

endmodule
