// ============================================================================
// utm_lcache_pkg.sv
// Leaf cache local sizes and pipeline formats
// ============================================================================

package utm_lcache_pkg;

  import utm_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int unsigned ROW_BITS = D * 64;
  localparam int unsigned FILL_BITS = (ROW_BITS < AXI_DATA_BITS) ? ROW_BITS : AXI_DATA_BITS;
  localparam int unsigned BEAT_BITS = (BLOCK_BEATS > 1) ? $clog2(BLOCK_BEATS) : 1;
  localparam int unsigned WAY_BITS = 2;
  localparam int unsigned PIN_BITS = WIN_BITS + 1;
  localparam int unsigned FREE_BITS = D_BITS + 1;
  localparam int unsigned SHARED_MSHRS = MSHRS - MSHR_HELD;
  localparam int unsigned PROTECT_MAX = 2;
  localparam int unsigned EPOCH_BITS = 10;
  localparam int unsigned AGE_BITS = 2;
  localparam logic [AGE_BITS-1:0] AGE_LAST = 2'd2;
  localparam logic [AGE_BITS-1:0] AGE_GIVE = 2'd1;
  localparam int unsigned BLOCK_SHIFT = D_BITS + 3;
  localparam logic [2:0] BURST_SIZE = (BLOCK_BYTES < BEAT_BYTES) ? 3'd5 : 3'd6;
  localparam logic [7:0] BURST_LEN = 8'(BLOCK_BEATS - 1);
  localparam int unsigned LOST_DEPTH = 4;

  // Every EXPIRE in flight can wait for a miss register at once
  localparam int unsigned EXPIRE_WAITS = WIN_EXPIRE;

  // Narrow blocks (D = 4) sit in one half of the data bus, chosen by address
  // bit 5, which is bit 0 of the block number.
  localparam bit NARROW = BLOCK_BYTES < BEAT_BYTES;

  // --------------------------------------------------------------------------
  // Pipeline item
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                  exec;
    logic                  install;
    logic                  drop;
    logic                  lost;
    logic                  fenced;
    logic                  fence;
    logic                  clear_fill;
    logic                  reserve;
    logic                  victim_read;
    logic                  start_write;
    logic [WB_BITS-1:0]    wb;
    logic [MSHR_BITS-1:0]  mshr;
    logic                  evict;
    logic [BLOCK_BITS-1:0] evict_block;
    logic                  notice;
    logic [LINE_BITS-1:0]  line;
    logic [D_BITS-1:0]     rotate;
    logic                  result;
    op_result_e            result_code;
    leaf_op_t              op;
  } pipe_item_t;

  // Side information that rides along the minimum reduction
  typedef struct packed {
    logic                  fill;
    logic                  marker;
    logic                  force_upd;
    logic                  clear_min;
    logic [LINE_BITS-1:0]  line;
    logic [BLOCK_BITS-1:0] block;
    logic                  pop;
    logic                  gate;
    logic [GATE_BITS-1:0]  gate_id;
  } reduce_side_t;

  // A START whose leaf write met a fence, waiting to leave as a LOST event
  typedef struct packed {
    logic [SLOT_BITS-1:0]  slot;
    logic [GEN_BITS-1:0]   gen;
    logic [OWNER_BITS-1:0] owner;
    logic [TIME_BITS-1:0]  deadline;
    logic [TAG_BITS-1:0]   tag;
  } lost_start_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function automatic logic [LINE_BITS-1:0] line_of(logic [SET_BITS-1:0] set,
                                                   logic [WAY_BITS-1:0] way);
    return (CACHE_SETS > 1) ? LINE_BITS'({set, way}) : LINE_BITS'(way);
  endfunction

  function automatic logic is_free(entry_state_e state);
    return state == ENT_FREE || state == ENT_UNWRITTEN;
  endfunction

  // LEAF_BASE is 4 KiB aligned, so its low bits are passed through and not
  // added. Adding them left constant adder carries that the layout had to
  // buffer, because the units' kept ports hide the zeros from synthesis.
  function automatic logic [ADDR_BITS-1:0] block_addr(logic [ADDR_BITS-1:0] base,
                                                      logic [BLOCK_BITS-1:0] block);
    logic [ADDR_BITS-1:0] offset;
    offset = ADDR_BITS'(block) << BLOCK_SHIFT;
    return {
      base[ADDR_BITS-1:LEAF_ALIGN_BITS] + offset[ADDR_BITS-1:LEAF_ALIGN_BITS],
      offset[LEAF_ALIGN_BITS-1:0]
    };
  endfunction

endpackage
