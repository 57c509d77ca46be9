// ============================================================================
// utm_order.sv
// Operation window between commands and the leaf cache
// ============================================================================

module utm_order
  import utm_pkg::*;
#(
    // entries open to commands, sweeps and harvests beyond the held one
    parameter int unsigned SHARED_ENTRIES = WINDOW - WIN_EXPIRE - WIN_HARVEST - WIN_FENCE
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

  // Shared entries come first, then the two EXPIRE entries, the held
  // HARVEST entry and the held FENCE_CLEAR entry.
  localparam int unsigned ENTRIES = SHARED_ENTRIES + WIN_EXPIRE + WIN_HARVEST + WIN_FENCE;
  localparam int unsigned EXPIRE_FIRST = SHARED_ENTRIES;
  localparam int unsigned HARVEST_HELD = SHARED_ENTRIES + WIN_EXPIRE;
  localparam int unsigned FENCE_HELD = SHARED_ENTRIES + WIN_EXPIRE + WIN_HARVEST;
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

  if (ENTRIES > WINDOW) begin : g_bad_window
    $error("window entries exceed WINDOW");
  end

  typedef logic [WIN_BITS-1:0] index_t;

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
  } cpl_slot_t;

  function automatic index_t first_set(logic [ENTRIES-1:0] vector);
    first_set = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (vector[i]) first_set = index_t'(i);
    end
  endfunction

  function automatic index_t last_set(logic [ENTRIES-1:0] vector);
    last_set = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (vector[i]) last_set = index_t'(i);
    end
  endfunction

  function automatic index_t encode(logic [ENTRIES-1:0] vector);
    encode = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (vector[i]) encode |= index_t'(i);
    end
  endfunction

  function automatic logic [ENTRIES-1:0] one_hot(index_t index);
    one_hot = '0;
    one_hot[index] = 1'b1;
  endfunction

  // control
  logic       [       ENTRIES-1:0]                 valid_q;
  win_state_e [       ENTRIES-1:0]                 state_q;
  logic       [       ENTRIES-1:0]                 replay_q;
  logic       [       ENTRIES-1:0]                 retried_q;
  logic       [       ENTRIES-1:0]                 tail_q;
  logic       [       ENTRIES-1:0]                 merged_q;
  logic       [       ENTRIES-1:0]                 cpl_pend_q;
  logic       [       ENTRIES-1:0]                 merge_pend_q;

  // payload
  win_entry_t [       ENTRIES-1:0]                 entry_q;
  logic       [       ENTRIES-1:0][BLOCK_BITS-1:0] block_q;
  status_e    [       ENTRIES-1:0]                 status_q;
  cpl_slot_t  [       ENTRIES-1:0]                 merge_slot_q;
  op_e        [       ENTRIES-1:0]                 kind_q;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      kind_q[i] = entry_q[i].kind;
    end
  end

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------

  logic       [SHARED_ENTRIES-1:0]                 shared_free;
  logic       [    WIN_EXPIRE-1:0]                 expire_free;
  logic                                            held_harvest_free;
  index_t                                          shared_first;
  index_t                                          shared_last;
  logic                                            shared_two_free;
  index_t                                          cmd_index;
  index_t                                          expire_index;
  index_t                                          harvest_index;
  index_t                                          sweep_index;
  logic       [   HCOUNT_BITS-1:0]                 harvest_count_q;
  logic       [   SCOUNT_BITS-1:0]                 sweep_count_q;
  logic                                            sweep_turn_q;
  logic                                            sweep_room;
  logic                                            cmd_yield;
  logic                                            sweep_yield;
  logic       [   CREDIT_BITS-1:0]                 credit_count_q;

  assign shared_free = ~valid_q[SHARED_ENTRIES-1:0];
  assign expire_free = ~valid_q[EXPIRE_FIRST+:WIN_EXPIRE];
  assign held_harvest_free = !valid_q[HARVEST_HELD];
  assign shared_first = first_set(ENTRIES'(shared_free));
  assign shared_last = last_set(ENTRIES'(shared_free));
  assign shared_two_free = |shared_free && shared_first != shared_last;

  // Commands and sweeps compete for the first free shared entry and take
  // turns when both are offered, so neither can starve the other.
  assign sweep_room  = sweep_count_q < SCOUNT_BITS'(WIN_SWEEP);
  assign cmd_yield   = sweep_turn_q && sweep_order_op_valid && sweep_room;
  assign sweep_yield = !sweep_turn_q && ingress_order_cmd_valid;

  assign order_ingress_cmd_ready = |shared_free && !cmd_yield;
  assign order_sweep_op_ready = |shared_free && sweep_room && !sweep_yield;
  assign order_root_expire_ready = |expire_free;
  assign order_csr_fence_ready = !valid_q[FENCE_HELD];

  // A handover credit takes no entry and waits in the credit count
  assign order_alloc_harvest_ready = alloc_order_harvest.handover
                                     ? credit_count_q < CREDIT_BITS'(HANDOVER_MAX)
                                     : harvest_count_q < HCOUNT_BITS'(HARVEST_MAX)
                                       && (held_harvest_free || shared_two_free);

  assign cmd_index = shared_first;
  assign sweep_index = shared_first;
  assign expire_index = expire_free[0] ? index_t'(EXPIRE_FIRST) : index_t'(EXPIRE_FIRST + 1);
  assign harvest_index = held_harvest_free ? index_t'(HARVEST_HELD) : shared_last;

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
  assign wait_head  = wait_fifo_q[wait_head_q];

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

  // --------------------------------------------------------------------------
  // Block order
  // --------------------------------------------------------------------------

  logic [SOURCES-1:0][   ENTRIES-1:0] enter;
  logic [SOURCES-1:0][BLOCK_BITS-1:0] enter_block;
  logic [SOURCES-1:0][   ENTRIES-1:0] enter_same;
  logic [SOURCES-1:0][   SOURCES-1:0] enter_cross;
  logic [SOURCES-1:0]                 enter_any;
  logic [ENTRIES-1:0]                 issuable;
  logic [ENTRIES-1:0]                 blocker;
  logic [ENTRIES-1:0]                 pick;

  assign enter[SRC_EXPIRE] = expire_fire ? one_hot(expire_index) : '0;
  assign enter[SRC_CMD] = (cmd_fire && !cmd_wait) ? one_hot(cmd_index) : '0;
  assign enter[SRC_TAKE] = take_fire ? one_hot(wait_head) : '0;
  assign enter[SRC_HARVEST] = harvest_fire ? one_hot(harvest_index) : '0;
  assign enter[SRC_FENCE] = fence_fire ? one_hot(index_t'(FENCE_HELD)) : '0;
  assign enter[SRC_SWEEP] = sweep_fire ? one_hot(sweep_index) : '0;

  assign enter_block[SRC_EXPIRE] = root_order_expire.block;
  assign enter_block[SRC_CMD]     = cmd_start ? stash_slot[SLOT_BITS-1:D_BITS]
                                              : cmd_slot[SLOT_BITS-1:D_BITS];
  assign enter_block[SRC_TAKE] = stash_slot[SLOT_BITS-1:D_BITS];
  assign enter_block[SRC_HARVEST] = alloc_order_harvest.block;
  assign enter_block[SRC_FENCE] = csr_order_fence.block;
  assign enter_block[SRC_SWEEP] = sweep_order_op.block;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      enter_any[s] = |enter[s];
    end
  end

  utm_order_deps #(
      .ENTRIES(ENTRIES),
      .SOURCES(SOURCES)
  ) u_deps (
      .clk        (clk),
      .rst_n      (rst_n),
      .enter      (enter),
      .enter_block(enter_block),
      .entry_block(block_q),
      .enter_same (enter_same),
      .enter_cross(enter_cross),
      .issuable   (issuable),
      .blocker    (blocker),
      .pick       (pick)
  );

  // The youngest entry of each block holds the tail mark. A joining entry
  // takes it unless a later source joins the same block in the same cycle.
  logic [ENTRIES-1:0] tail_d;

  always_comb begin
    tail_d = tail_q;
    for (int s = 0; s < SOURCES; s++) begin
      if (enter_any[s]) begin
        tail_d &= ~enter_same[s];
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (enter[s][i]) begin
          tail_d[i] = 1'b1;
          for (int t = s + 1; t < SOURCES; t++) begin
            if (enter_any[t] && enter_cross[s][t]) begin
              tail_d[i] = 1'b0;
            end
          end
        end
      end
    end
    if (cmd_wait) begin
      tail_d[cmd_index] = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // RESTART merge
  // --------------------------------------------------------------------------

  // A RESTART finds the tail of its block at entry and merges one cycle later,
  // after the handle and owner compare. Both entries sit out issue for that
  // cycle and block their block, so nothing younger overtakes them. The
  // younger entry survives, so it keeps its deadline and gate entry.
  logic      [   ENTRIES-1:0] fresh;
  logic      [   ENTRIES-1:0] cand_vector;
  logic                       cand_load;
  logic      [   ENTRIES-1:0] cand_s1;
  index_t                     cand_index_s1;
  index_t                     new_s1;
  logic      [  GEN_BITS-1:0] new_gen_s1;
  logic      [    D_BITS-1:0] new_offset_s1;
  logic      [OWNER_BITS-1:0] new_owner_s1;
  logic      [  GEN_BITS-1:0] cand_gen;
  logic      [    D_BITS-1:0] cand_offset;
  logic      [OWNER_BITS-1:0] cand_owner;
  logic      [ GATE_BITS-1:0] cand_gate_id;
  cpl_slot_t                  cand_slot;
  logic                       cand_fresh;
  logic                       merge_s1;
  logic      [   ENTRIES-1:0] merge_kill;
  logic      [   ENTRIES-1:0] hold_s1;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      fresh[i] = valid_q[i] && state_q[i] == WS_IDLE && entry_q[i].kind == OP_RESTART
                 && !replay_q[i] && !retried_q[i] && !merged_q[i];
    end
  end

  assign cand_vector = tail_q & fresh & enter_same[SRC_CMD];
  assign cand_load   = cmd_fire && cmd_restart && |cand_vector
                       && !(enter_any[SRC_EXPIRE] && enter_cross[SRC_CMD][SRC_EXPIRE]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_s1     <= '0;
      cand_any_s1 <= 1'b0;
    end else begin
      cand_s1     <= cand_load ? cand_vector : '0;
      cand_any_s1 <= cand_load;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_load) begin
      cand_index_s1 <= encode(cand_vector);
      new_s1        <= cmd_index;
      new_gen_s1    <= ingress_order_cmd.handle.gen;
      new_offset_s1 <= cmd_slot[D_BITS-1:0];
      new_owner_s1  <= ingress_order_cmd.owner;
    end
  end

  assign cand_gen = entry_q[cand_index_s1].gen;
  assign cand_offset = entry_q[cand_index_s1].offset;
  assign cand_owner = entry_q[cand_index_s1].owner;
  assign cand_gate_id = entry_q[cand_index_s1].gate_id;
  assign cand_slot = '{port: entry_q[cand_index_s1].port, rob: entry_q[cand_index_s1].rob};
  assign cand_fresh = fresh[cand_index_s1];

  assign merge_s1   = cand_any_s1 && cand_fresh && cand_gen == new_gen_s1
                      && cand_offset == new_offset_s1 && cand_owner == new_owner_s1;
  assign merge_kill = merge_s1 ? cand_s1 : '0;
  assign hold_s1 = cand_any_s1 ? (cand_s1 | one_hot(new_s1)) : '0;

  // --------------------------------------------------------------------------
  // Gate retirement
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_root_retire_valid <= 1'b0;
    end else begin
      order_root_retire_valid <= merge_s1 || full_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_s1 || full_fire) begin
      order_root_retire.gate_id <= merge_s1 ? cand_gate_id : entry_q[wait_head].gate_id;
    end
  end

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  logic                   issue_load;
  logic     [ENTRIES-1:0] issue;
  index_t                 pick_index;
  leaf_op_t               op_d;
  logic                   credit_use;

  // Every entry that has not finished at the leaf holds back the younger
  // entries of its block, so one block has at most one operation in the leaf
  // cache. A younger operation held in the issue register can then never
  // overtake an older one that the leaf cache retried or parked.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      issuable[i] = valid_q[i] && state_q[i] == WS_IDLE && !hold_s1[i];
      blocker[i]  = valid_q[i] && state_q[i] != WS_WAIT && state_q[i] != WS_DONE;
    end
  end

  assign issue_load = !order_lcache_op_valid || lcache_order_op_ready;
  assign issue      = issue_load ? pick : '0;

  assign pick_index = encode(pick);

  // A STOP takes a handover credit each time it is issued, while the window
  // holds one. The leaf cache returns the credit with the result of that
  // issue, so a parked or retried STOP holds none while it waits.
  always_comb begin
    op_d.handover = entry_q[pick_index].kind == OP_STOP && credit_count_q != '0;
    op_d.kind     = entry_q[pick_index].kind;
    op_d.win      = pick_index;
    op_d.replay   = replay_q[pick_index];
    op_d.block    = block_q[pick_index];
    op_d.offset   = entry_q[pick_index].offset;
    op_d.gen      = entry_q[pick_index].gen;
    op_d.owner    = entry_q[pick_index].owner;
    op_d.deadline = entry_q[pick_index].deadline;
    op_d.tag      = entry_q[pick_index].tag;
    op_d.gate     = op_d.kind == OP_START || op_d.kind == OP_RESTART;
    op_d.gate_id  = entry_q[pick_index].gate_id;
  end

  assign credit_use = issue_load && |pick && op_d.handover;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= '0;
    end else if (credit_fire != credit_use) begin
      credit_count_q <= credit_fire ? credit_count_q + 1'b1 : credit_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_lcache_op_valid <= 1'b0;
    end else if (issue_load) begin
      order_lcache_op_valid <= |pick;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load && |pick) begin
      order_lcache_op <= op_d;
    end
  end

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
  // Completions
  // --------------------------------------------------------------------------

  logic        [ENTRIES-1:0] cpl_pending;
  logic        [ENTRIES-1:0] cpl_upper;
  index_t                    cpl_pointer_q;
  index_t                    cpl_index;
  logic                      cpl_any;
  logic                      cpl_second;
  logic        [ENTRIES-1:0] cpl_send;
  logic        [ENTRIES-1:0] merge_send;
  completion_t               cpl_d;

  // round robin from the pointer
  always_comb begin
    cpl_pending = cpl_pend_q | merge_pend_q;
    for (int i = 0; i < ENTRIES; i++) begin
      cpl_upper[i] = cpl_pending[i] && index_t'(i) >= cpl_pointer_q;
    end
  end

  assign cpl_any    = |cpl_pending;
  assign cpl_index  = |cpl_upper ? first_set(cpl_upper) : first_set(cpl_pending);
  assign cpl_second = merge_pend_q[cpl_index];
  assign merge_send = (cpl_any && cpl_second) ? one_hot(cpl_index) : '0;
  assign cpl_send   = (cpl_any && !cpl_second) ? one_hot(cpl_index) : '0;

  always_comb begin
    cpl_d.port = cpl_second ? merge_slot_q[cpl_index].port : entry_q[cpl_index].port;
    cpl_d.rob = cpl_second ? merge_slot_q[cpl_index].rob : entry_q[cpl_index].rob;
    cpl_d.status = status_q[cpl_index];
    cpl_d.handle = '{
        gen: entry_q[cpl_index].gen,
        slot: HSLOT_BITS'({block_q[cpl_index], entry_q[cpl_index].offset})
    };
  end

  // The pointer stays on a merged entry until its second completion has left.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_ingress_cpl_valid <= 1'b0;
      cpl_pointer_q           <= '0;
    end else begin
      order_ingress_cpl_valid <= cpl_any;
      if (cpl_any) begin
        cpl_pointer_q <= cpl_second ? cpl_index
                       : (cpl_index == index_t'(ENTRIES - 1)) ? '0 : cpl_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_any) begin
      order_ingress_cpl <= cpl_d;
    end
  end

  // --------------------------------------------------------------------------
  // Harvest count
  // --------------------------------------------------------------------------

  logic               harvest_done;
  logic               sweep_done;
  logic               sweep_release;
  logic [ENTRIES-1:0] release_vector;

  // A sweep entry counts until it leaves the window, one cycle after its
  // result, so that the window never holds more than WIN_SWEEP of them.
  always_comb begin
    harvest_done  = 1'b0;
    sweep_done    = 1'b0;
    sweep_release = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      harvest_done  |= result_done[i] && kind_q[i] == OP_HARVEST;
      sweep_done    |= result_done[i] && (kind_q[i] == OP_SWEEP || kind_q[i] == OP_REBUILD);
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

  // --------------------------------------------------------------------------
  // Sweep count and completions
  // --------------------------------------------------------------------------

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

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  logic [ENTRIES-1:0] take_hit;
  logic [ENTRIES-1:0] full_hit;

  assign take_hit = take_fire ? one_hot(wait_head) : '0;
  assign full_hit = full_fire ? one_hot(wait_head) : '0;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    logic       alloc_cmd;
    logic       alloc_expire;
    logic       alloc_harvest;
    logic       alloc_fence;
    logic       alloc_sweep;
    logic       alloc;
    logic       release_entry;
    logic       valid_d;
    win_state_e state_d;
    logic       replay_d;
    logic       retried_d;
    logic       merged_d;
    logic       cpl_pend_d;
    logic       merge_pend_d;
    logic       leaf_status;

    assign alloc_cmd = cmd_fire && cmd_index == index_t'(i);
    assign alloc_expire = expire_fire && expire_index == index_t'(i);
    assign alloc_harvest = harvest_fire && harvest_index == index_t'(i);
    assign alloc_fence = fence_fire && i == FENCE_HELD;
    assign alloc_sweep = sweep_fire && sweep_index == index_t'(i);
    assign alloc = alloc_cmd || alloc_expire || alloc_harvest || alloc_fence || alloc_sweep;
    assign release_entry = merge_kill[i]
                           || (state_q[i] == WS_DONE && !cpl_pend_q[i] && !merge_pend_q[i]);
    assign release_vector[i] = release_entry;
    assign leaf_status = entry_q[i].kind == OP_STOP || entry_q[i].kind == OP_RESTART;

    // control
    always_comb begin
      valid_d      = valid_q[i];
      state_d      = state_q[i];
      replay_d     = replay_q[i];
      retried_d    = retried_q[i];
      merged_d     = merged_q[i];
      cpl_pend_d   = cpl_pend_q[i] && !cpl_send[i];
      merge_pend_d = merge_pend_q[i] && !merge_send[i];

      if (alloc) begin
        valid_d      = 1'b1;
        state_d      = (alloc_cmd && cmd_wait) ? WS_WAIT : WS_IDLE;
        replay_d     = 1'b0;
        retried_d    = 1'b0;
        merged_d     = 1'b0;
        cpl_pend_d   = alloc_cmd && cmd_take;
        merge_pend_d = 1'b0;
      end else if (valid_q[i]) begin
        if (release_entry) begin
          valid_d = 1'b0;
        end
        if (take_hit[i]) begin
          state_d    = WS_IDLE;
          cpl_pend_d = 1'b1;
        end
        if (full_hit[i]) begin
          state_d    = WS_DONE;
          cpl_pend_d = 1'b1;
        end
        if (issue[i]) begin
          state_d   = WS_ISSUED;
          retried_d = 1'b0;
        end
        if (result_done[i]) begin
          state_d  = WS_DONE;
          replay_d = 1'b0;
          if (leaf_status) begin
            cpl_pend_d   = 1'b1;
            merge_pend_d = merged_q[i];
          end
        end
        if (result_parked[i]) begin
          state_d  = WS_PARKED;
          replay_d = 1'b0;
        end
        if (result_retry[i]) begin
          state_d   = WS_IDLE;
          retried_d = 1'b1;
        end
        if (fill_ready[i]) begin
          state_d  = WS_IDLE;
          replay_d = 1'b1;
        end
        if (merge_s1 && new_s1 == index_t'(i)) begin
          merged_d = 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[i]      <= 1'b0;
        state_q[i]      <= WS_IDLE;
        replay_q[i]     <= 1'b0;
        retried_q[i]    <= 1'b0;
        tail_q[i]       <= 1'b0;
        merged_q[i]     <= 1'b0;
        cpl_pend_q[i]   <= 1'b0;
        merge_pend_q[i] <= 1'b0;
      end else begin
        valid_q[i]      <= valid_d;
        state_q[i]      <= state_d;
        replay_q[i]     <= replay_d;
        retried_q[i]    <= retried_d;
        tail_q[i]       <= tail_d[i];
        merged_q[i]     <= merged_d;
        cpl_pend_q[i]   <= cpl_pend_d;
        merge_pend_q[i] <= merge_pend_d;
      end
    end

    // payload
    always_ff @(posedge clk) begin
      if (alloc_cmd) begin
        entry_q[i].kind <= cmd_start ? OP_START : cmd_restart ? OP_RESTART : OP_STOP;
        entry_q[i].offset   <= cmd_wait ? '0 : cmd_take ? stash_slot[D_BITS-1:0] : cmd_slot[D_BITS-1:0];
        entry_q[i].gen      <= cmd_wait ? '0 : cmd_take ? alloc_order_stash.gen : ingress_order_cmd.handle.gen;
        entry_q[i].owner <= ingress_order_cmd.owner;
        entry_q[i].deadline <= ingress_order_cmd.deadline;
        entry_q[i].tag <= ingress_order_cmd.tag;
        entry_q[i].gate_id <= ingress_order_cmd.gate_id;
        entry_q[i].port <= ingress_order_cmd.port;
        entry_q[i].rob <= ingress_order_cmd.rob;
      end else if (alloc_expire) begin
        entry_q[i].kind     <= OP_EXPIRE;
        entry_q[i].deadline <= root_order_expire.deadline;
      end else if (alloc_harvest) begin
        entry_q[i].kind <= OP_HARVEST;
      end else if (alloc_fence) begin
        entry_q[i].kind <= OP_FENCE_CLEAR;
      end else if (alloc_sweep) begin
        entry_q[i].kind  <= sweep_order_op.kind;
        entry_q[i].owner <= sweep_order_op.owner;
      end else if (take_hit[i]) begin
        entry_q[i].offset <= stash_slot[D_BITS-1:0];
        entry_q[i].gen    <= alloc_order_stash.gen;
      end
    end

    // A waiting START keeps a zero handle, which a FULL completion returns.
    always_ff @(posedge clk) begin
      if (alloc_cmd && cmd_wait) begin
        block_q[i] <= '0;
      end else if (alloc || take_hit[i]) begin
        block_q[i] <= alloc_expire ? enter_block[SRC_EXPIRE]
                    : alloc_cmd ? enter_block[SRC_CMD]
                    : alloc_harvest ? enter_block[SRC_HARVEST]
                    : alloc_fence ? enter_block[SRC_FENCE]
                    : alloc_sweep ? enter_block[SRC_SWEEP] : enter_block[SRC_TAKE];
      end
    end

    always_ff @(posedge clk) begin
      if ((alloc_cmd && cmd_take) || take_hit[i]) begin
        status_q[i] <= ST_OK;
      end else if (full_hit[i]) begin
        status_q[i] <= ST_FULL;
      end else if (result_done[i] && leaf_status) begin
        status_q[i] <= lcache_order_result.status;
      end
    end

    always_ff @(posedge clk) begin
      if (merge_s1 && new_s1 == index_t'(i)) begin
        merge_slot_q[i] <= cand_slot;
      end
    end
  end

endmodule
