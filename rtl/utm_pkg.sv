// ============================================================================
// utm_pkg.sv
// Geometry, formats and unit interfaces of the timer manager
// ============================================================================

`ifndef UTM_D
`define UTM_D 32
`endif
`ifndef UTM_LEVELS
`define UTM_LEVELS 4
`endif
`ifndef UTM_PORTS
`define UTM_PORTS 8
`endif
`ifndef UTM_OWNERS
`define UTM_OWNERS 64
`endif
`ifndef UTM_CACHE_BLOCKS
`define UTM_CACHE_BLOCKS 64
`endif

package utm_pkg;

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------

  localparam int unsigned D = `UTM_D;
  localparam int unsigned LEVELS = `UTM_LEVELS;
  localparam int unsigned PORTS = `UTM_PORTS;
  localparam int unsigned OWNERS = `UTM_OWNERS;
  localparam int unsigned CACHE_BLOCKS = `UTM_CACHE_BLOCKS;

  localparam int unsigned D_BITS = $clog2(D);
  localparam int unsigned SLOT_BITS = LEVELS * D_BITS;
  localparam int unsigned BLOCK_BITS = SLOT_BITS - D_BITS;
  localparam int unsigned BLOCKS = 1 << BLOCK_BITS;
  localparam int unsigned PORT_BITS = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam int unsigned CACHE_WAYS = 4;
  localparam int unsigned CACHE_SETS = CACHE_BLOCKS / CACHE_WAYS;
  localparam int unsigned SET_BITS = (CACHE_SETS > 1) ? $clog2(CACHE_SETS) : 1;
  localparam int unsigned LINE_BITS = $clog2(CACHE_BLOCKS);

  // --------------------------------------------------------------------------
  // Fixed formats
  // --------------------------------------------------------------------------

  localparam int unsigned TIME_BITS = 32;
  localparam int unsigned GEN_BITS = 12;
  localparam int unsigned OWNER_BITS = 6;
  localparam int unsigned TAG_BITS = 12;
  localparam int unsigned COOKIE_BITS = 16;
  localparam int unsigned HSLOT_BITS = 20;
  localparam int unsigned ADDR_BITS = 40;
  localparam int unsigned LEAF_ALIGN_BITS = 12;
  localparam int unsigned ENTRY_BYTES = 8;
  localparam int unsigned BLOCK_BYTES = D * ENTRY_BYTES;

  // --------------------------------------------------------------------------
  // Resource sizes
  // --------------------------------------------------------------------------

  localparam int unsigned WIN_COMMAND = 64;
  localparam int unsigned WIN_EXPIRE = 16;
  localparam int unsigned WIN_HARVEST = 1;
  localparam int unsigned WIN_FENCE = 1;
  localparam int unsigned WINDOW = WIN_COMMAND + WIN_EXPIRE + WIN_HARVEST + WIN_FENCE;
  localparam int unsigned WIN_BITS = $clog2(WINDOW);
  localparam int unsigned HARVEST_MAX = 4;
  localparam int unsigned GATE_ENTRIES = 64;
  localparam int unsigned GATE_BITS = $clog2(GATE_ENTRIES);
  localparam int unsigned RSP_DEPTH = 16;
  localparam int unsigned ROB_BITS = $clog2(RSP_DEPTH);
  localparam int unsigned STASH_DEPTH = 16;
  localparam int unsigned HARVEST_TAKE = 4;
  localparam int unsigned HANDOVER_MAX = 4;
  localparam int unsigned MSHRS = 16;
  localparam int unsigned MSHR_BITS = $clog2(MSHRS);
  localparam int unsigned MSHR_HELD = 2;
  localparam int unsigned WB_ENTRIES = 16;
  localparam int unsigned WB_BITS = $clog2(WB_ENTRIES);
  localparam int unsigned COUNT_BITS = 21;
  localparam int unsigned RING_IDX_BITS = 21;
  localparam int unsigned RING_LOG_MIN = 4;
  localparam int unsigned RING_LOG_MAX = 20;

  // --------------------------------------------------------------------------
  // AXI
  // --------------------------------------------------------------------------

  localparam int unsigned AXI_DATA_BITS = 512;
  localparam int unsigned AXI_STRB_BITS = AXI_DATA_BITS / 8;
  localparam int unsigned AXI_ID_BITS = 5;
  localparam int unsigned AXIL_ADDR_BITS = 16;
  localparam int unsigned AXIL_DATA_BITS = 32;
  localparam int unsigned BEAT_BYTES = AXI_DATA_BITS / 8;
  localparam int unsigned BLOCK_BEATS = (BLOCK_BYTES > BEAT_BYTES) ? BLOCK_BYTES / BEAT_BYTES : 1;

  // Write IDs: writebacks use their buffer entry, the event path its own two
  localparam logic [AXI_ID_BITS-1:0] WID_EVENT = 5'd16;
  localparam logic [AXI_ID_BITS-1:0] WID_PROD = 5'd17;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  // --------------------------------------------------------------------------
  // Opcodes and statuses
  // --------------------------------------------------------------------------

  typedef enum logic [7:0] {
    OPC_START   = 8'h01,
    OPC_STOP    = 8'h02,
    OPC_RESTART = 8'h03
  } opcode_e;

  typedef enum logic [7:0] {
    ST_OK         = 8'h00,
    ST_BAD_OPCODE = 8'h01,
    ST_BAD_OWNER  = 8'h02,
    ST_BAD_HANDLE = 8'h03,
    ST_HORIZON    = 8'h04,
    ST_QUOTA      = 8'h05,
    ST_STALE      = 8'h06,
    ST_NOT_OWNER  = 8'h07,
    ST_FULL       = 8'h08,
    ST_FENCED     = 8'h09
  } status_e;

  typedef enum logic [1:0] {
    ENT_FREE      = 2'd0,
    ENT_ARMED     = 2'd1,
    ENT_RESERVED  = 2'd2,
    ENT_UNWRITTEN = 2'd3
  } entry_state_e;

  typedef enum logic [7:0] {
    EV_EXPIRED = 8'h01,
    EV_LOST    = 8'h02
  } event_status_e;

  // Operations that pass through the window to the leaf
  typedef enum logic [3:0] {
    OP_START       = 4'd0,
    OP_STOP        = 4'd1,
    OP_RESTART     = 4'd2,
    OP_EXPIRE      = 4'd3,
    OP_HARVEST     = 4'd4,
    OP_SWEEP       = 4'd5,
    OP_REBUILD     = 4'd6,
    OP_FENCE_CLEAR = 4'd7
  } op_e;

  // lcache verdict on an issued operation
  typedef enum logic [1:0] {
    RES_DONE   = 2'd0,
    RES_PARKED = 2'd1,
    RES_RETRY  = 2'd2
  } op_result_e;

  // --------------------------------------------------------------------------
  // Architectural formats
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [GEN_BITS-1:0]   gen;
    logic [HSLOT_BITS-1:0] slot;
  } handle_t;

  typedef struct packed {
    logic [TAG_BITS-1:0]   tag;
    entry_state_e          state;
    logic [OWNER_BITS-1:0] owner;
    logic [GEN_BITS-1:0]   gen;
    logic [TIME_BITS-1:0]  deadline;
  } leaf_entry_t;

  // Command beat, little-endian 32-bit words: {opcode, owner, cookie}, handle,
  // duration, tag
  typedef struct packed {
    logic [19:0]            reserved;
    logic [TAG_BITS-1:0]    tag;
    logic [TIME_BITS-1:0]   duration;
    handle_t                handle;
    logic [COOKIE_BITS-1:0] cookie;
    logic [7:0]             owner;
    logic [7:0]             opcode;
  } cmd_beat_t;

  typedef struct packed {
    handle_t                handle;
    logic [COOKIE_BITS-1:0] cookie;
    logic [7:0]             reserved;
    logic [7:0]             status;
  } rsp_beat_t;

  typedef struct packed {
    logic [3:0]           reserved;
    logic [TAG_BITS-1:0]  tag;
    logic [7:0]           owner;
    logic [7:0]           status;
    logic [TIME_BITS-1:0] fire_tick;
    logic [TIME_BITS-1:0] deadline;
    handle_t              handle;
  } event_t;

  // Minimum of a subtree: the slot is the full leaf slot of the minimum timer
  typedef struct packed {
    logic                 valid;
    logic [TIME_BITS-1:0] deadline;
    logic [SLOT_BITS-1:0] slot;
  } min_t;

  // --------------------------------------------------------------------------
  // Heap update message (lcache -> last level -> ... -> level 1 -> root)
  // --------------------------------------------------------------------------

  // node is the entry index at the receiving level, right-aligned. Markers
  // ride with the update of the operation that produced them.
  typedef struct packed {
    logic                  upd;
    logic [BLOCK_BITS-1:0] node;
    min_t                  min;
    logic                  pop;
    logic                  gate;
    logic [GATE_BITS-1:0]  gate_id;
  } update_t;

  // --------------------------------------------------------------------------
  // Command path
  // --------------------------------------------------------------------------

  // ingress -> order
  typedef struct packed {
    opcode_e               opcode;
    logic [PORT_BITS-1:0]  port;
    logic [ROB_BITS-1:0]   rob;
    logic [OWNER_BITS-1:0] owner;
    handle_t               handle;
    logic [TIME_BITS-1:0]  deadline;
    logic [TAG_BITS-1:0]   tag;
    logic [GATE_BITS-1:0]  gate_id;
  } win_cmd_t;

  // order -> ingress
  typedef struct packed {
    logic [PORT_BITS-1:0] port;
    logic [ROB_BITS-1:0]  rob;
    status_e              status;
    handle_t              handle;
  } completion_t;

  // root -> order
  typedef struct packed {
    logic [BLOCK_BITS-1:0] block;
    logic [TIME_BITS-1:0]  deadline;
  } expire_req_t;

  // order -> root, gate retirement of an insert that never reaches the leaf
  typedef struct packed {logic [GATE_BITS-1:0] gate_id;} gate_retire_t;

  // order -> lcache; handover lets a successful STOP reserve a slot of its
  // block for the stash
  typedef struct packed {
    logic                  handover;
    op_e                   kind;
    logic [WIN_BITS-1:0]   win;
    logic                  replay;
    logic [BLOCK_BITS-1:0] block;
    logic [D_BITS-1:0]     offset;
    logic [GEN_BITS-1:0]   gen;
    logic [OWNER_BITS-1:0] owner;
    logic [TIME_BITS-1:0]  deadline;
    logic [TAG_BITS-1:0]   tag;
    logic                  gate;
    logic [GATE_BITS-1:0]  gate_id;
  } leaf_op_t;

  // lcache -> order; freed counts the ARMED entries a SWEEP turned FREE
  typedef struct packed {
    logic [WIN_BITS-1:0] win;
    op_result_e          result;
    status_e             status;
    logic [D_BITS:0]     freed;
  } leaf_result_t;

  // lcache -> order, a fill was installed and its parked operations may replay
  typedef struct packed {logic [BLOCK_BITS-1:0] block;} fill_notice_t;

  // --------------------------------------------------------------------------
  // Allocator
  // --------------------------------------------------------------------------

  // alloc -> order, head of the slot stash (generation already bumped)
  typedef struct packed {
    logic [SLOT_BITS-1:0] slot;
    logic [GEN_BITS-1:0]  gen;
  } stash_slot_t;

  // alloc -> order, a HARVEST of block, or with handover set one credit for
  // a STOP to hand its slot over
  typedef struct packed {
    logic                  handover;
    logic [BLOCK_BITS-1:0] block;
  } harvest_req_t;

  // lcache -> alloc, slots turned RESERVED by a HARVEST or by a STOP with
  // handover, with their current generations
  typedef struct packed {
    logic                                  handover;
    logic [BLOCK_BITS-1:0]                 block;
    logic [HARVEST_TAKE-1:0]               valid;
    logic [HARVEST_TAKE-1:0][D_BITS-1:0]   offset;
    logic [HARVEST_TAKE-1:0][GEN_BITS-1:0] gen;
  } harvest_rsp_t;

  // lcache -> alloc, change of a block's FREE count from a leaf result
  typedef struct packed {
    logic [BLOCK_BITS-1:0] block;
    logic                  dec;
    logic [D_BITS:0]       amount;
  } count_delta_t;

  // lcache -> alloc, residency and FREE count of one cache line
  typedef struct packed {
    logic [LINE_BITS-1:0]  line;
    logic                  resident;
    logic [BLOCK_BITS-1:0] block;
    logic [D_BITS:0]       free_count;
  } line_notice_t;

  // lcache -> alloc, a block fenced (its FREE count leaves the tree and its
  // stash slots are dropped) or unfenced by a fence clear with its recount
  typedef struct packed {
    logic [BLOCK_BITS-1:0] block;
    logic                  fenced;
    logic [D_BITS:0]       free_count;
  } fence_notice_t;

  // --------------------------------------------------------------------------
  // Fence clear and sweep
  // --------------------------------------------------------------------------

  localparam int unsigned WIN_SWEEP = 4;
  localparam int unsigned ROW_BITS_LEAF = (BLOCK_BITS > D_BITS) ? BLOCK_BITS - D_BITS : 1;
  localparam int unsigned FENCED_BITS = 24;

  // csr -> order, a write of FENCE_CLEAR
  typedef struct packed {logic [BLOCK_BITS-1:0] block;} fence_clear_t;

  // csr -> sweep, an accepted write of SWEEP_CTRL
  typedef struct packed {
    logic [OWNER_BITS-1:0] owner;
    logic                  flush;
    logic                  rebuild;
  } sweep_ctrl_t;

  // sweep -> csr
  typedef struct packed {
    logic                   busy;
    logic [FENCED_BITS-1:0] fenced;
  } sweep_status_t;

  // sweep -> order, one walk step on one block (OP_SWEEP or OP_REBUILD)
  typedef struct packed {
    op_e                   kind;
    logic [BLOCK_BITS-1:0] block;
    logic [OWNER_BITS-1:0] owner;
  } sweep_op_t;

  // order -> sweep, the result of one walk step
  typedef struct packed {
    logic            fenced;
    logic [D_BITS:0] freed;
  } sweep_done_t;

  // --------------------------------------------------------------------------
  // Errors and counters
  // --------------------------------------------------------------------------

  typedef enum logic [3:0] {
    ERR_NONE      = 4'd0,
    ERR_FILL      = 4'd1,
    ERR_WRITEBACK = 4'd2,
    ERR_EVENT     = 4'd3,
    ERR_PROD      = 4'd4
  } err_kind_e;

  // lcache or evq -> csr, one memory error response
  typedef struct packed {
    err_kind_e             kind;
    logic [ADDR_BITS-1:0]  addr;
    logic                  owner_known;
    logic [OWNER_BITS-1:0] owner;
  } err_report_t;

  // ingress -> csr, a successful START or STOP of one owner
  typedef struct packed {
    logic [OWNER_BITS-1:0] owner;
    logic                  start;
    logic                  stop;
  } cmd_stat_t;

  // evq -> csr, EXPIRED events written and events discarded for one owner.
  // A failing ring discards up to a whole ring of events in one report.
  typedef struct packed {
    logic [OWNER_BITS-1:0] owner;
    logic                  expired;
    logic [COUNT_BITS-1:0] discarded;
  } event_stat_t;

  // --------------------------------------------------------------------------
  // Memory master
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    logic [ADDR_BITS-1:0]   addr;
    logic [7:0]             len;
    logic [2:0]             size;
  } axi_addr_t;

  typedef struct packed {
    logic [AXI_DATA_BITS-1:0] data;
    logic [AXI_STRB_BITS-1:0] strb;
    logic                     last;
  } axi_wbeat_t;

  typedef struct packed {
    logic [AXI_ID_BITS-1:0]   id;
    logic [AXI_DATA_BITS-1:0] data;
    axi_resp_e                resp;
    logic                     last;
  } axi_rbeat_t;

  typedef struct packed {
    logic [AXI_ID_BITS-1:0] id;
    axi_resp_e              resp;
  } axi_bresp_t;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  localparam int unsigned LEAD_BITS = 16;

  typedef struct packed {
    logic [LEAD_BITS-1:0]  prefetch_lead;
    logic                  enable;
    logic [TIME_BITS-1:0]  prescaler;
    logic [ADDR_BITS-1:0]  leaf_base;
    logic [PORTS-1:0][3:0] wrr_weight;
  } global_cfg_t;

  typedef struct packed {
    logic                  enable;
    logic [7:0]            port_mask;
    logic [COUNT_BITS-1:0] quota;
    logic [ADDR_BITS-1:0]  ring_base;
    logic [4:0]            ring_log2;
    logic [ADDR_BITS-1:0]  prod_addr;
    logic [7:0]            mod_count;
    logic [15:0]           mod_ticks;
  } owner_cfg_t;

  // csr -> evq, consumer index written by software
  typedef struct packed {
    logic [OWNER_BITS-1:0]    owner;
    logic [RING_IDX_BITS-1:0] index;
  } cons_write_t;

  // evq -> csr
  typedef struct packed {
    logic [RING_IDX_BITS-1:0] prod;
    logic [RING_IDX_BITS-1:0] cons;
    logic                     failed;
  } ring_state_t;

  // evq -> ingress, quota units released for one owner
  typedef struct packed {
    logic [OWNER_BITS-1:0] owner;
    logic [COUNT_BITS-1:0] amount;
  } quota_release_t;

  // --------------------------------------------------------------------------
  // Serial time order
  // --------------------------------------------------------------------------

  function automatic logic [TIME_BITS-1:0] key_of(logic [TIME_BITS-1:0] deadline,
                                                  logic [TIME_BITS-1:0] now);
    return deadline - now;
  endfunction

  // a is earlier than b, both keys relative to the same now
  function automatic logic key_before(logic [TIME_BITS-1:0] a, logic [TIME_BITS-1:0] b);
    return $signed(a) < $signed(b);
  endfunction

  // Unsigned a < b from byte compares combined, because synthesis builds a
  // plain compare of this width as a ripple chain
  function automatic logic below_bytewise(logic [TIME_BITS-1:0] a, logic [TIME_BITS-1:0] b);
    logic result;

    result = 1'b0;
    for (int c = 0; c < TIME_BITS / 8; c++) begin
      result = a[8*c+:8] < b[8*c+:8] || (a[8*c+:8] == b[8*c+:8] && result);
    end
    return result;
  endfunction

  // key_before from byte compares, with the keys taken as offset binary
  function automatic logic key_before_bytewise(logic [TIME_BITS-1:0] a, logic [TIME_BITS-1:0] b);
    return below_bytewise({~a[TIME_BITS-1], a[TIME_BITS-2:0]}, {~b[TIME_BITS-1], b[TIME_BITS-2:0]});
  endfunction

endpackage
