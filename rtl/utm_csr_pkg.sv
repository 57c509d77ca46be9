// ============================================================================
// utm_csr_pkg.sv
// Register map of the register block
// ============================================================================

package utm_csr_pkg;
  import utm_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h544D_5531;
  localparam int unsigned PREFETCH_LEAD_RESET = 320;

  typedef enum logic [5:0] {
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
    REG_PREFETCH_LEAD,
    REG_FENCE_CLEAR,
    REG_SWEEP_CTRL,
    REG_SWEEP_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_ERR_INFO,
    REG_ERR_ADDR_LO,
    REG_ERR_ADDR_HI,
    REG_ERR_COUNT,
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
    REG_RING_STATUS,
    REG_START_COUNT,
    REG_STOP_COUNT,
    REG_EXPIRE_COUNT,
    REG_ERROR_COUNT
  } reg_e;

  typedef struct packed {
    reg_e                  name;
    logic [OWNER_BITS-1:0] owner;
  } target_t;

  // one register write as the owner table and the error log see it
  typedef struct packed {
    reg_e                      name;
    logic [OWNER_BITS-1:0]     owner;
    logic [AXIL_DATA_BITS-1:0] data;
  } reg_write_t;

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
        10'h00B: target.name = REG_PREFETCH_LEAD;
        10'h00C: target.name = REG_FENCE_CLEAR;
        10'h00D: target.name = REG_SWEEP_CTRL;
        10'h00E: target.name = REG_SWEEP_STATUS;
        10'h010: target.name = REG_IRQ_STATUS;
        10'h011: target.name = REG_IRQ_ENABLE;
        10'h014: target.name = REG_ERR_INFO;
        10'h015: target.name = REG_ERR_ADDR_LO;
        10'h016: target.name = REG_ERR_ADDR_HI;
        10'h017: target.name = REG_ERR_COUNT;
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
        4'hC:    target.name = REG_START_COUNT;
        4'hD:    target.name = REG_STOP_COUNT;
        4'hE:    target.name = REG_EXPIRE_COUNT;
        default: target.name = REG_ERROR_COUNT;
      endcase
    end
    return target;
  endfunction

endpackage
