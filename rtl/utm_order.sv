// ============================================================================
// utm_order.sv
// Operation window between commands and the leaf cache
// ============================================================================

module utm_order
  import utm_pkg::*;
  import utm_order_pkg::*;
#(
    // entries open to commands, sweeps and harvests beyond the held one
    parameter int unsigned SHARED_ENTRIES = WIN_COMMAND,
    // entries held for EXPIREs
    parameter int unsigned EXPIRE_ENTRIES = WIN_EXPIRE
) (
    input logic clk,
    input logic rst_n,

    // commands and completions
    input  logic        ingress_order_cmd_valid,
    output logic        order_ingress_cmd_ready,
    input  win_cmd_t    ingress_order_cmd,
    output logic        order_ingress_cpl_valid,
    output completion_t order_ingress_cpl,

    // expiry and pop gate
    input  logic         root_order_expire_valid,
    output logic         order_root_expire_ready,
    input  expire_req_t  root_order_expire,
    output logic         order_root_retire_valid,
    output gate_retire_t order_root_retire,

    // allocator
    input  logic         alloc_order_stash_valid,
    input  stash_slot_t  alloc_order_stash,
    output logic         order_alloc_stash_take,
    input  logic         alloc_order_full,
    input  logic         alloc_order_harvest_valid,
    output logic         order_alloc_harvest_ready,
    input  harvest_req_t alloc_order_harvest,

    // leaf cache
    output logic         order_lcache_op_valid,
    input  logic         lcache_order_op_ready,
    output leaf_op_t     order_lcache_op,
    input  logic         lcache_order_result_valid,
    input  leaf_result_t lcache_order_result,
    input  logic         lcache_order_fill_valid,
    input  fill_notice_t lcache_order_fill,

    // fence clear
    input  logic         csr_order_fence_valid,
    output logic         order_csr_fence_ready,
    input  fence_clear_t csr_order_fence,

    // sweep
    input  logic        sweep_order_op_valid,
    output logic        order_sweep_op_ready,
    input  sweep_op_t   sweep_order_op,
    output logic        order_sweep_done_valid,
    output sweep_done_t order_sweep_done
);

  // --------------------------------------------------------------------------
  // Entry layout
  // --------------------------------------------------------------------------

  // Shared entries come first, then the EXPIRE entries, the held HARVEST
  // entry and the held FENCE_CLEAR entry.
  localparam int unsigned ENTRIES = SHARED_ENTRIES + EXPIRE_ENTRIES + WIN_HARVEST + WIN_FENCE;
  localparam int unsigned EXPIRE_FIRST = SHARED_ENTRIES;
  localparam int unsigned HARVEST_HELD = SHARED_ENTRIES + EXPIRE_ENTRIES;
  localparam int unsigned FENCE_HELD = SHARED_ENTRIES + EXPIRE_ENTRIES + WIN_HARVEST;
  localparam int unsigned WAIT_BITS = $clog2(SHARED_ENTRIES + 1);
  localparam int unsigned HCOUNT_BITS = $clog2(HARVEST_MAX + 1);
  localparam int unsigned SCOUNT_BITS = $clog2(WIN_SWEEP + 1);
  localparam int unsigned CREDIT_BITS = $clog2(HANDOVER_MAX + 1);

  // sources that join a block's order, in window order within one cycle
  localparam int unsigned SOURCES = 6;
  localparam int unsigned SRC_EXPIRE = 0;
  localparam int unsigned SRC_CMD = 1;
  localparam int unsigned SRC_TAKE = 2;
  localparam int unsigned SRC_HARVEST = 3;
  localparam int unsigned SRC_FENCE = 4;
  localparam int unsigned SRC_SWEEP = 5;

  if (ENTRIES > (1 << WIN_BITS)) begin : g_bad_window
    $error("window entries do not fit WIN_BITS");
  end

  typedef logic [WIN_BITS-1:0] index_t;

  function automatic logic [ENTRIES-1:0] one_hot(index_t index);
    one_hot = '0;
    one_hot[index] = 1'b1;
  endfunction

  function automatic index_t encode(logic [ENTRIES-1:0] vector);
    encode = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (vector[i]) encode |= index_t'(i);
    end
  endfunction

  // The fills are parallel prefix ORs, log2(ENTRIES) gates deep, because a
  // priority loop becomes a chain as long as the window.
  function automatic logic [ENTRIES-1:0] fill_up(logic [ENTRIES-1:0] vector);
    fill_up = vector;
    for (int shift = 1; shift < ENTRIES; shift *= 2) begin
      fill_up |= fill_up << shift;
    end
  endfunction

  function automatic logic [ENTRIES-1:0] fill_down(logic [ENTRIES-1:0] vector);
    fill_down = vector;
    for (int shift = 1; shift < ENTRIES; shift *= 2) begin
      fill_down |= fill_down >> shift;
    end
  endfunction

  function automatic logic [ENTRIES-1:0] lowest(logic [ENTRIES-1:0] vector);
    return vector & ~(fill_up(vector) << 1);
  endfunction

  function automatic logic [ENTRIES-1:0] highest(logic [ENTRIES-1:0] vector);
    return vector & ~(fill_down(vector) >> 1);
  endfunction

  // window state, named here for the bound checkers
  logic          [ENTRIES-1:0]                 valid_q;
  win_state_e    [ENTRIES-1:0]                 state_q;
  logic          [ENTRIES-1:0]                 replay_q;
  logic          [ENTRIES-1:0]                 retried_q;
  logic          [ENTRIES-1:0]                 merged_q;
  logic          [ENTRIES-1:0]                 cpl_pend_q;
  logic          [ENTRIES-1:0]                 merge_pend_q;
  win_entry_t    [ENTRIES-1:0]                 entry_q;
  logic          [ENTRIES-1:0][BLOCK_BITS-1:0] block_q;
  status_e       [ENTRIES-1:0]                 status_q;
  win_cpl_slot_t [ENTRIES-1:0]                 merge_slot_q;
  op_e           [ENTRIES-1:0]                 kind_q;
  logic          [ENTRIES-1:0]                 release_vector;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      kind_q[i] = entry_q[i].kind;
    end
  end

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------

  logic   [EXPIRE_ENTRIES-1:0] expire_free;
  logic   [EXPIRE_ENTRIES-1:0] expire_pick;
  logic                        held_harvest_free;
  logic   [SHARED_ENTRIES-1:0] free_next;
  logic   [SHARED_ENTRIES-1:0] free_first_next;
  logic   [SHARED_ENTRIES-1:0] free_last_next;
  logic   [SHARED_ENTRIES-1:0] free_first_q;
  logic   [SHARED_ENTRIES-1:0] free_last_q;
  index_t                      free_first_index_q;
  logic                        free_any_q;
  logic                        free_two_q;
  logic                        harvest_shared;
  index_t                      cmd_index;
  logic   [       ENTRIES-1:0] cmd_vector;
  logic   [       ENTRIES-1:0] expire_vector;
  logic   [       ENTRIES-1:0] harvest_vector;
  logic   [   HCOUNT_BITS-1:0] harvest_count_q;
  logic   [   SCOUNT_BITS-1:0] sweep_count_q;
  logic                        sweep_turn_q;
  logic                        sweep_room;
  logic                        cmd_yield;
  logic                        sweep_yield;
  logic   [   CREDIT_BITS-1:0] credit_count_q;
  logic                        credit_use_q;
  logic   [   CREDIT_BITS-1:0] credit_now;
  logic                        harvest_behind_clear;

  assign expire_free = ~valid_q[EXPIRE_FIRST+:EXPIRE_ENTRIES];
  assign held_harvest_free = !valid_q[HARVEST_HELD];

  // Commands and sweeps compete for the first free shared entry and take
  // turns when both are offered, so neither can starve the other.
  assign sweep_room = sweep_count_q < SCOUNT_BITS'(WIN_SWEEP);
  assign cmd_yield = sweep_turn_q && sweep_order_op_valid && sweep_room;
  assign sweep_yield = !sweep_turn_q && ingress_order_cmd_valid;

  assign order_ingress_cmd_ready = free_any_q && !cmd_yield;
  assign order_sweep_op_ready = free_any_q && sweep_room && !sweep_yield;
  assign order_root_expire_ready = |expire_free;
  assign order_csr_fence_ready = !valid_q[FENCE_HELD];

  // A handover credit takes no entry and waits in the credit count. A
  // HARVEST of a block whose FENCE_CLEAR is in the window waits until the
  // clear has left. Behind the clear it could reserve a slot that the clear
  // freed while a START ordered behind both still holds it, and the
  // allocator, which stops counting it at the fence notice, would get slots
  // that no stash room was kept for.
  assign harvest_behind_clear = valid_q[FENCE_HELD]
                                && block_q[FENCE_HELD] == alloc_order_harvest.block;

  assign order_alloc_harvest_ready = alloc_order_harvest.handover
                                     ? credit_now < CREDIT_BITS'(HANDOVER_MAX)
                                     : harvest_count_q < HCOUNT_BITS'(HARVEST_MAX)
                                       && (held_harvest_free || free_two_q)
                                       && !harvest_behind_clear;

  assign cmd_index = free_first_index_q;
  assign cmd_vector = ENTRIES'(free_first_q);
  assign expire_pick = expire_free & ~(expire_free - 1'b1);
  assign expire_vector = ENTRIES'(expire_pick) << EXPIRE_FIRST;
  assign harvest_vector = held_harvest_free ? one_hot(
      index_t'(HARVEST_HELD)
  ) : ENTRIES'(free_last_q);

  logic                   cmd_fire;
  logic                   expire_fire;
  logic                   harvest_fire;
  logic                   fence_fire;
  logic                   sweep_fire;
  logic                   credit_fire;
  logic                   cmd_start;
  logic                   cmd_restart;
  logic                   cmd_take;
  logic                   cmd_wait;
  logic   [SLOT_BITS-1:0] cmd_slot;
  logic   [SLOT_BITS-1:0] stash_slot;
  logic                   take_fire;
  logic                   full_fire;
  index_t                 wait_head;
  logic                   wait_empty;
  logic                   cand_any_s1;

  assign cmd_fire = ingress_order_cmd_valid && order_ingress_cmd_ready;
  assign expire_fire = root_order_expire_valid && order_root_expire_ready;
  assign harvest_fire = alloc_order_harvest_valid && order_alloc_harvest_ready
                        && !alloc_order_harvest.handover;
  assign credit_fire = alloc_order_harvest_valid && order_alloc_harvest_ready
                       && alloc_order_harvest.handover;
  assign fence_fire = csr_order_fence_valid && order_csr_fence_ready;
  assign sweep_fire = sweep_order_op_valid && order_sweep_op_ready;
  assign cmd_start = ingress_order_cmd.opcode == OPC_START;
  assign cmd_restart = ingress_order_cmd.opcode == OPC_RESTART;
  assign cmd_slot = ingress_order_cmd.handle.slot[SLOT_BITS-1:0];
  assign stash_slot = alloc_order_stash.slot;

  // A START takes the stash head at entry only when no older START waits.
  assign cmd_take = cmd_fire && cmd_start && wait_empty && alloc_order_stash_valid;
  assign cmd_wait = cmd_fire && cmd_start && !cmd_take;
  assign take_fire = !wait_empty && alloc_order_stash_valid;

  // FULL retires its gate entry, so it yields the retire port to a merge.
  assign full_fire = !wait_empty && !alloc_order_stash_valid && alloc_order_full && !cand_any_s1;

  assign order_alloc_stash_take = cmd_take || take_fire;

  // The first and last free shared entries are found a cycle ahead, from the
  // entries free now less those taken now. An entry released in this cycle
  // can therefore be taken two cycles later, not one.
  assign harvest_shared = harvest_fire && !held_harvest_free;

  assign free_next = ~valid_q[SHARED_ENTRIES-1:0]
                     & ~((cmd_fire || sweep_fire) ? free_first_q : '0)
                     & ~(harvest_shared ? free_last_q : '0);
  assign free_first_next = SHARED_ENTRIES'(lowest(ENTRIES'(free_next)));
  assign free_last_next = SHARED_ENTRIES'(highest(ENTRIES'(free_next)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_first_q       <= SHARED_ENTRIES'(1);
      free_last_q        <= SHARED_ENTRIES'(1) << (SHARED_ENTRIES - 1);
      free_first_index_q <= '0;
      free_any_q         <= 1'b1;
      free_two_q         <= 1'(SHARED_ENTRIES > 1);
    end else begin
      free_first_q       <= free_first_next;
      free_last_q        <= free_last_next;
      free_first_index_q <= encode(ENTRIES'(free_first_next));
      free_any_q         <= |free_next;
      free_two_q         <= |(free_next & ~free_first_next);
    end
  end

  // --------------------------------------------------------------------------
  // Waiting STARTs
  // --------------------------------------------------------------------------

  index_t [SHARED_ENTRIES-1:0] wait_fifo_q;
  logic   [     WAIT_BITS-1:0] wait_head_q;
  logic   [     WAIT_BITS-1:0] wait_tail_q;
  logic   [     WAIT_BITS-1:0] wait_count_q;
  logic                        wait_push;
  logic                        wait_pop;

  assign wait_push  = cmd_wait;
  assign wait_pop   = take_fire || full_fire;
  assign wait_empty = wait_count_q == '0;

  function automatic logic [WAIT_BITS-1:0] wait_next(logic [WAIT_BITS-1:0] pointer);
    return (pointer == WAIT_BITS'(SHARED_ENTRIES - 1)) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (wait_push) begin
      wait_fifo_q[wait_tail_q] <= cmd_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_head_q  <= '0;
      wait_tail_q  <= '0;
      wait_count_q <= '0;
    end else begin
      if (wait_push) begin
        wait_tail_q <= wait_next(wait_tail_q);
      end
      if (wait_pop) begin
        wait_head_q <= wait_next(wait_head_q);
      end
      if (wait_push != wait_pop) begin
        wait_count_q <= wait_push ? wait_count_q + 1'b1 : wait_count_q - 1'b1;
      end
    end
  end

  // The head entry and its one-hot vector are kept in registers, because a
  // take enters the block order and the tail marks in its own cycle.
  index_t               wait_head_index_q;
  logic   [ENTRIES-1:0] wait_head_vector_q;
  index_t               wait_second;
  logic                 wait_load_second;
  logic                 wait_load_cmd;

  assign wait_second      = wait_fifo_q[wait_next(wait_head_q)];
  assign wait_load_second = wait_pop && wait_count_q > WAIT_BITS'(1);
  assign wait_load_cmd    = wait_push && (wait_empty || wait_pop && wait_count_q == WAIT_BITS'(1));
  assign wait_head        = wait_head_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_head_index_q  <= '0;
      wait_head_vector_q <= '0;
    end else if (wait_load_second) begin
      wait_head_index_q  <= wait_second;
      wait_head_vector_q <= one_hot(wait_second);
    end else if (wait_load_cmd) begin
      wait_head_index_q  <= cmd_index;
      wait_head_vector_q <= cmd_vector;
    end
  end

  // --------------------------------------------------------------------------
  // Block order
  // --------------------------------------------------------------------------

  logic [SOURCES-1:0][   ENTRIES-1:0] enter;
  logic [SOURCES-1:0][BLOCK_BITS-1:0] enter_block;
  logic [SOURCES-1:0][   ENTRIES-1:0] enter_same;
  logic [SOURCES-1:0][   SOURCES-1:0] enter_cross;
  logic [ENTRIES-1:0]                 take_hit;
  logic [ENTRIES-1:0]                 full_hit;

  assign take_hit = take_fire ? wait_head_vector_q : '0;
  assign full_hit = full_fire ? wait_head_vector_q : '0;

  assign enter[SRC_EXPIRE] = expire_fire ? expire_vector : '0;
  assign enter[SRC_CMD] = (cmd_fire && !cmd_wait) ? cmd_vector : '0;
  assign enter[SRC_TAKE] = take_hit;
  assign enter[SRC_HARVEST] = harvest_fire ? harvest_vector : '0;
  assign enter[SRC_FENCE] = fence_fire ? one_hot(index_t'(FENCE_HELD)) : '0;
  assign enter[SRC_SWEEP] = sweep_fire ? cmd_vector : '0;

  assign enter_block[SRC_EXPIRE] = root_order_expire.block;
  assign enter_block[SRC_CMD]     = cmd_start ? stash_slot[SLOT_BITS-1:D_BITS]
                                              : cmd_slot[SLOT_BITS-1:D_BITS];
  assign enter_block[SRC_TAKE] = stash_slot[SLOT_BITS-1:D_BITS];
  assign enter_block[SRC_HARVEST] = alloc_order_harvest.block;
  assign enter_block[SRC_FENCE] = csr_order_fence.block;
  assign enter_block[SRC_SWEEP] = sweep_order_op.block;

  // --------------------------------------------------------------------------
  // RESTART merge and gate retirement
  // --------------------------------------------------------------------------

  logic          [ENTRIES-1:0] cand_s1;
  logic          [ENTRIES-1:0] merge_kill;
  logic          [ENTRIES-1:0] merge_new;
  logic          [ENTRIES-1:0] hold_s1;
  win_cpl_slot_t               cand_slot;

  utm_order_merge #(
      .ENTRIES   (ENTRIES),
      .SOURCES   (SOURCES),
      .SRC_EXPIRE(SRC_EXPIRE),
      .SRC_CMD   (SRC_CMD)
  ) u_merge (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .enter                  (enter),
      .enter_same             (enter_same),
      .enter_cross            (enter_cross),
      .cmd_fire               (cmd_fire),
      .cmd_restart            (cmd_restart),
      .cmd_wait               (cmd_wait),
      .cmd_vector             (cmd_vector),
      .cmd_index              (cmd_index),
      .cmd_gen                (ingress_order_cmd.handle.gen),
      .cmd_offset             (cmd_slot[D_BITS-1:0]),
      .cmd_owner              (ingress_order_cmd.owner),
      .full_fire              (full_fire),
      .full_gate_id           (entry_q[wait_head].gate_id),
      .valid                  (valid_q),
      .state                  (state_q),
      .replay                 (replay_q),
      .retried                (retried_q),
      .merged                 (merged_q),
      .entry                  (entry_q),
      .cand_s1                (cand_s1),
      .cand_any_s1            (cand_any_s1),
      .cand_slot              (cand_slot),
      .merge_kill             (merge_kill),
      .merge_new              (merge_new),
      .hold_s1                (hold_s1),
      .order_root_retire_valid(order_root_retire_valid),
      .order_root_retire      (order_root_retire)
  );

  // --------------------------------------------------------------------------
  // Results and fill notices
  // --------------------------------------------------------------------------

  logic [ENTRIES-1:0] result_hit;
  logic [ENTRIES-1:0] result_done;
  logic [ENTRIES-1:0] result_parked;
  logic [ENTRIES-1:0] result_retry;
  logic               fill_valid_q;
  logic [ENTRIES-1:0] fill_hit_q;
  logic [ENTRIES-1:0] fill_ready;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      result_hit[i] = lcache_order_result_valid && lcache_order_result.win == index_t'(i);
    end
  end

  assign result_done   = lcache_order_result.result == RES_DONE ? result_hit : '0;
  assign result_parked = lcache_order_result.result == RES_PARKED ? result_hit : '0;
  assign result_retry  = lcache_order_result.result == RES_RETRY ? result_hit : '0;

  // The block compare of a fill notice takes its own cycle. A PARKED result
  // that arrives with the notice is therefore already recorded when it lands.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= lcache_order_fill_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lcache_order_fill_valid) begin
      for (int i = 0; i < ENTRIES; i++) begin
        fill_hit_q[i] <= block_q[i] == lcache_order_fill.block;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      fill_ready[i] = fill_valid_q && fill_hit_q[i] && state_q[i] == WS_PARKED;
    end
  end

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  logic [ENTRIES-1:0] issuable;
  logic [ENTRIES-1:0] waiting;
  logic [ENTRIES-1:0] in_flight;
  logic [ENTRIES-1:0] event_kind;
  logic [ENTRIES-1:0] pick;
  logic               pick_any;
  logic [ENTRIES-1:0] pick_command;
  logic [ENTRIES-1:0] pick_expire;
  logic               expire_any;
  logic [ENTRIES-1:0] issue;
  logic [ENTRIES-1:0] buffer_head;
  logic [        1:0] buffer_count;
  logic               credit_use;

  // An entry waits at the leaf from issue to its last result. Entries that
  // are not yet issued, or parked, hold back the younger ones of their block.
  // An entry answered RES_PARKED or RES_RETRY in this cycle already holds
  // back its block, because a younger operation picked now reaches the leaf
  // cache after that answer.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      issuable[i] = valid_q[i] && state_q[i] == WS_IDLE && !hold_s1[i];
      waiting[i]    = valid_q[i] && (state_q[i] == WS_IDLE || state_q[i] == WS_PARKED
                                     || result_parked[i] || result_retry[i]);
      in_flight[i] = valid_q[i] && state_q[i] == WS_ISSUED;
      event_kind[i] = entry_q[i].kind == OP_EXPIRE || entry_q[i].kind == OP_FENCE_CLEAR;
    end
  end

  utm_order_deps #(
      .ENTRIES       (ENTRIES),
      .SOURCES       (SOURCES),
      .EXPIRE_FIRST  (EXPIRE_FIRST),
      .EXPIRE_ENTRIES(EXPIRE_ENTRIES)
  ) u_deps (
      .clk         (clk),
      .rst_n       (rst_n),
      .enter       (enter),
      .enter_block (enter_block),
      .entry_block (block_q),
      .enter_same  (enter_same),
      .enter_cross (enter_cross),
      .issuable    (issuable),
      .waiting     (waiting),
      .in_flight   (in_flight),
      .retried     (retried_q),
      .event_kind  (event_kind),
      .buffer_head (buffer_head),
      .buffer_count(buffer_count),
      .pick        (pick),
      .pick_any    (pick_any),
      .pick_command(pick_command),
      .pick_expire (pick_expire),
      .expire_any  (expire_any)
  );

  utm_order_issue #(
      .ENTRIES(ENTRIES)
  ) u_issue (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pick                 (pick),
      .pick_any             (pick_any),
      .pick_command         (pick_command),
      .pick_expire          (pick_expire),
      .expire_any           (expire_any),
      .entry                (entry_q),
      .entry_block          (block_q),
      .replay               (replay_q),
      .credit_count         (credit_now),
      .issue                (issue),
      .credit_use           (credit_use),
      .buffer_head          (buffer_head),
      .buffer_count         (buffer_count),
      .order_lcache_op_valid(order_lcache_op_valid),
      .lcache_order_op_ready(lcache_order_op_ready),
      .order_lcache_op      (order_lcache_op)
  );

  // The credit taken by an issue is subtracted a cycle later, because the
  // take comes out of the pick at the end of the cycle.
  assign credit_now = credit_count_q - CREDIT_BITS'(credit_use_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= '0;
      credit_use_q   <= 1'b0;
    end else begin
      credit_use_q <= credit_use;
      if (credit_fire || credit_use_q) begin
        credit_count_q <= credit_now + CREDIT_BITS'(credit_fire);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  logic       [ENTRIES-1:0] cpl_send;
  logic       [ENTRIES-1:0] merge_send;
  logic       [ENTRIES-1:0] alloc_cmd;
  logic       [ENTRIES-1:0] alloc_expire;
  logic       [ENTRIES-1:0] alloc_harvest;
  logic       [ENTRIES-1:0] alloc_fence;
  logic       [ENTRIES-1:0] alloc_sweep;
  win_entry_t               cmd_entry;

  assign alloc_cmd = cmd_fire ? cmd_vector : '0;

  // A waiting START keeps a zero handle until it takes its slot
  always_comb begin
    cmd_entry.kind = cmd_start ? OP_START : cmd_restart ? OP_RESTART : OP_STOP;
    cmd_entry.offset = cmd_wait ? '0 : cmd_take ? stash_slot[D_BITS-1:0] : cmd_slot[D_BITS-1:0];
    cmd_entry.gen = cmd_wait ? '0 : cmd_take ? alloc_order_stash.gen : ingress_order_cmd.handle.gen;
    cmd_entry.owner = ingress_order_cmd.owner;
    cmd_entry.deadline = ingress_order_cmd.deadline;
    cmd_entry.tag = ingress_order_cmd.tag;
    cmd_entry.gate_id = ingress_order_cmd.gate_id;
    cmd_entry.port = ingress_order_cmd.port;
    cmd_entry.rob = ingress_order_cmd.rob;
  end
  assign alloc_expire  = enter[SRC_EXPIRE];
  assign alloc_harvest = enter[SRC_HARVEST];
  assign alloc_fence   = enter[SRC_FENCE];
  assign alloc_sweep   = enter[SRC_SWEEP];

  utm_order_entries #(
      .ENTRIES   (ENTRIES),
      .SOURCES   (SOURCES),
      .SRC_EXPIRE(SRC_EXPIRE),
      .SRC_CMD   (SRC_CMD),
      .SRC_TAKE  (SRC_TAKE),
      .SRC_HARVEST(SRC_HARVEST),
      .SRC_FENCE (SRC_FENCE),
      .SRC_SWEEP (SRC_SWEEP)
  ) u_entries (
      .clk            (clk),
      .rst_n          (rst_n),
      .enter_block    (enter_block),
      .alloc_cmd      (alloc_cmd),
      .alloc_expire   (alloc_expire),
      .alloc_harvest  (alloc_harvest),
      .alloc_fence    (alloc_fence),
      .alloc_sweep    (alloc_sweep),
      .cmd_take       (cmd_take),
      .cmd_wait       (cmd_wait),
      .cmd_entry      (cmd_entry),
      .stash_offset   (stash_slot[D_BITS-1:0]),
      .stash_gen      (alloc_order_stash.gen),
      .expire_deadline(root_order_expire.deadline),
      .sweep_kind     (sweep_order_op.kind),
      .sweep_owner    (sweep_order_op.owner),
      .take_hit       (take_hit),
      .full_hit       (full_hit),
      .issue          (issue),
      .result_done    (result_done),
      .result_parked  (result_parked),
      .result_retry   (result_retry),
      .result_status  (lcache_order_result.status),
      .fill_ready     (fill_ready),
      .merge_kill     (merge_kill),
      .merge_new      (merge_new),
      .merge_slot     (cand_slot),
      .cpl_send       (cpl_send),
      .merge_send     (merge_send),
      .valid_q        (valid_q),
      .state_q        (state_q),
      .replay_q       (replay_q),
      .retried_q      (retried_q),
      .merged_q       (merged_q),
      .cpl_pend_q     (cpl_pend_q),
      .merge_pend_q   (merge_pend_q),
      .entry_q        (entry_q),
      .block_q        (block_q),
      .status_q       (status_q),
      .merge_slot_q   (merge_slot_q),
      .release_entry  (release_vector)
  );

  // --------------------------------------------------------------------------
  // Completions
  // --------------------------------------------------------------------------

  utm_order_cpl #(
      .ENTRIES(ENTRIES)
  ) u_cpl (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cpl_pend               (cpl_pend_q),
      .merge_pend             (merge_pend_q),
      .entry                  (entry_q),
      .entry_block            (block_q),
      .status                 (status_q),
      .merge_slot             (merge_slot_q),
      .cpl_send               (cpl_send),
      .merge_send             (merge_send),
      .order_ingress_cpl_valid(order_ingress_cpl_valid),
      .order_ingress_cpl      (order_ingress_cpl)
  );

  // --------------------------------------------------------------------------
  // Harvest and sweep counts
  // --------------------------------------------------------------------------

  logic harvest_done;
  logic sweep_done;
  logic sweep_release;

  // A sweep entry counts until it leaves the window, one cycle after its
  // result, so that the window never holds more than WIN_SWEEP of them.
  always_comb begin
    harvest_done  = 1'b0;
    sweep_done    = 1'b0;
    sweep_release = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      harvest_done |= result_done[i] && kind_q[i] == OP_HARVEST;
      sweep_done |= result_done[i] && (kind_q[i] == OP_SWEEP || kind_q[i] == OP_REBUILD);
      sweep_release |= valid_q[i] && release_vector[i]
                       && (kind_q[i] == OP_SWEEP || kind_q[i] == OP_REBUILD);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      harvest_count_q <= '0;
    end else if (harvest_fire != harvest_done) begin
      harvest_count_q <= harvest_fire ? harvest_count_q + 1'b1 : harvest_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_count_q <= '0;
    end else if (sweep_fire != sweep_release) begin
      sweep_count_q <= sweep_fire ? sweep_count_q + 1'b1 : sweep_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_turn_q <= 1'b0;
    end else if (sweep_fire || cmd_fire) begin
      sweep_turn_q <= !sweep_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_sweep_done_valid <= 1'b0;
    end else begin
      order_sweep_done_valid <= sweep_done;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_done) begin
      order_sweep_done.fenced <= lcache_order_result.status == ST_FENCED;
      order_sweep_done.freed  <= lcache_order_result.freed;
    end
  end

endmodule
