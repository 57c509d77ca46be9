// ============================================================================
// utm_order_props.sv
// Proof environment and properties of the window
// ============================================================================

module utm_order_props
  import utm_pkg::*;
#(
    parameter  int unsigned SHARED_ENTRIES = 2,
    parameter  int unsigned EXPIRE_ENTRIES = 2,
    parameter  int unsigned ENTRY_BITS     = 64,
    localparam int unsigned ENTRIES        = SHARED_ENTRIES + EXPIRE_ENTRIES + WIN_HARVEST + WIN_FENCE,
    localparam int unsigned WAIT_INDEX_BITS = $clog2(SHARED_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic         ingress_order_cmd_valid,
    input logic         order_ingress_cmd_ready,
    input win_cmd_t     ingress_order_cmd,
    input logic         order_ingress_cpl_valid,
    input completion_t  order_ingress_cpl,
    input logic         root_order_expire_valid,
    input logic         order_root_expire_ready,
    input expire_req_t  root_order_expire,
    input logic         order_root_retire_valid,
    input gate_retire_t order_root_retire,
    input logic         alloc_order_stash_valid,
    input stash_slot_t  alloc_order_stash,
    input logic         order_alloc_stash_take,
    input logic         alloc_order_full,
    input logic         alloc_order_harvest_valid,
    input logic         order_alloc_harvest_ready,
    input harvest_req_t alloc_order_harvest,
    input logic         order_lcache_op_valid,
    input logic         lcache_order_op_ready,
    input leaf_op_t     order_lcache_op,
    input logic         lcache_order_result_valid,
    input leaf_result_t lcache_order_result,
    input logic         csr_order_fence_valid,
    input logic         order_csr_fence_ready,
    input fence_clear_t csr_order_fence,
    input logic         sweep_order_op_valid,
    input logic         order_sweep_op_ready,
    input sweep_op_t    sweep_order_op,
    input logic         order_sweep_done_valid,

    // window state
    input logic [ ENTRIES-1:0]                 valid_q,
    input logic [ ENTRIES-1:0][           2:0] state_q,
    input logic [ ENTRIES-1:0][BLOCK_BITS-1:0] block_q,
    input logic [ ENTRIES-1:0][ENTRY_BITS-1:0] entry_q,
    input logic [         5:0][   ENTRIES-1:0] enter,
    input logic [ ENTRIES-1:0][           3:0] kind_q,
    input logic [$clog2(WIN_SWEEP+1)-1:0]      sweep_count_q,
    input logic [ ENTRIES-1:0]                 issue,
    input logic [ ENTRIES-1:0]                 merge_kill,
    input logic [WIN_BITS-1:0]                 cmd_index,
    input logic [ ENTRIES-1:0]                 cpl_pend_q,
    input logic [ ENTRIES-1:0]                 merge_pend_q,
    input logic [ ENTRIES-1:0]                 retried_q,
    input logic [ ENTRIES-1:0]                 result_parked,
    input logic [ ENTRIES-1:0]                 result_retry,
    input logic [ ENTRIES-1:0]                 pick,
    input logic                                pick_any,
    input logic [ENTRIES*(ENTRIES-1)/2-1:0]    age_q,

    // admission, waiting STARTs and issue buffer
    input logic [SHARED_ENTRIES-1:0]                 free_first_q,
    input logic [SHARED_ENTRIES-1:0]                 free_last_q,
    input logic [WIN_BITS-1:0]                       free_first_index_q,
    input logic                                      free_any_q,
    input logic                                      free_two_q,
    input logic [SHARED_ENTRIES-1:0][WIN_BITS-1:0]   wait_fifo_q,
    input logic [WAIT_INDEX_BITS-1:0]                wait_head_q,
    input logic [WAIT_INDEX_BITS-1:0]                wait_tail_q,
    input logic [WAIT_INDEX_BITS-1:0]                wait_count_q,
    input logic [WIN_BITS-1:0]                       wait_head_index_q,
    input logic [ENTRIES-1:0]                        wait_head_vector_q,
    input logic [1:0]                                op_count_q,
    input logic                                      op_read_q,
    input logic                                      op_write_q,
    input logic [1:0][ENTRIES-1:0]                   op_vector_q,
    input leaf_op_t [1:0]                            op_buffer_q,
    input logic [ENTRIES-1:0]                        buffer_head_q,
    input logic [ENTRIES-1:0]                        cand_s1,
    input logic                                      cand_any_s1,
    input logic [ENTRIES-1:0]                        tail_q,
    input logic [ENTRIES-1:0]                        merged_q,
    input logic [WIN_BITS-1:0]                       new_s1,
    input logic [ENTRIES-1:0][PORT_BITS+ROB_BITS-1:0] merge_slot_q,
    input logic [ENTRIES-1:0]                        cpl_send,
    input logic [ENTRIES-1:0]                        merge_send,
    input logic [ENTRIES*(ENTRIES-1)/2-1:0]          match_q,
    input logic [ENTRIES-1:0]                        cpl_mask_q
);

  localparam logic [2:0] WS_IDLE = 3'd1;
  localparam logic [2:0] WS_ISSUED = 3'd2;
  localparam logic [2:0] WS_PARKED = 3'd3;
  localparam int unsigned CPL_SLOTS = PORTS * RSP_DEPTH;
  localparam int unsigned SLOT_IDX = $clog2(CPL_SLOTS);
  localparam int unsigned CPL_BOUND = 2 * ENTRIES;
  localparam int unsigned WAIT_BITS = 5;
  localparam int unsigned SLOTS_USED = 1 << SLOT_BITS;
  localparam int unsigned SOURCES = 6;
  localparam int unsigned EXPIRE_FIRST = SHARED_ENTRIES;
  localparam int unsigned FENCE_HELD = SHARED_ENTRIES + EXPIRE_ENTRIES + WIN_HARVEST;

  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  logic                                               cmd_fire;
  logic                                               op_fire;
  logic         [         SLOT_IDX-1:0]               cmd_slot;
  logic         [         SLOT_IDX-1:0]               cpl_slot;
  logic         [        CPL_SLOTS-1:0]               cpl_open_q;
  logic         [     GATE_ENTRIES-1:0]               gate_open_q;
  logic                                               cmd_wait_q;
  win_cmd_t                                           cmd_q;
  logic                                               expire_wait_q;
  expire_req_t                                        expire_q;
  logic                                               harvest_wait_q;
  harvest_req_t                                       harvest_q;
  logic                                               stash_hold_q;
  stash_slot_t                                        stash_q;
  logic         [          ENTRIES-1:0][WIN_BITS-1:0] flight_q;
  logic         [$clog2(ENTRIES+1)-1:0]               flight_count_q;
  logic                                               fence_wait_q;
  fence_clear_t                                       fence_q;
  logic                                               sweep_wait_q;
  sweep_op_t                                          sweep_q;

  assign cmd_fire = ingress_order_cmd_valid && order_ingress_cmd_ready;
  assign op_fire  = order_lcache_op_valid && lcache_order_op_ready;
  assign cmd_slot = SLOT_IDX'({ingress_order_cmd.port, ingress_order_cmd.rob});
  assign cpl_slot = SLOT_IDX'({order_ingress_cpl.port, order_ingress_cpl.rob});

  always_comb begin
    assume (rst_n == !init_q);
  end

  // held requests stay until taken, with the same payload
  always_ff @(posedge clk) begin
    cmd_wait_q     <= ingress_order_cmd_valid && !order_ingress_cmd_ready;
    cmd_q          <= ingress_order_cmd;
    expire_wait_q  <= root_order_expire_valid && !order_root_expire_ready;
    expire_q       <= root_order_expire;
    harvest_wait_q <= alloc_order_harvest_valid && !order_alloc_harvest_ready;
    harvest_q      <= alloc_order_harvest;
    stash_hold_q   <= alloc_order_stash_valid && !order_alloc_stash_take;
    stash_q        <= alloc_order_stash;
    fence_wait_q   <= csr_order_fence_valid && !order_csr_fence_ready;
    fence_q        <= csr_order_fence;
    sweep_wait_q   <= sweep_order_op_valid && !order_sweep_op_ready;
    sweep_q        <= sweep_order_op;
  end

  always_comb begin
    if (rst_n && !init_q) begin
      if (cmd_wait_q) assume (ingress_order_cmd_valid && ingress_order_cmd == cmd_q);
      if (expire_wait_q) assume (root_order_expire_valid && root_order_expire == expire_q);
      if (harvest_wait_q) assume (alloc_order_harvest_valid && alloc_order_harvest == harvest_q);
      if (stash_hold_q) assume (alloc_order_stash_valid && alloc_order_stash == stash_q);
      if (fence_wait_q) assume (csr_order_fence_valid && csr_order_fence == fence_q);
      if (sweep_wait_q) assume (sweep_order_op_valid && sweep_order_op == sweep_q);
    end
    assume (sweep_order_op.kind inside {OP_SWEEP, OP_REBUILD} && sweep_order_op.owner < 2);
    assume (ingress_order_cmd.opcode inside {OPC_START, OPC_STOP, OPC_RESTART});

    // Payload the window only copies is held at zero, and the fields it
    // compares take two values, so the solver spends its effort on control.
    assume (ingress_order_cmd.deadline == '0 && ingress_order_cmd.tag == '0);
    assume (ingress_order_cmd.owner < 2 && ingress_order_cmd.handle.gen < 2);
    assume (ingress_order_cmd.handle.slot < SLOTS_USED && ingress_order_cmd.rob < 4);
    assume (ingress_order_cmd.gate_id < 8);
    assume (root_order_expire.deadline == '0 && alloc_order_stash.gen < 2);
    assume (!alloc_order_full || !alloc_order_stash_valid);
    if (ingress_order_cmd_valid) begin
      assume (!cpl_open_q[cmd_slot]);
      if (ingress_order_cmd.opcode != OPC_STOP) assume (!gate_open_q[ingress_order_cmd.gate_id]);
    end
    assume (lcache_order_result.result inside {RES_DONE, RES_PARKED, RES_RETRY});
    assume (!lcache_order_result_valid || (flight_count_q != '0
                                           && lcache_order_result.win == flight_q[0]));
  end

  // operations in flight in the leaf cache, answered in issue order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_count_q <= '0;
    end else begin
      if (lcache_order_result_valid) begin
        for (int f = 0; f + 1 < ENTRIES; f++) begin
          flight_q[f] <= flight_q[f+1];
        end
      end
      if (op_fire) begin
        flight_q[flight_count_q-(lcache_order_result_valid?1 : 0)] <= order_lcache_op.win;
      end
      flight_count_q <= flight_count_q + op_fire - lcache_order_result_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Reference bookkeeping
  // --------------------------------------------------------------------------

  logic [ ENTRIES-1:0][GATE_BITS-1:0] issued_gate_q;
  logic [ ENTRIES-1:0]                issued_has_gate_q;
  logic [ ENTRIES-1:0][WAIT_BITS-1:0] cpl_age_q;
  logic                               result_gate;

  // Entry order of the block order: before_q[j][i] when j entered before i.
  // Sources of one cycle enter in source order. A matrix is kept rather than
  // sequence numbers, because numbers of any width wrap in an unbounded
  // proof while an entry waits.
  logic [ENTRIES-1:0][ENTRIES-1:0] before_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (enter[s][i]) begin
          for (int j = 0; j < ENTRIES; j++) begin
            logic joined;
            logic earlier;
            joined  = 1'b0;
            earlier = 1'b0;
            for (int t = 0; t < SOURCES; t++) begin
              if (enter[t][j]) begin
                joined  = 1'b1;
                earlier = t < s;
              end
            end
            if (j != i) begin
              before_q[j][i] <= !joined || earlier;
              before_q[i][j] <= joined && !earlier;
            end
          end
        end
      end
    end
    if (op_fire) issued_gate_q[order_lcache_op.win] <= order_lcache_op.gate_id;
    if (!rst_n) begin
      cpl_open_q        <= '0;
      gate_open_q       <= '0;
      issued_has_gate_q <= '0;
      cpl_age_q         <= '0;
    end else begin
      if (cmd_fire) begin
        cpl_open_q[cmd_slot] <= 1'b1;
        if (ingress_order_cmd.opcode != OPC_STOP) gate_open_q[ingress_order_cmd.gate_id] <= 1'b1;
      end
      if (order_ingress_cpl_valid) cpl_open_q[cpl_slot] <= 1'b0;
      if (order_root_retire_valid) gate_open_q[order_root_retire.gate_id] <= 1'b0;
      if (result_gate) gate_open_q[issued_gate_q[lcache_order_result.win]] <= 1'b0;
      if (op_fire) issued_has_gate_q[order_lcache_op.win] <= order_lcache_op.gate;
      for (int i = 0; i < ENTRIES; i++) begin
        cpl_age_q[i] <= (cpl_pend_q[i] || merge_pend_q[i]) ? cpl_age_q[i] + 1'b1 : '0;
      end
    end
  end

  assign result_gate = lcache_order_result_valid && lcache_order_result.result == RES_DONE
                       && issued_has_gate_q[lcache_order_result.win];

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic [ENTRIES-1:0] order_violation;
  logic [ENTRIES-1:0] lost;
  logic [ENTRIES-1:0] freed;
  logic [ENTRIES-1:0] cpl_late;
  logic [ENTRIES-1:0] was_command;
  logic [ENTRIES-1:0] past_kill;
  logic [ENTRIES-1:0] owed_q;

  // W1: an entry issues behind older entries of its block only while they
  // are in flight and none of them is answered RES_PARKED or RES_RETRY in
  // that cycle. W2: a retried entry issues only with no entry of its block
  // in flight.
  logic [ENTRIES-1:0] retry_violation;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      order_violation[i] = 1'b0;
      retry_violation[i] = 1'b0;
      for (int j = 0; j < ENTRIES; j++) begin
        if (issue[i] && j != i && valid_q[j] && block_q[j] == block_q[i]
            && (state_q[j] == WS_IDLE || state_q[j] == WS_PARKED
                || result_parked[j] || result_retry[j])
            && before_q[j][i]) begin
          order_violation[i] = 1'b1;
        end
        if (issue[i] && retried_q[i] && j != i && valid_q[j] && block_q[j] == block_q[i]
            && state_q[j] == WS_ISSUED) begin
          retry_violation[i] = 1'b1;
        end
      end
    end
  end

  // An operation is open in the leaf cache from its handshake to its result.
  logic [ENTRIES-1:0] leaf_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaf_open_q <= '0;
    end else begin
      if (lcache_order_result_valid) begin
        leaf_open_q[lcache_order_result.win] <= 1'b0;
      end
      if (op_fire) leaf_open_q[order_lcache_op.win] <= 1'b1;
    end
  end

  // EXPIREs stay in their own entries, and the root is refused only while
  // every one of them is taken.
  logic [ENTRIES-1:0] expire_entry;
  logic [ENTRIES-1:0] expire_mask;
  logic               expire_all_busy;

  assign expire_mask = ((ENTRIES'(1) << EXPIRE_ENTRIES) - 1'b1) << EXPIRE_FIRST;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      expire_entry[i] = valid_q[i] && kind_q[i] == OP_EXPIRE;
    end
    expire_all_busy = &valid_q[EXPIRE_FIRST+:EXPIRE_ENTRIES];
  end

  // A command entry owes its completion until one leaves with its port and
  // slot. An entry that leaves the window, other than a merged RESTART, owes
  // nothing. A merge ends the debt, so that a HARVEST or sweep operation
  // that takes the entry next does not inherit it.
  always_ff @(posedge clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      was_command[i] <= valid_q[i] && owed_q[i];
      past_kill[i]   <= merge_kill[i];
      if (!rst_n) begin
        owed_q[i] <= 1'b0;
      end else if (cmd_fire && cmd_index == WIN_BITS'(i)) begin
        owed_q[i] <= 1'b1;
      end else if (merge_kill[i] || (order_ingress_cpl_valid && valid_q[i]
                   && SLOT_IDX'(entry_q[i][PORT_BITS+ROB_BITS-1:0]) == cpl_slot)) begin
        owed_q[i] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      freed[i] = was_command[i] && !valid_q[i] && !past_kill[i];
      lost[i] = freed[i] && owed_q[i];
      cpl_late[i] = cpl_age_q[i] > CPL_BOUND;
    end
  end

  // Held entries and sweeps: the FENCE_CLEAR entry holds nothing else, no
  // fence clear sits elsewhere, and sweeps stay in the shared entries, four at
  // most, each reported done once.
  logic [ENTRIES-1:0] sweep_entry;
  logic [ENTRIES-1:0] fence_entry;
  logic [        3:0] sweep_entries;
  logic [        3:0] sweep_open_q;

  always_comb begin
    sweep_entries = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      sweep_entry[i] = valid_q[i] && (kind_q[i] == OP_SWEEP || kind_q[i] == OP_REBUILD);
      fence_entry[i] = valid_q[i] && kind_q[i] == OP_FENCE_CLEAR;
      sweep_entries += 4'(sweep_entry[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_open_q <= '0;
    end else begin
      sweep_open_q <= sweep_open_q + 4'(sweep_order_op_valid && order_sweep_op_ready)
                      - 4'(order_sweep_done_valid);
    end
  end

  // strict total age order: the counts of older entries are all distinct
  logic [ENTRIES-1:0] age_rank_seen;

  always_comb begin
    age_rank_seen = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      int unsigned rank;
      rank = 0;
      for (int j = 0; j < ENTRIES; j++) begin
        if (j < i) rank += int'(age_q[j*(2*ENTRIES-j-1)/2+(i-j-1)]);
        if (j > i) rank += int'(!age_q[i*(2*ENTRIES-i-1)/2+(j-i-1)]);
      end
      age_rank_seen[rank] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Window invariants
  // --------------------------------------------------------------------------

  localparam logic [2:0] WS_WAIT = 3'd0;
  localparam logic [2:0] WS_DONE = 3'd4;

  function automatic logic [WIN_BITS-1:0] index_of(logic [ENTRIES-1:0] vector);
    index_of = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (vector[i]) index_of |= WIN_BITS'(i);
    end
  endfunction

  // free shared entries found a cycle ahead: lowest and highest of a set
  // of entries that are not valid
  logic free_wrong;

  always_comb begin
    logic [SHARED_ENTRIES-1:0] valid_shared;
    valid_shared = valid_q[SHARED_ENTRIES-1:0];
    free_wrong = (free_first_q & valid_shared) != '0 || (free_last_q & valid_shared) != '0
                 || (free_first_q & (free_first_q - 1'b1)) != '0
                 || (free_last_q & (free_last_q - 1'b1)) != '0
                 || free_any_q != (free_first_q != '0)
                 || (free_first_q == '0) != (free_last_q == '0)
                 || free_first_q > free_last_q
                 || free_two_q != (free_first_q != free_last_q)
                 || free_first_index_q != index_of(ENTRIES'(free_first_q));
  end

  // operations open in the leaf cache are the entries of the flight queue
  logic flight_wrong;

  always_comb begin
    logic [$clog2(ENTRIES+1)-1:0] open_count;
    open_count   = '0;
    flight_wrong = 32'(flight_count_q) > ENTRIES;
    for (int i = 0; i < ENTRIES; i++) begin
      open_count += ($clog2(ENTRIES + 1))'(leaf_open_q[i]);
      if (leaf_open_q[i] && !(valid_q[i] && state_q[i] == WS_ISSUED)) flight_wrong = 1'b1;
    end
    if (open_count != flight_count_q) flight_wrong = 1'b1;
    for (int f = 0; f < ENTRIES; f++) begin
      if (f < 32'(flight_count_q)) begin
        if (32'(flight_q[f]) >= ENTRIES || !leaf_open_q[flight_q[f]]) flight_wrong = 1'b1;
        for (int g = 0; g < f; g++) begin
          if (flight_q[g] == flight_q[f]) flight_wrong = 1'b1;
        end
      end
    end
  end

  // Issued entries not yet handed over sit in the two-place issue buffer,
  // counted from its read pointer, and its head vector is the oldest.
  logic [ENTRIES-1:0] buffered;
  logic               buffer_wrong;

  always_comb begin
    buffered     = '0;
    buffer_wrong = op_count_q > 2'd2 || order_lcache_op_valid != (op_count_q != '0)
                   || op_write_q != (op_read_q ^ op_count_q[0])
                   || buffer_head_q != (op_count_q != '0 ? op_vector_q[op_read_q] : '0);
    for (int k = 0; k < 2; k++) begin
      if (k < 32'(op_count_q)) begin
        logic [ENTRIES-1:0] vector;
        vector = op_vector_q[op_read_q^1'(k)];
        if (vector == '0 || (vector & (vector - 1'b1)) != '0) buffer_wrong = 1'b1;
        if (op_buffer_q[op_read_q^1'(k)].win != index_of(vector)) buffer_wrong = 1'b1;
        if ((buffered & vector) != '0) buffer_wrong = 1'b1;
        buffered |= vector;
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if (buffered[i] && (!valid_q[i] || state_q[i] != WS_ISSUED || leaf_open_q[i])) begin
        buffer_wrong = 1'b1;
      end
      if (valid_q[i] && state_q[i] == WS_ISSUED && !buffered[i] && !leaf_open_q[i]) begin
        buffer_wrong = 1'b1;
      end
    end
  end

  // waiting STARTs: the FIFO holds exactly the WAIT entries, oldest at its head
  logic wait_wrong;

  always_comb begin
    logic [ENTRIES-1:0] queued;
    logic [WAIT_INDEX_BITS:0] position;
    queued     = '0;
    wait_wrong = 32'(wait_count_q) > SHARED_ENTRIES || 32'(wait_head_q) >= SHARED_ENTRIES
                 || 32'(wait_tail_q) >= SHARED_ENTRIES
                 || 32'(wait_tail_q) != (32'(wait_head_q) + 32'(wait_count_q)) % SHARED_ENTRIES;
    for (int k = 0; k < SHARED_ENTRIES; k++) begin
      if (k < 32'(wait_count_q)) begin
        logic [WIN_BITS-1:0] index;
        position = (WAIT_INDEX_BITS + 1)'((32'(wait_head_q) + k) % SHARED_ENTRIES);
        index    = wait_fifo_q[position];
        if (32'(index) >= SHARED_ENTRIES) wait_wrong = 1'b1;
        else if (queued[index]) wait_wrong = 1'b1;
        else queued[index] = 1'b1;
      end
    end
    if (wait_count_q != '0 && (wait_head_index_q != wait_fifo_q[wait_head_q]
                               || wait_head_vector_q != (ENTRIES'(1) << wait_head_index_q))) begin
      wait_wrong = 1'b1;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if (queued[i] != (valid_q[i] && state_q[i] == WS_WAIT)) wait_wrong = 1'b1;
      if (queued[i] && kind_q[i] != OP_START) wait_wrong = 1'b1;
    end
  end

  // completions are pending only on command entries
  logic pend_wrong;

  always_comb begin
    pend_wrong = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      if ((cpl_pend_q[i] || merge_pend_q[i])
          && !(valid_q[i] && kind_q[i] inside {OP_START, OP_STOP, OP_RESTART})) begin
        pend_wrong = 1'b1;
      end
      if ((cpl_pend_q[i] || merge_pend_q[i]) && kind_q[i] != OP_START && state_q[i] != WS_DONE) begin
        pend_wrong = 1'b1;
      end
      if (merge_pend_q[i] && !merged_q[i]) pend_wrong = 1'b1;
      if (valid_q[i] && merged_q[i] && kind_q[i] != OP_RESTART) pend_wrong = 1'b1;
    end
  end

  // at most one tail entry a block
  logic tail_twice;

  always_comb begin
    tail_twice = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < i; j++) begin
        if (tail_q[i] && tail_q[j] && block_q[i] == block_q[j]) tail_twice = 1'b1;
      end
    end
  end

  // every sweep operation not yet done is an entry short of DONE, or its
  // done notice is leaving
  logic [3:0] sweep_pending;
  logic [3:0] sweep_finished;

  always_comb begin
    sweep_pending  = 4'(order_sweep_done_valid);
    sweep_finished = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      sweep_pending  += 4'(sweep_entry[i] && state_q[i] != WS_DONE);
      sweep_finished += 4'(sweep_entry[i] && state_q[i] == WS_DONE);
    end
  end

  // Completions: every open response slot belongs to exactly one of an
  // entry that owes it, a merged RESTART that owes it for the entry it
  // replaced, or the completion leaving now.
  logic [ENTRIES-1:0] sent_cpl_q;
  logic [ENTRIES-1:0] sent_merge_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_cpl_q   <= '0;
      sent_merge_q <= '0;
    end else begin
      sent_cpl_q   <= cpl_send;
      sent_merge_q <= merge_send;
    end
  end

  logic [ENTRIES-1:0][SLOT_IDX-1:0] slot_of;
  logic [ENTRIES-1:0][SLOT_IDX-1:0] merge_slot_of;
  logic [ENTRIES-1:0]               merge_owed;
  logic [12:0]                      cpl_wrong;

  always_comb begin
    cpl_wrong = '0;
    cpl_wrong[0] = order_ingress_cpl_valid != ((sent_cpl_q | sent_merge_q) != '0)
                || ((sent_cpl_q | sent_merge_q) & ((sent_cpl_q | sent_merge_q) - 1'b1)) != '0;
    for (int i = 0; i < ENTRIES; i++) begin
      slot_of[i]       = SLOT_IDX'(entry_q[i][PORT_BITS+ROB_BITS-1:0]);
      merge_slot_of[i] = SLOT_IDX'(merge_slot_q[i]);
      merge_owed[i]    = valid_q[i] && merged_q[i] && (merge_pend_q[i] || state_q[i] != WS_DONE);
    end
    for (int i = 0; i < ENTRIES; i++) begin
      // who owes what
      if (owed_q[i] && !(valid_q[i] && kind_q[i] inside {OP_START, OP_STOP, OP_RESTART}
                         && cpl_open_q[slot_of[i]])) cpl_wrong[1] = 1'b1;
      if (cpl_pend_q[i] && !owed_q[i]) cpl_wrong[2] = 1'b1;
      if (merge_owed[i] && !cpl_open_q[merge_slot_of[i]]) cpl_wrong[3] = 1'b1;
      if (valid_q[i] && ((kind_q[i] == OP_START && state_q[i] == WS_WAIT)
                         || (kind_q[i] inside {OP_STOP, OP_RESTART} && state_q[i] != WS_DONE))
          && !(owed_q[i] && !cpl_pend_q[i])) cpl_wrong[4] = 1'b1;
      if (owed_q[i] && !cpl_pend_q[i] && !(kind_q[i] == OP_START && state_q[i] == WS_WAIT)
          && !(kind_q[i] inside {OP_STOP, OP_RESTART} && state_q[i] != WS_DONE)
          && !sent_cpl_q[i]) cpl_wrong[5] = 1'b1;
      // the completion leaving now
      if (sent_cpl_q[i] && !(owed_q[i] && !cpl_pend_q[i] && slot_of[i] == cpl_slot
                             && state_q[i] != WS_WAIT
                             && !(kind_q[i] inside {OP_STOP, OP_RESTART} && state_q[i] != WS_DONE))) cpl_wrong[6] = 1'b1;
      if (sent_merge_q[i] && !(valid_q[i] && !merge_pend_q[i] && merge_slot_of[i] == cpl_slot)) begin
        cpl_wrong[7] = 1'b1;
      end
      if (order_ingress_cpl_valid && owed_q[i] && slot_of[i] == cpl_slot && !sent_cpl_q[i]) begin
        cpl_wrong[8] = 1'b1;
      end
      if (order_ingress_cpl_valid && merge_owed[i] && merge_slot_of[i] == cpl_slot) cpl_wrong[9] = 1'b1;
      // no slot owed twice
      for (int j = 0; j < ENTRIES; j++) begin
        if (j != i && owed_q[i] && owed_q[j] && slot_of[i] == slot_of[j]) cpl_wrong[10] = 1'b1;
        if (j != i && merge_owed[i] && merge_owed[j] && merge_slot_of[i] == merge_slot_of[j]) begin
          cpl_wrong[11] = 1'b1;
        end
        if (owed_q[i] && merge_owed[j] && slot_of[i] == merge_slot_of[j]) cpl_wrong[12] = 1'b1;
      end
    end
  end

  // Gates: a START or RESTART short of DONE holds its open gate entry, no
  // other holds it, and an operation carries the gate of its entry.
  logic [ENTRIES-1:0][GATE_BITS-1:0] gate_of;
  logic [ENTRIES-1:0]                gate_held;
  logic                              gate_wrong;

  always_comb begin
    gate_wrong = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      gate_of[i]   = entry_q[i][PORT_BITS+ROB_BITS+:GATE_BITS];
      gate_held[i] = valid_q[i] && kind_q[i] inside {OP_START, OP_RESTART} && state_q[i] != WS_DONE;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if (gate_held[i] && !gate_open_q[gate_of[i]]) gate_wrong = 1'b1;
      if (gate_held[i] && order_root_retire_valid && order_root_retire.gate_id == gate_of[i]) begin
        gate_wrong = 1'b1;
      end
      for (int j = 0; j < i; j++) begin
        if (gate_held[i] && gate_held[j] && gate_of[i] == gate_of[j]) gate_wrong = 1'b1;
      end
      if (leaf_open_q[i] && (issued_has_gate_q[i] != (kind_q[i] inside {OP_START, OP_RESTART})
                             || issued_gate_q[i] != gate_of[i])) gate_wrong = 1'b1;
    end
    for (int k = 0; k < 2; k++) begin
      if (k < 32'(op_count_q)) begin
        logic [WIN_BITS-1:0] index;
        index = op_buffer_q[op_read_q^1'(k)].win;
        if (32'(index) < ENTRIES
            && (op_buffer_q[op_read_q^1'(k)].gate != (kind_q[index] inside {OP_START, OP_RESTART})
                || op_buffer_q[op_read_q^1'(k)].gate_id != gate_of[index])) gate_wrong = 1'b1;
      end
    end
  end

  // the age and match matrices agree with the entry order and the blocks of
  // every pair of entries waiting or in flight
  logic order_wrong;

  always_comb begin
    order_wrong = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (j < i && valid_q[i] && valid_q[j] && state_q[i] inside {WS_IDLE, WS_ISSUED, WS_PARKED}
            && state_q[j] inside {WS_IDLE, WS_ISSUED, WS_PARKED}) begin
          if (age_q[j*(2*ENTRIES-j-1)/2+(i-j-1)] != before_q[j][i]) order_wrong = 1'b1;
          if (before_q[j][i] == before_q[i][j]) order_wrong = 1'b1;
          if (match_q[j*(2*ENTRIES-j-1)/2+(i-j-1)] != (block_q[i] == block_q[j])) order_wrong = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      a_block_state : assert (!order_wrong);
      a_gate_held : assert (!gate_wrong);
      a_owed : assert (cpl_wrong == '0);
      a_free_list : assert (!free_wrong);
      a_flight : assert (!flight_wrong);
      a_issue_buffer : assert (!buffer_wrong);
      a_wait_queue : assert (!wait_wrong);
      a_sweep_open : assert (sweep_open_q == sweep_pending
                             && sweep_finished == 4'(order_sweep_done_valid));
      a_merge_tail : assert (!tail_twice);
      a_pend_kind : assert (!pend_wrong);
      a_merge_stage : assert (cand_any_s1 == (cand_s1 != '0)
                              && (!cand_any_s1 || ((cand_s1 & (cand_s1 - 1'b1)) == '0
                                                   && 32'(new_s1) < ENTRIES && !cand_s1[new_s1]
                                                   && valid_q[new_s1] && kind_q[new_s1] == OP_RESTART
                                                   && state_q[new_s1] == WS_IDLE && !merged_q[new_s1])));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      a_age_order : assert (age_rank_seen == '1);
      a_pick_any : assert (pick_any == (pick != '0) && (pick & (pick - 1'b1)) == '0);
      a_fence_held : assert (!valid_q[FENCE_HELD] || kind_q[FENCE_HELD] == OP_FENCE_CLEAR);
      a_fence_only_held : assert ((fence_entry & ~(ENTRIES'(1) << FENCE_HELD)) == '0);
      a_harvest_behind_clear : assert (!(alloc_order_harvest_valid && order_alloc_harvest_ready
                                         && !alloc_order_harvest.handover && valid_q[FENCE_HELD]
                                         && block_q[FENCE_HELD] == alloc_order_harvest.block));
      a_sweep_shared : assert ((sweep_entry >> SHARED_ENTRIES) == '0);
      a_sweep_max : assert (32'(sweep_entries) <= WIN_SWEEP && 32'(sweep_count_q) == 32'(sweep_entries));
      a_sweep_done_once : assert (!order_sweep_done_valid || sweep_open_q != '0);
      a_block_order : assert (order_violation == '0);
      a_cpl_once : assert (!order_ingress_cpl_valid || cpl_open_q[cpl_slot]);
      a_retire_once : assert (!order_root_retire_valid || gate_open_q[order_root_retire.gate_id]);
      a_marker_once : assert (!result_gate || gate_open_q[issued_gate_q[lcache_order_result.win]]);
      a_take_valid : assert (!order_alloc_stash_take || alloc_order_stash_valid);
      a_one_issue : assert ((issue & (issue - 1'b1)) == '0);
      a_retry_alone : assert (retry_violation == '0);
      a_open_once : assert (!op_fire || !leaf_open_q[order_lcache_op.win]);
      a_expire_held : assert ((expire_entry & ~expire_mask) == '0
                              && (valid_q & expire_mask & ~expire_entry) == '0);
      a_expire_ready : assert (order_root_expire_ready == !expire_all_busy);
      a_not_lost : assert (lost == '0);
      a_op_stable :
      assert (!($past(
          order_lcache_op_valid && !lcache_order_op_ready
      ) && $past(
          rst_n
      )) || (order_lcache_op_valid && order_lcache_op == $past(
          order_lcache_op
      )));
      a_cpl_progress : assert (cpl_late == '0);
    end
  end

  // --------------------------------------------------------------------------
  // Completion pick
  // --------------------------------------------------------------------------

  // The pick mask covers the entries at or after the pointer, or none, which
  // starts the search at entry 0. Every cycle with a completion pending moves
  // the pointer past one entry or, on the first of a merged pair, clears that
  // entry's merge completion. An entry's age plus twice its distance from the
  // pointer, plus one while the entry at the pointer owes a merge completion,
  // therefore never grows, and stays within 2 x ENTRIES - 1.
  localparam int unsigned CPL_REACH = 2 * ENTRIES - 1;
  localparam int unsigned ENTRY_BITS_IDX = $clog2(ENTRIES);

  logic                      cpl_mask_wrong;
  logic [ENTRY_BITS_IDX-1:0] cpl_pointer;
  logic [       ENTRIES-1:0] cpl_reach_wrong;

  always_comb begin
    cpl_mask_wrong = ((cpl_mask_q << 1) & ~cpl_mask_q) != '0;
    cpl_pointer    = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (cpl_mask_q[i]) cpl_pointer = ENTRY_BITS_IDX'(i);
    end
    for (int i = 0; i < ENTRIES; i++) begin
      int distance;
      distance = (i >= 32'(cpl_pointer)) ? i - 32'(cpl_pointer) : i + ENTRIES - 32'(cpl_pointer);
      cpl_reach_wrong[i] = (cpl_pend_q[i] || merge_pend_q[i])
                           && 32'(cpl_age_q[i]) + 2 * distance + 32'(merge_pend_q[cpl_pointer])
                              > CPL_REACH;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      a_cpl_mask : assert (!cpl_mask_wrong);
      a_cpl_reach : assert (cpl_reach_wrong == '0);
    end
  end

  // --------------------------------------------------------------------------
  // Covers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      c_window_full : cover (ingress_order_cmd_valid && !order_ingress_cmd_ready
                             && valid_q[SHARED_ENTRIES-1:0] == '1);
      c_retry_issue : cover ((issue & retried_q) != '0);
      c_expire_full : cover (root_order_expire_valid && !order_root_expire_ready);
      c_pick_two_ready : cover (pick_any && issue == '0);
    end
  end

endmodule

bind utm_order utm_order_props #(
    .SHARED_ENTRIES(SHARED_ENTRIES),
    .EXPIRE_ENTRIES(EXPIRE_ENTRIES),
    .ENTRY_BITS    ($bits(win_entry_t))
) u_props (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ingress_order_cmd_valid  (ingress_order_cmd_valid),
    .order_ingress_cmd_ready  (order_ingress_cmd_ready),
    .ingress_order_cmd        (ingress_order_cmd),
    .order_ingress_cpl_valid  (order_ingress_cpl_valid),
    .order_ingress_cpl        (order_ingress_cpl),
    .root_order_expire_valid  (root_order_expire_valid),
    .order_root_expire_ready  (order_root_expire_ready),
    .root_order_expire        (root_order_expire),
    .order_root_retire_valid  (order_root_retire_valid),
    .order_root_retire        (order_root_retire),
    .alloc_order_stash_valid  (alloc_order_stash_valid),
    .alloc_order_stash        (alloc_order_stash),
    .order_alloc_stash_take   (order_alloc_stash_take),
    .alloc_order_full         (alloc_order_full),
    .alloc_order_harvest_valid(alloc_order_harvest_valid),
    .order_alloc_harvest_ready(order_alloc_harvest_ready),
    .alloc_order_harvest      (alloc_order_harvest),
    .order_lcache_op_valid    (order_lcache_op_valid),
    .lcache_order_op_ready    (lcache_order_op_ready),
    .order_lcache_op          (order_lcache_op),
    .lcache_order_result_valid(lcache_order_result_valid),
    .lcache_order_result      (lcache_order_result),
    .csr_order_fence_valid    (csr_order_fence_valid),
    .order_csr_fence_ready    (order_csr_fence_ready),
    .csr_order_fence          (csr_order_fence),
    .sweep_order_op_valid     (sweep_order_op_valid),
    .order_sweep_op_ready     (order_sweep_op_ready),
    .sweep_order_op           (sweep_order_op),
    .order_sweep_done_valid   (order_sweep_done_valid),
    .valid_q                  (valid_q),
    .state_q                  (state_q),
    .block_q                  (block_q),
    .entry_q                  (entry_q),
    .enter                    (enter),
    .kind_q                   (kind_q),
    .sweep_count_q            (sweep_count_q),
    .issue                    (issue),
    .merge_kill               (merge_kill),
    .cmd_index                (cmd_index),
    .cpl_pend_q               (cpl_pend_q),
    .merge_pend_q             (merge_pend_q),
    .retried_q                (retried_q),
    .result_parked            (result_parked),
    .result_retry             (result_retry),
    .pick                     (pick),
    .pick_any                 (pick_any),
    .age_q                    (u_deps.age_q),
    .free_first_q             (free_first_q),
    .free_last_q              (free_last_q),
    .free_first_index_q       (free_first_index_q),
    .free_any_q               (free_any_q),
    .free_two_q               (free_two_q),
    .wait_fifo_q              (wait_fifo_q),
    .wait_head_q              (wait_head_q),
    .wait_tail_q              (wait_tail_q),
    .wait_count_q             (wait_count_q),
    .wait_head_index_q        (wait_head_index_q),
    .wait_head_vector_q       (wait_head_vector_q),
    .op_count_q               (u_issue.op_count_q),
    .op_read_q                (u_issue.op_read_q),
    .op_write_q               (u_issue.op_write_q),
    .op_vector_q              (u_issue.op_vector_q),
    .op_buffer_q              (u_issue.op_buffer_q),
    .buffer_head_q            (u_issue.head_q),
    .cand_s1                  (u_merge.cand_s1),
    .cand_any_s1              (u_merge.cand_any_s1),
    .tail_q                   (u_merge.tail_q),
    .merged_q                 (merged_q),
    .new_s1                   (u_merge.new_s1),
    .merge_slot_q             (merge_slot_q),
    .cpl_send                 (cpl_send),
    .merge_send               (merge_send),
    .match_q                  (u_deps.match_q),
    .cpl_mask_q               (u_cpl.cpl_mask_q)
);
