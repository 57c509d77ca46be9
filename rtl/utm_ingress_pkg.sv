// ============================================================================
// utm_ingress_pkg.sv
// Payloads inside the command ingress
// ============================================================================

package utm_ingress_pkg;

  import utm_pkg::*;

  // --------------------------------------------------------------------------
  // Arbitration
  // --------------------------------------------------------------------------

  // A port with a full reorder buffer may be passed over after this many
  // cycles without a response taken.
  localparam int unsigned RSP_QUIET_CYCLES = 64;
  localparam int unsigned RSP_QUIET_BITS = $clog2(RSP_QUIET_CYCLES + 1);

  // --------------------------------------------------------------------------
  // Port queue entry
  // --------------------------------------------------------------------------

  // The owner check is captured with the beat, so it keeps its value at
  // acceptance while the beat waits for arbitration.
  typedef struct packed {
    logic                   owner_ok;
    logic [7:0]             opcode;
    logic [7:0]             owner;
    logic [COOKIE_BITS-1:0] cookie;
    handle_t                handle;
    logic [TIME_BITS-1:0]   duration;
    logic [TAG_BITS-1:0]    tag;
  } port_entry_t;

  // --------------------------------------------------------------------------
  // Check pipeline
  // --------------------------------------------------------------------------

  // arbitration to decode
  typedef struct packed {
    port_entry_t          entry;
    logic [PORT_BITS-1:0] port;
    logic [ROB_BITS-1:0]  rob;
  } decode_t;

  // decode to commit
  typedef struct packed {
    logic [PORT_BITS-1:0]   port;
    logic [ROB_BITS-1:0]    rob;
    opcode_e                opcode;
    logic                   is_start;
    logic                   is_stop;
    logic                   is_insert;
    logic                   counted;
    logic [OWNER_BITS-1:0]  owner;
    handle_t                handle;
    logic [COOKIE_BITS-1:0] cookie;
    logic [TAG_BITS-1:0]    tag;
    logic [TIME_BITS-1:0]   duration;
    status_e                status;
  } commit_t;

  // --------------------------------------------------------------------------
  // Reorder buffer
  // --------------------------------------------------------------------------

  // written when a slot's command commits; counted is clear for an owner
  // number at or beyond OWNERS
  typedef struct packed {
    logic                   counted;
    logic                   is_start;
    logic                   is_stop;
    logic [OWNER_BITS-1:0]  owner;
    logic [COOKIE_BITS-1:0] cookie;
    handle_t                handle;
  } rob_meta_t;

endpackage
