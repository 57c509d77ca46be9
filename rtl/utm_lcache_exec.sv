// ============================================================================
// utm_lcache_exec.sv
// Leaf cache data array and operation stages s1 to s3
// ============================================================================

module utm_lcache_exec
  import utm_pkg::*;
  import utm_lcache_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [ADDR_BITS-1:0] leaf_base,

    // --------------------------------------------------------------------------
    // From s0
    // --------------------------------------------------------------------------

    input logic       s0_valid,
    input pipe_item_t s0_item,

    // --------------------------------------------------------------------------
    // Fill and writeback rows
    // --------------------------------------------------------------------------

    output logic                 s1_fill_read,
    output logic [MSHR_BITS-1:0] s1_fill_index,
    input  logic [ ROW_BITS-1:0] s2_fill_row,
    output logic                 wb_write,
    output logic [  WB_BITS-1:0] wb_write_index,
    output logic [ ROW_BITS-1:0] wb_write_row,
    output logic                 s1_lost_read,
    output logic [  WB_BITS-1:0] s1_lost_index,
    input  logic [ ROW_BITS-1:0] s2_lost_row,

    // --------------------------------------------------------------------------
    // Pipeline state seen by s0
    // --------------------------------------------------------------------------

    output logic        [1:0]                busy_valid,
    output logic        [1:0][LINE_BITS-1:0] busy_line,
    output logic                             events_none,
    output logic                             start_leave,
    output logic                             single_push,
    output lost_start_t                      single,

    // --------------------------------------------------------------------------
    // Line and reduction updates from s3
    // --------------------------------------------------------------------------

    output logic                                        dirty_valid,
    output logic         [LINE_BITS-1:0]                dirty_line,
    output logic         [        D-1:0]                dirty_set,
    output logic                                        reduce_valid,
    output logic         [        D-1:0]                reduce_armed,
    output logic         [        D-1:0][TIME_BITS-1:0] reduce_deadline,
    output reduce_side_t                                reduce_side,

    // --------------------------------------------------------------------------
    // Events from s3
    // --------------------------------------------------------------------------

    output logic                         event_load,
    output logic        [         D-1:0] event_mask,
    output leaf_entry_t [         D-1:0] event_row,
    output logic        [BLOCK_BITS-1:0] event_block,
    output logic                         event_lost,

    // --------------------------------------------------------------------------
    // Results and notices
    // --------------------------------------------------------------------------

    output logic          lcache_order_result_valid,
    output leaf_result_t  lcache_order_result,
    output logic          lcache_order_fill_valid,
    output fill_notice_t  lcache_order_fill,
    output logic          lcache_alloc_harvest_valid,
    output harvest_rsp_t  lcache_alloc_harvest,
    output logic          lcache_alloc_count_valid,
    output count_delta_t  lcache_alloc_count,
    output logic          lcache_alloc_line_valid,
    output line_notice_t  lcache_alloc_line,
    output logic          lcache_alloc_fence_valid,
    output fence_notice_t lcache_alloc_fence,
    output logic          lcache_csr_err_valid,
    output err_report_t   lcache_csr_err
);

  localparam int unsigned COUNT_SAT = HARVEST_TAKE + 1;
  localparam int unsigned PICK_BITS = $clog2(COUNT_SAT + 1);

  // --------------------------------------------------------------------------
  // Stage registers
  // --------------------------------------------------------------------------

  logic       s1_valid_q;
  logic       s2_valid_q;
  logic       s3_valid_q;
  pipe_item_t s1_q;
  pipe_item_t s2_q;
  pipe_item_t s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_q <= s0_item;
    end
    if (s1_valid_q) begin
      s2_q <= s1_q;
    end
    if (s2_valid_q) begin
      s3_q <= s2_q;
    end
  end

  logic s1_row;
  logic s3_write;
  logic unused_s3;

  assign unused_s3     = ^{s3_q.victim_read, s3_q.start_write, s3_q.wb, s3_q.mshr, s3_q.evict,
                          s3_q.evict_block, s3_q.op.replay, s3_q.op.win};

  assign s1_row = s1_valid_q && (s1_q.exec || s1_q.victim_read);
  assign s3_write = s3_valid_q && (s3_q.exec || s3_q.install);

  assign busy_valid[0] = s1_valid_q && (s1_q.exec || s1_q.install);
  assign busy_line[0] = s1_q.line;
  assign busy_valid[1] = s3_write;
  assign busy_line[1] = s3_q.line;

  // --------------------------------------------------------------------------
  // Data array
  // --------------------------------------------------------------------------

  // Reads happen in s0 and writes in s3. Items enter s0 every other cycle,
  // so the two never meet on the port.
  leaf_entry_t [D-1:0] ram_rdata;
  leaf_entry_t [D-1:0] row_s3_q;

  utm_ram_1rw #(
      .WIDTH(ROW_BITS),
      .DEPTH(CACHE_BLOCKS)
  ) u_data_ram (
      .clk  (clk),
      .en   ((s0_valid && (s0_item.exec || s0_item.victim_read)) || s3_write),
      .we   (s3_write),
      .addr (s3_write ? s3_q.line : s0_item.line),
      .wdata(row_s3_q),
      .rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // s1: forward, entry checks, matches, harvest counts
  // --------------------------------------------------------------------------

  // The item two ahead writes its row in the cycle this one reads it back
  leaf_entry_t [D-1:0] row_s1;
  leaf_entry_t         entry_s1;
  logic                forward_s1;
  status_e             status_s1;
  logic                start_lost_s1;
  logic        [D-1:0] match_s1;
  logic        [D-1:0] free_s1;
  logic        [D-1:0] rotated_s1;

  assign forward_s1 = s3_write && s3_q.line == s1_q.line;
  assign row_s1     = forward_s1 ? row_s3_q : ram_rdata;
  assign entry_s1   = row_s1[s1_q.op.offset];

  logic unused_entry;

  assign unused_entry = ^{entry_s1.deadline, entry_s1.tag};

  always_comb begin
    if (entry_s1.state != ENT_ARMED || entry_s1.gen != s1_q.op.gen) begin
      status_s1 = ST_STALE;
    end else if (entry_s1.owner != s1_q.op.owner) begin
      status_s1 = ST_NOT_OWNER;
    end else begin
      status_s1 = ST_OK;
    end
    // A START whose slot a fence clear has freed since the slot was taken
    start_lost_s1 = entry_s1.state != ENT_RESERVED;
    // Entries an EXPIRE fires, a SWEEP frees or a fence clear delivers
    for (int index = 0; index < D; index++) begin
      unique case (s1_q.op.kind)
        OP_SWEEP:       match_s1[index] = row_s1[index].owner == s1_q.op.owner;
        OP_FENCE_CLEAR: match_s1[index] = 1'b1;
        default:        match_s1[index] = row_s1[index].deadline == s1_q.op.deadline;
      endcase
      match_s1[index] = match_s1[index] && row_s1[index].state == ENT_ARMED;
      free_s1[index]  = is_free(row_s1[index].state);
    end
    rotated_s1 = D'({free_s1, free_s1} >> s1_q.rotate);
  end

  // Running count of free entries from the rotated start, saturated, in a
  // prefix network of log2 D levels
  function automatic logic [PICK_BITS-1:0] add_sat(logic [PICK_BITS-1:0] a,
                                                   logic [PICK_BITS-1:0] b);
    logic [PICK_BITS:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > (PICK_BITS + 1)'(COUNT_SAT)) ? PICK_BITS'(COUNT_SAT) : sum[PICK_BITS-1:0];
  endfunction

  for (genvar level = 0; level <= D_BITS; level++) begin : g_prefix
    logic [D-1:0][PICK_BITS-1:0] count;

    for (genvar index = 0; index < D; index++) begin : g_node
      if (level == 0) begin : g_leaf
        assign count[index] = PICK_BITS'(rotated_s1[index]);
      end else if (index >= ((1 << level) >> 1)) begin : g_add
        assign count[index] = add_sat(
            g_prefix[level-1].count[index], g_prefix[level-1].count[index-((1<<level)>>1)]
        );
      end else begin : g_keep
        assign count[index] = g_prefix[level-1].count[index];
      end
    end
  end

  // Row-independent operands of s2
  logic [D_BITS-1:0] own_rotated_s1;
  logic [     D-1:0] own_before_s1;
  logic [     D-1:0] own_s1;
  logic              stop_handover_s1;

  assign own_rotated_s1   = s1_q.op.offset - s1_q.rotate;
  assign stop_handover_s1 = s1_q.op.kind == OP_STOP && s1_q.op.handover;

  always_comb begin
    for (int index = 0; index < D; index++) begin
      own_before_s1[index] = D_BITS'(index) < own_rotated_s1;
      own_s1[index]        = s1_q.op.offset == D_BITS'(index);
    end
  end

  leaf_entry_t [D-1:0]                row_s2_q;
  status_e                            status_s2_q;
  logic                               start_lost_s2_q;
  logic        [D-1:0]                match_s2_q;
  logic        [D-1:0]                rotated_s2_q;
  logic        [D-1:0][PICK_BITS-1:0] prefix_s2_q;
  logic        [D-1:0]                own_before_s2_q;
  logic        [D-1:0]                own_s2_q;
  logic                               stop_handover_s2_q;

  always_ff @(posedge clk) begin
    if (s1_row) begin
      row_s2_q           <= row_s1;
      status_s2_q        <= status_s1;
      start_lost_s2_q    <= start_lost_s1;
      match_s2_q         <= match_s1;
      rotated_s2_q       <= rotated_s1;
      prefix_s2_q        <= g_prefix[D_BITS].count;
      own_before_s2_q    <= own_before_s1;
      own_s2_q           <= own_s1;
      stop_handover_s2_q <= stop_handover_s1;
    end
  end

  assign s1_fill_read  = s1_valid_q && s1_q.install;
  assign s1_fill_index = s1_q.mshr;
  assign s1_lost_read  = s1_valid_q && s1_q.lost;
  assign s1_lost_index = s1_q.wb;

  // --------------------------------------------------------------------------
  // s2: harvest picks and new row
  // --------------------------------------------------------------------------

  logic [           D-1:0]        pick_rotated;
  logic [HARVEST_TAKE-1:0][D-1:0] pick_onehot;
  logic [           D-1:0]        pick_s2;

  always_comb begin
    for (int index = 0; index < D; index++) begin
      pick_rotated[index] = rotated_s2_q[index] && prefix_s2_q[index] <= PICK_BITS'(HARVEST_TAKE);
      for (int take = 0; take < HARVEST_TAKE; take++) begin
        pick_onehot[take][index] = rotated_s2_q[index]
                                   && prefix_s2_q[index] == PICK_BITS'(take + 1);
      end
    end
    pick_s2 = D'({pick_rotated, pick_rotated} << s2_q.rotate >> D);
  end

  // A STOP with handover reserves its own slot or the first FREE entry from
  // the rotated start, whichever comes first, so slot reuse keeps the same
  // spread as a HARVEST of the block.
  logic [D-1:0] first_free_s2;
  logic         handover_s2;
  logic         handover_own_s2;

  assign first_free_s2   = D'({pick_onehot[0], pick_onehot[0]} << s2_q.rotate >> D);
  assign handover_s2     = stop_handover_s2_q && status_s2_q == ST_OK;
  assign handover_own_s2 = (pick_onehot[0] & own_before_s2_q) == '0;

  leaf_entry_t [D-1:0] row_s2;
  logic        [D-1:0] change_s2;
  logic                stop_ok_s2;

  assign stop_ok_s2 = s2_q.op.kind == OP_STOP && status_s2_q == ST_OK;

  always_comb begin
    row_s2    = row_s2_q;
    change_s2 = '0;
    for (int index = 0; index < D; index++) begin
      unique case (s2_q.op.kind)
        OP_START: begin
          if (own_s2_q[index] && !start_lost_s2_q) begin
            row_s2[index].deadline = s2_q.op.deadline;
            row_s2[index].gen      = s2_q.op.gen;
            row_s2[index].owner    = s2_q.op.owner;
            row_s2[index].state    = ENT_ARMED;
            row_s2[index].tag      = s2_q.op.tag;
            change_s2[index]       = 1'b1;
          end
          // A LOST START keeps its generation in the slot that a fence clear
          // freed, so the next handle of the slot is a new one
          if (own_s2_q[index] && start_lost_s2_q && is_free(row_s2_q[index].state)) begin
            row_s2[index].gen   = s2_q.op.gen;
            row_s2[index].state = ENT_FREE;
            change_s2[index]    = 1'b1;
          end
        end
        OP_STOP: begin
          if (own_s2_q[index] && status_s2_q == ST_OK) begin
            row_s2[index].state = (handover_s2 && handover_own_s2) ? ENT_RESERVED : ENT_FREE;
            change_s2[index]    = 1'b1;
          end
          if (handover_s2 && !handover_own_s2 && first_free_s2[index]) begin
            row_s2[index].state = ENT_RESERVED;
            change_s2[index]    = 1'b1;
          end
        end
        OP_RESTART: begin
          if (own_s2_q[index] && status_s2_q == ST_OK) begin
            row_s2[index].deadline = s2_q.op.deadline;
            change_s2[index]       = 1'b1;
          end
        end
        OP_EXPIRE: begin
          if (match_s2_q[index]) begin
            row_s2[index].state = ENT_FREE;
            change_s2[index]    = 1'b1;
          end
        end
        OP_HARVEST: begin
          if (pick_s2[index]) begin
            row_s2[index].state = ENT_RESERVED;
            change_s2[index]    = 1'b1;
          end
        end
        OP_SWEEP: begin
          if (match_s2_q[index]) begin
            row_s2[index].state = ENT_FREE;
            change_s2[index]    = 1'b1;
          end
        end
        OP_FENCE_CLEAR: begin
          if (row_s2_q[index].state inside {ENT_ARMED, ENT_RESERVED}) begin
            row_s2[index].state = ENT_FREE;
            change_s2[index]    = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  status_e                               status_s3_q;
  logic        [           D-1:0]        change_s3_q;
  logic        [           D-1:0]        match_s3_q;
  logic        [           D-1:0]        pick_s3_q;
  logic        [HARVEST_TAKE-1:0][D-1:0] pick_onehot_s3_q;
  logic                                  stop_ok_s3_q;
  logic                                  start_lost_s3_q;
  logic                                  handover_own_s3_q;

  // The row of a failed writeback arrives from its buffer in s2
  leaf_entry_t [           D-1:0]        lost_row_s2;
  logic        [           D-1:0]        lost_armed_s2;

  always_comb begin
    lost_row_s2 = s2_lost_row;
    for (int index = 0; index < D; index++) begin
      lost_armed_s2[index] = lost_row_s2[index].state == ENT_ARMED;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q && s2_q.install) begin
      row_s3_q <= s2_fill_row;
    end else if (s2_valid_q && s2_q.exec) begin
      row_s3_q <= row_s2;
    end else if (s2_valid_q && s2_q.lost) begin
      row_s3_q <= lost_row_s2;
    end
    if (s2_valid_q) begin
      if (s2_q.fenced) begin
        status_s3_q <= ST_FENCED;
      end else if (s2_q.exec && s2_q.op.kind inside {OP_STOP, OP_RESTART}) begin
        status_s3_q <= status_s2_q;
      end else begin
        status_s3_q <= ST_OK;
      end
      change_s3_q <= change_s2;
      match_s3_q <= s2_q.lost ? lost_armed_s2 : match_s2_q;
      pick_s3_q <= pick_s2;
      pick_onehot_s3_q <= pick_onehot;
      stop_ok_s3_q <= stop_ok_s2;
      start_lost_s3_q <= s2_q.exec && start_lost_s2_q;
      handover_own_s3_q <= handover_own_s2;
    end
  end

  // The entry of a START that met a fence fills every place of its row, and
  // the strobes of its writeback entry select its own
  leaf_entry_t [D-1:0] start_row_s2;

  always_comb begin
    for (int index = 0; index < D; index++) begin
      start_row_s2[index].deadline = s2_q.op.deadline;
      start_row_s2[index].gen      = s2_q.op.gen;
      start_row_s2[index].owner    = s2_q.op.owner;
      start_row_s2[index].state    = ENT_RESERVED;
      start_row_s2[index].tag      = s2_q.op.tag;
    end
  end

  assign wb_write       = s2_valid_q && ((s2_q.install && s2_q.victim_read && s2_q.evict)
                                         || s2_q.start_write);
  assign wb_write_index = s2_q.wb;
  assign wb_write_row = s2_q.start_write ? start_row_s2 : row_s2_q;

  // --------------------------------------------------------------------------
  // s3: write, counts and notices
  // --------------------------------------------------------------------------

  logic                                s3_exec;
  logic                                s3_expire;
  logic                                s3_harvest;
  logic                                s3_harvest_notice;
  logic                                s3_sweep;
  logic                                s3_rebuild;
  logic                                s3_clear;
  logic                                s3_fenced;
  logic                                s3_fence;
  logic                                s3_marker;
  logic                                s3_start;
  logic                                s3_handover;
  logic                                s3_handover_slot;
  logic [      D_BITS-1:0]             handover_offset_s3;
  logic [           D-1:0]             free_s3;
  logic [   FREE_BITS-1:0]             free_count_s3;
  logic [   FREE_BITS-1:0]             match_count_s3;
  logic [   FREE_BITS-1:0]             pick_count_s3;
  logic                                delta_s3;
  logic [HARVEST_TAKE-1:0][D_BITS-1:0] take_offset_s3;

  assign s3_exec = s3_valid_q && s3_q.exec;
  assign s3_expire = s3_exec && s3_q.op.kind == OP_EXPIRE;
  assign s3_harvest = s3_exec && s3_q.op.kind == OP_HARVEST;
  assign s3_sweep = s3_exec && s3_q.op.kind == OP_SWEEP;
  assign s3_rebuild = s3_exec && s3_q.op.kind == OP_REBUILD;
  assign s3_clear = s3_exec && s3_q.op.kind == OP_FENCE_CLEAR;
  assign s3_fenced = s3_valid_q && s3_q.fenced;
  assign s3_fence = s3_valid_q && s3_q.fence;
  assign s3_start = s3_valid_q && s3_q.result && s3_q.op.kind == OP_START;

  // A HARVEST of a fenced block reports that it reserved nothing
  assign s3_harvest_notice = s3_harvest || (s3_fenced && s3_q.op.kind == OP_HARVEST);

  // Markers of a fenced EXPIRE, START or RESTART travel alone
  assign s3_marker = s3_fenced && (s3_q.op.kind == OP_EXPIRE
                                   || (s3_q.op.gate && s3_q.op.kind inside {OP_START, OP_RESTART}));

  // A STOP with handover returns its credit with every result. It brings a
  // slot only when it executed and succeeded, never from a fenced block.
  assign s3_handover = s3_valid_q && s3_q.result && s3_q.op.kind == OP_STOP && s3_q.op.handover;
  assign s3_handover_slot = s3_handover && s3_exec && !s3_fenced && stop_ok_s3_q;

  always_comb begin
    free_count_s3  = '0;
    match_count_s3 = '0;
    pick_count_s3  = '0;
    for (int index = 0; index < D; index++) begin
      free_s3[index] = is_free(row_s3_q[index].state);
      free_count_s3  = free_count_s3 + FREE_BITS'(free_s3[index]);
      match_count_s3 = match_count_s3 + FREE_BITS'(match_s3_q[index]);
      pick_count_s3  = pick_count_s3 + FREE_BITS'(pick_s3_q[index]);
    end
    for (int take = 0; take < HARVEST_TAKE; take++) begin
      logic [D_BITS-1:0] rotated_index;
      rotated_index = '0;
      for (int index = 0; index < D; index++) begin
        if (pick_onehot_s3_q[take][index]) begin
          rotated_index = rotated_index | D_BITS'(index);
        end
      end
      take_offset_s3[take] = rotated_index + s3_q.rotate;
    end
    handover_offset_s3 = handover_own_s3_q ? s3_q.op.offset : take_offset_s3[0];
  end

  always_comb begin
    unique case (1'b1)
      s3_harvest:              delta_s3 = pick_count_s3 != '0;
      s3_expire:               delta_s3 = match_count_s3 != '0;
      s3_sweep:                delta_s3 = match_count_s3 != '0;
      s3_exec && stop_ok_s3_q: delta_s3 = !s3_q.op.handover;
      default:                 delta_s3 = 1'b0;
    endcase
  end

  assign dirty_valid = s3_exec;
  assign dirty_line  = s3_q.line;
  assign dirty_set   = change_s3_q;

  // START delivered as LOST, by a fence or by a slot a fence clear freed
  assign single_push = s3_start && (s3_fenced || (s3_exec && start_lost_s3_q));
  assign start_leave = s3_start && !single_push;

  always_comb begin
    single.slot     = SLOT_BITS'({s3_q.op.block, s3_q.op.offset});
    single.gen      = s3_q.op.gen;
    single.owner    = s3_q.op.owner;
    single.deadline = s3_q.op.deadline;
    single.tag      = s3_q.op.tag;
  end

  // --------------------------------------------------------------------------
  // Reduction input
  // --------------------------------------------------------------------------

  always_comb begin
    for (int index = 0; index < D; index++) begin
      reduce_armed[index]    = row_s3_q[index].state == ENT_ARMED;
      reduce_deadline[index] = row_s3_q[index].deadline;
    end
  end

  // A newly fenced block sends an invalid minimum with upd set, so expiry
  // never waits on it. An EXPIRE that parks hides its block the same way,
  // so the next block of its deadline can rise to the root during the fill.
  // An executed EXPIRE and a REBUILD send their minimum even when unchanged,
  // which ends any hide.
  logic s3_hide;

  assign s3_hide = s3_valid_q && s3_q.result && s3_q.result_code == RES_PARKED
                   && s3_q.op.kind == OP_EXPIRE;

  assign reduce_valid = s3_write || s3_marker || s3_fence || s3_hide;
  assign reduce_side.fill = s3_q.install;
  assign reduce_side.marker = !s3_write;
  assign reduce_side.force_upd = s3_fence || s3_rebuild || s3_expire || s3_hide;
  assign reduce_side.clear_min = !s3_write || s3_q.clear_fill;
  assign reduce_side.line = s3_q.line;
  assign reduce_side.block = s3_q.op.block;
  assign reduce_side.pop = (s3_exec || s3_fenced) && s3_q.op.kind == OP_EXPIRE;
  assign reduce_side.gate = (s3_exec || s3_fenced) && s3_q.op.gate
                            && s3_q.op.kind inside {OP_START, OP_RESTART};
  assign reduce_side.gate_id = s3_q.op.gate_id;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  assign event_load = (s3_expire || s3_clear || (s3_valid_q && s3_q.lost)) && match_s3_q != '0;
  assign event_mask = match_s3_q;
  assign event_row = row_s3_q;
  assign event_block = s3_q.op.block;
  assign event_lost = !s3_expire;
  assign events_none = s3_valid_q && s3_q.reserve && !event_load;

  // --------------------------------------------------------------------------
  // Result and notices
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lcache_order_result_valid  <= 1'b0;
      lcache_order_fill_valid    <= 1'b0;
      lcache_alloc_harvest_valid <= 1'b0;
      lcache_alloc_count_valid   <= 1'b0;
      lcache_alloc_fence_valid   <= 1'b0;
      lcache_csr_err_valid       <= 1'b0;
    end else begin
      lcache_order_result_valid  <= s3_valid_q && s3_q.result;
      lcache_order_fill_valid    <= s3_valid_q && (s3_q.install || s3_q.drop) && s3_q.notice;
      lcache_alloc_harvest_valid <= s3_harvest_notice || s3_handover;
      lcache_alloc_count_valid   <= delta_s3;
      lcache_alloc_fence_valid   <= s3_fence || s3_clear;
      lcache_csr_err_valid       <= s3_fence;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      lcache_order_result.win    <= s3_q.op.win;
      lcache_order_result.result <= s3_q.result_code;
      lcache_order_result.status <= status_s3_q;
      lcache_order_result.freed  <= s3_sweep ? match_count_s3 : '0;
      lcache_order_fill.block    <= s3_q.op.block;
      lcache_alloc_harvest.handover <= s3_handover;
      lcache_alloc_harvest.block    <= s3_q.op.block;
      for (int take = 0; take < HARVEST_TAKE; take++) begin
        lcache_alloc_harvest.valid[take]  <= s3_harvest && pick_onehot_s3_q[take] != '0;
        lcache_alloc_harvest.offset[take] <= take_offset_s3[take];
        lcache_alloc_harvest.gen[take]    <= row_s3_q[take_offset_s3[take]].gen;
      end
      if (s3_handover) begin
        lcache_alloc_harvest.valid     <= HARVEST_TAKE'(s3_handover_slot);
        lcache_alloc_harvest.offset[0] <= handover_offset_s3;
        lcache_alloc_harvest.gen[0]    <= row_s3_q[handover_offset_s3].gen;
      end
      lcache_alloc_count.block <= s3_q.op.block;
      lcache_alloc_count.dec <= s3_harvest;
      lcache_alloc_count.amount <= s3_harvest ? pick_count_s3
                                 : (s3_expire || s3_sweep) ? match_count_s3 : FREE_BITS'(1);
      lcache_alloc_fence.block <= s3_q.op.block;
      lcache_alloc_fence.fenced <= !s3_clear;
      lcache_alloc_fence.free_count <= s3_clear ? free_count_s3 : '0;
      lcache_csr_err.kind <= s3_q.lost ? ERR_WRITEBACK : ERR_FILL;
      lcache_csr_err.addr <= block_addr(leaf_base, s3_q.op.block);
      lcache_csr_err.owner_known <= 1'b0;
      lcache_csr_err.owner <= '0;
    end
  end

  // Evictions are reported as an item leaves s0 and changes of a line as it
  // leaves s3. The two fall in alternate cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lcache_alloc_line_valid <= 1'b0;
      lcache_alloc_line       <= '0;
    end else begin
      lcache_alloc_line_valid <= (s0_valid && s0_item.evict)
                                 || (s3_valid_q && (s3_q.install || delta_s3 || s3_clear));
      if (s0_valid && s0_item.evict) begin
        lcache_alloc_line.line       <= s0_item.line;
        lcache_alloc_line.resident   <= 1'b0;
        lcache_alloc_line.block      <= s0_item.evict_block;
        lcache_alloc_line.free_count <= '0;
      end else if (s3_valid_q) begin
        lcache_alloc_line.line       <= s3_q.line;
        lcache_alloc_line.resident   <= 1'b1;
        lcache_alloc_line.block      <= s3_q.op.block;
        lcache_alloc_line.free_count <= s3_q.clear_fill ? '0 : free_count_s3;
      end
    end
  end

endmodule
