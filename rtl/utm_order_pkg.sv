// ============================================================================
// utm_order_pkg.sv
// Window entry states and formats
// ============================================================================

package utm_order_pkg;

  import utm_pkg::*;

  typedef enum logic [2:0] {
    WS_WAIT   = 3'd0,
    WS_IDLE   = 3'd1,
    WS_ISSUED = 3'd2,
    WS_PARKED = 3'd3,
    WS_DONE   = 3'd4
  } win_state_e;

  typedef struct packed {
    op_e                   kind;
    logic [D_BITS-1:0]     offset;
    logic [GEN_BITS-1:0]   gen;
    logic [OWNER_BITS-1:0] owner;
    logic [TIME_BITS-1:0]  deadline;
    logic [TAG_BITS-1:0]   tag;
    logic [GATE_BITS-1:0]  gate_id;
    logic [PORT_BITS-1:0]  port;
    logic [ROB_BITS-1:0]   rob;
  } win_entry_t;

  typedef struct packed {
    logic [PORT_BITS-1:0] port;
    logic [ROB_BITS-1:0]  rob;
  } win_cpl_slot_t;

endpackage
