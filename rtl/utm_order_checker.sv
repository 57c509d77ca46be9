// ============================================================================
// utm_order_checker.sv
// Window order, ownership and progress assertions
// ============================================================================

module utm_order_checker
  import utm_pkg::*;
#(
    parameter int unsigned SHARED_ENTRIES = WIN_COMMAND,
    parameter int unsigned EXPIRE_ENTRIES = WIN_EXPIRE,
    localparam int unsigned ENTRIES = SHARED_ENTRIES + EXPIRE_ENTRIES + WIN_HARVEST + WIN_FENCE,
    localparam int unsigned SOURCES = 6
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic         ingress_order_cmd_valid,
    input logic         order_ingress_cmd_ready,
    input win_cmd_t     ingress_order_cmd,
    input logic         order_ingress_cpl_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input completion_t  order_ingress_cpl,
    input leaf_result_t lcache_order_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         root_order_expire_valid,
    input logic         order_root_expire_ready,
    input expire_req_t  root_order_expire,
    input logic         order_root_retire_valid,
    input gate_retire_t order_root_retire,
    input logic         alloc_order_stash_valid,
    input stash_slot_t  alloc_order_stash,
    input logic         order_alloc_stash_take,
    input logic         alloc_order_harvest_valid,
    input logic         order_alloc_harvest_ready,
    input harvest_req_t alloc_order_harvest,
    input logic         order_lcache_op_valid,
    input logic         lcache_order_op_ready,
    input leaf_op_t     order_lcache_op,
    input logic         lcache_order_result_valid,
    input logic         csr_order_fence_valid,
    input logic         order_csr_fence_ready,
    input fence_clear_t csr_order_fence,
    input logic         sweep_order_op_valid,
    input logic         order_sweep_op_ready,
    input sweep_op_t    sweep_order_op,
    input logic         order_sweep_done_valid,

    // window state
    input logic                      [              ENTRIES-1:0]                 valid_q,
    input logic                      [              ENTRIES-1:0][           2:0] state_q,
    input logic                      [              ENTRIES-1:0][BLOCK_BITS-1:0] block_q,
    input logic                      [              SOURCES-1:0][   ENTRIES-1:0] enter,
    input logic                      [              ENTRIES-1:0][           3:0] kind_q,
    /* verilator lint_off UNUSEDSIGNAL */
    input utm_order_pkg::win_entry_t [              ENTRIES-1:0]                 entry_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      [              ENTRIES-1:0]                 issue,
    input logic                      [              ENTRIES-1:0]                 cpl_pend_q,
    input logic                      [              ENTRIES-1:0]                 merge_pend_q,
    input logic                      [              ENTRIES-1:0]                 cand_s1,
    input logic                      [              ENTRIES-1:0]                 replay_q,
    input logic                      [              ENTRIES-1:0]                 retried_q,
    input logic                      [$clog2(HARVEST_MAX+1)-1:0]                 harvest_count_q,
    input logic                      [  $clog2(WIN_SWEEP+1)-1:0]                 sweep_count_q,

    // admission and merge
    input logic [             WIN_BITS-1:0] cmd_index,
    input logic [              ENTRIES-1:0] merge_kill,
    input logic [              ENTRIES-1:0] pick,
    input logic                             pick_any,
    input logic [ENTRIES*(ENTRIES-1)/2-1:0] age_q,

    // admission, waiting STARTs and merge stage, for the proof invariants
    input logic [          SHARED_ENTRIES-1:0]               free_first_q,
    input logic [          SHARED_ENTRIES-1:0]               free_last_q,
    input logic [                WIN_BITS-1:0]               free_first_index_q,
    input logic                                              free_any_q,
    input logic                                              free_two_q,
    input logic [          SHARED_ENTRIES-1:0][WIN_BITS-1:0] wait_fifo_q,
    input logic [$clog2(SHARED_ENTRIES+1)-1:0]               wait_head_q,
    input logic [$clog2(SHARED_ENTRIES+1)-1:0]               wait_tail_q,
    input logic [$clog2(SHARED_ENTRIES+1)-1:0]               wait_count_q,
    input logic [                WIN_BITS-1:0]               wait_head_index_q,
    input logic [                 ENTRIES-1:0]               wait_head_vector_q,
    input logic                                              cand_any_s1,
    input logic [                WIN_BITS-1:0]               new_s1,
    input logic [                 ENTRIES-1:0]               tail_q,
    input logic [                 ENTRIES-1:0]               merged_q,
    input logic [   ENTRIES*(ENTRIES-1)/2-1:0]               match_q,
    input logic [                 ENTRIES-1:0]               cpl_mask_q
);

  localparam logic [2:0] WS_WAIT = 3'd0;
  localparam logic [2:0] WS_IDLE = 3'd1;
  localparam logic [2:0] WS_ISSUED = 3'd2;
  localparam logic [2:0] WS_PARKED = 3'd3;
  localparam logic [2:0] WS_DONE = 3'd4;
  localparam int unsigned SEQ_BITS = 32;
  localparam int unsigned CPL_SLOTS = (1 << PORT_BITS) * RSP_DEPTH;
  localparam int unsigned CPL_BOUND = 2 * ENTRIES + 2;
  localparam int unsigned EXPIRE_FIRST = SHARED_ENTRIES;
  localparam int unsigned HARVEST_HELD = SHARED_ENTRIES + EXPIRE_ENTRIES;
  localparam int unsigned FENCE_HELD = SHARED_ENTRIES + EXPIRE_ENTRIES + WIN_HARVEST;

  default clocking cb @(posedge clk);
  endclocking

  // assertions wait for a first reset
  logic reset_seen_q;

  utm_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen_q)
  );

  default disable iff (!rst_n || !reset_seen_q);

  // --------------------------------------------------------------------------
  // Checker state
  // --------------------------------------------------------------------------

  // Each entry gets a sequence number when it joins its block's order, kept
  // apart from the window's own age matrix.
  logic [          ENTRIES-1:0][ SEQ_BITS-1:0] seq_q;
  logic [         SEQ_BITS-1:0]                seq_next_q;
  logic [        CPL_SLOTS-1:0]                cpl_open_q;
  logic [     GATE_ENTRIES-1:0]                gate_open_q;
  logic [          ENTRIES-1:0][GATE_BITS-1:0] issued_gate_q;
  logic [          ENTRIES-1:0]                issued_has_gate_q;
  logic                                        cmd_fire;
  logic                                        op_fire;
  logic [$clog2(CPL_SLOTS)-1:0]                cmd_slot;
  logic [$clog2(CPL_SLOTS)-1:0]                cpl_slot;
  logic [          ENTRIES-1:0]                order_violation;
  logic                                        result_issued;
  logic                                        result_gate;

  assign cmd_fire = ingress_order_cmd_valid && order_ingress_cmd_ready;
  assign op_fire  = order_lcache_op_valid && lcache_order_op_ready;
  assign cmd_slot = {ingress_order_cmd.port, ingress_order_cmd.rob};
  assign cpl_slot = {order_ingress_cpl.port, order_ingress_cpl.rob};

  logic [SOURCES-1:0][SEQ_BITS-1:0] seq_source;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      seq_source[s] = seq_next_q + SEQ_BITS'(s);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_next_q <= '0;
    end else begin
      seq_next_q <= seq_next_q + SOURCES;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (enter[s][i]) begin
          seq_q[i] <= seq_source[s];
        end
      end
    end
    if (op_fire) begin
      issued_gate_q[order_lcache_op.win] <= order_lcache_op.gate_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_open_q        <= '0;
      gate_open_q       <= '0;
      issued_has_gate_q <= '0;
    end else begin
      if (cmd_fire) begin
        cpl_open_q[cmd_slot] <= 1'b1;
        if (ingress_order_cmd.opcode != OPC_STOP) begin
          gate_open_q[ingress_order_cmd.gate_id] <= 1'b1;
        end
      end
      if (order_ingress_cpl_valid) begin
        cpl_open_q[cpl_slot] <= 1'b0;
      end
      if (order_root_retire_valid) begin
        gate_open_q[order_root_retire.gate_id] <= 1'b0;
      end
      if (op_fire) begin
        issued_has_gate_q[order_lcache_op.win] <= order_lcache_op.gate;
      end
      if (result_gate) begin
        gate_open_q[issued_gate_q[lcache_order_result.win]] <= 1'b0;
      end
    end
  end

  assign result_issued = valid_q[lcache_order_result.win]
                         && state_q[lcache_order_result.win] == WS_ISSUED;
  assign result_gate   = lcache_order_result_valid && lcache_order_result.result == RES_DONE
                         && issued_has_gate_q[lcache_order_result.win];

  // An entry may issue while older entries of its block are in flight, but
  // not while one of them is not yet issued or is parked (W1). A retried
  // entry issues again only with no entry of its block in flight (W2).
  logic [ENTRIES-1:0] retry_violation;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      order_violation[i] = 1'b0;
      retry_violation[i] = 1'b0;
      for (int j = 0; j < ENTRIES; j++) begin
        if (issue[i] && j != i && valid_q[j] && block_q[j] == block_q[i]
            && (state_q[j] == WS_IDLE || state_q[j] == WS_PARKED
                || (lcache_order_result_valid && 32'(lcache_order_result.win) == j
                    && lcache_order_result.result != RES_DONE))
            && $signed(
                seq_q[j] - seq_q[i]
            ) < 0) begin
          order_violation[i] = 1'b1;
        end
        if (issue[i] && retried_q[i] && j != i && valid_q[j] && block_q[j] == block_q[i]
            && state_q[j] == WS_ISSUED) begin
          retry_violation[i] = 1'b1;
        end
      end
    end
  end

  // An operation is open in the leaf cache from its handshake to its
  // result. One that reaches the leaf cache after an older operation of its
  // block was parked or retried depends on the leaf cache to hold it back.
  logic [ENTRIES-1:0] leaf_open_q;
  logic               follow;
  logic               late_follow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_open_q <= '0;
    end else begin
      if (lcache_order_result_valid) begin
        leaf_open_q[lcache_order_result.win] <= 1'b0;
      end
      if (op_fire) begin
        leaf_open_q[order_lcache_op.win] <= 1'b1;
      end
    end
  end

  always_comb begin
    follow      = 1'b0;
    late_follow = 1'b0;
    for (int j = 0; j < ENTRIES; j++) begin
      if (op_fire && leaf_open_q[j] && j != 32'(order_lcache_op.win)
          && block_q[j] == order_lcache_op.block) begin
        follow = 1'b1;
      end
      if (op_fire && !order_lcache_op.replay && j != 32'(order_lcache_op.win) && valid_q[j]
          && block_q[j] == order_lcache_op.block
          && (state_q[j] == WS_PARKED || (state_q[j] == WS_IDLE && retried_q[j]))
          && $signed(
              seq_q[j] - seq_q[order_lcache_op.win]
          ) < 0) begin
        late_follow = 1'b1;
      end
    end
  end

  // The leaf cache must not execute an operation while an older one of its
  // block is parked or waits to be issued again.
  logic result_early;

  always_comb begin
    result_early = 1'b0;
    for (int j = 0; j < ENTRIES; j++) begin
      if (lcache_order_result_valid && lcache_order_result.result == RES_DONE
          && j != 32'(lcache_order_result.win) && valid_q[j]
          && block_q[j] == block_q[lcache_order_result.win]
          && (state_q[j] == WS_PARKED
              || (state_q[j] == WS_IDLE && (replay_q[j] || retried_q[j])))
          && $signed(
              seq_q[j] - seq_q[lcache_order_result.win]
          ) < 0) begin
        result_early = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------

  a_op_stable :
  assert property (order_lcache_op_valid && !lcache_order_op_ready |=>
                   order_lcache_op_valid && $stable(
      order_lcache_op
  ))
  else $error("leaf operation changed while stalled");

  a_cmd_stable :
  assert property (ingress_order_cmd_valid && !order_ingress_cmd_ready |=>
                   ingress_order_cmd_valid && $stable(
      ingress_order_cmd
  ))
  else $error("command changed while stalled");

  a_expire_stable :
  assert property (root_order_expire_valid && !order_root_expire_ready |=>
                   root_order_expire_valid && $stable(
      root_order_expire
  ))
  else $error("expire request changed while stalled");

  a_harvest_stable :
  assert property (alloc_order_harvest_valid && !order_alloc_harvest_ready |=>
                   alloc_order_harvest_valid && $stable(
      alloc_order_harvest
  ))
  else $error("harvest request changed while stalled");

  a_pick_any :
  assert property (pick_any == (pick != '0) && $onehot0(pick))
  else $error("pick is not one-hot or disagrees with its OR");

  // Age order is a strict total order exactly when the counts of older
  // entries are all distinct, which needs no loop over triples.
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

  a_age_order :
  assert property (age_rank_seen == '1)
  else $error("window age matrix is not a total order");

  // --------------------------------------------------------------------------
  // Admission and merge invariants of the proofs
  // --------------------------------------------------------------------------

  function automatic logic [WIN_BITS-1:0] index_of(logic [ENTRIES-1:0] vector);
    index_of = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (vector[i]) index_of |= WIN_BITS'(i);
    end
  endfunction

  logic free_wrong;
  logic wait_wrong;
  logic tail_twice;
  logic pend_wrong;

  always_comb begin
    logic [SHARED_ENTRIES-1:0] valid_shared;
    valid_shared = valid_q[SHARED_ENTRIES-1:0];
    free_wrong = (free_first_q & valid_shared) != '0 || (free_last_q & valid_shared) != '0
                 || !$onehot0(free_first_q) || !$onehot0(free_last_q) ||
        free_any_q != (free_first_q != '0) || (free_first_q == '0) != (free_last_q == '0) ||
        free_first_q > free_last_q || free_two_q != (free_first_q != free_last_q) ||
        free_first_index_q != index_of(ENTRIES'(free_first_q));
  end

  always_comb begin
    logic [ENTRIES-1:0] queued;
    queued = '0;
    wait_wrong = 32'(wait_count_q) > SHARED_ENTRIES || 32'(wait_head_q) >= SHARED_ENTRIES
                 || 32'(wait_tail_q) >= SHARED_ENTRIES
                 || 32'(wait_tail_q) != (32'(wait_head_q) + 32'(wait_count_q)) % SHARED_ENTRIES;
    for (int k = 0; k < SHARED_ENTRIES; k++) begin
      logic [WIN_BITS-1:0] index;
      index = wait_fifo_q[(32'(wait_head_q)+k)%SHARED_ENTRIES];
      if (k < 32'(wait_count_q)) begin
        if (32'(index) >= SHARED_ENTRIES || queued[index]) wait_wrong = 1'b1;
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

  always_comb begin
    tail_twice = 1'b0;
    pend_wrong = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < i; j++) begin
        if (tail_q[i] && tail_q[j] && block_q[i] == block_q[j]) tail_twice = 1'b1;
      end
      if ((cpl_pend_q[i] || merge_pend_q[i])
          && !(valid_q[i] && kind_q[i] inside {OP_START, OP_STOP, OP_RESTART}))
        pend_wrong = 1'b1;
      if ((cpl_pend_q[i] || merge_pend_q[i]) && kind_q[i] != OP_START && state_q[i] != WS_DONE) begin
        pend_wrong = 1'b1;
      end
      if (merge_pend_q[i] && !merged_q[i]) pend_wrong = 1'b1;
      if (valid_q[i] && merged_q[i] && kind_q[i] != OP_RESTART) pend_wrong = 1'b1;
    end
  end

  // Age and match of every pair waiting or in flight agree with the order in
  // which the two joined and with their blocks.
  logic block_state_wrong;

  always_comb begin
    block_state_wrong = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < i; j++) begin
        if (valid_q[i] && valid_q[j] && state_q[i] inside {WS_IDLE, WS_ISSUED, WS_PARKED}
            && state_q[j] inside {WS_IDLE, WS_ISSUED, WS_PARKED}) begin
          if (age_q[j*(2*ENTRIES-j-1)/2+(i-j-1)] != ($signed(seq_q[j] - seq_q[i]) < 0)) begin
            block_state_wrong = 1'b1;
          end
          if (match_q[j*(2*ENTRIES-j-1)/2+(i-j-1)] != (block_q[i] == block_q[j])) begin
            block_state_wrong = 1'b1;
          end
        end
      end
    end
  end

  a_block_state :
  assert property (!block_state_wrong)
  else $error("age or match matrix disagrees with the entry order or the blocks");

  // A START or RESTART short of DONE holds its open gate entry alone, and an
  // operation open in the leaf cache carries the gate of its entry.
  logic gate_held_wrong;

  always_comb begin
    gate_held_wrong = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      logic [GATE_BITS-1:0] gate;
      logic                 held;
      gate = entry_q[i].gate_id;
      held = valid_q[i] && kind_q[i] inside {OP_START, OP_RESTART} && state_q[i] != WS_DONE;
      if (held && !gate_open_q[gate]) gate_held_wrong = 1'b1;
      if (held && order_root_retire_valid && order_root_retire.gate_id == gate)
        gate_held_wrong = 1'b1;
      if (leaf_open_q[i] && (issued_has_gate_q[i] != (kind_q[i] inside {OP_START, OP_RESTART})
                             || issued_gate_q[i] != gate))
        gate_held_wrong = 1'b1;
      for (int j = 0; j < i; j++) begin
        if (held && valid_q[j] && kind_q[j] inside {OP_START, OP_RESTART} && state_q[j] != WS_DONE
            && entry_q[j].gate_id == gate)
          gate_held_wrong = 1'b1;
      end
    end
  end

  a_gate_held :
  assert property (!gate_held_wrong)
  else $error("gate entry not held by exactly one START or RESTART");

  a_free_list :
  assert property (!free_wrong)
  else $error("free shared entries disagree with the valid entries");

  a_wait_queue :
  assert property (!wait_wrong)
  else $error("waiting START queue disagrees with the WAIT entries");

  a_merge_tail :
  assert property (!tail_twice)
  else $error("two tail entries of one block");

  a_pend_kind :
  assert property (!pend_wrong)
  else $error("completion pending on an entry that cannot owe one");

  a_merge_stage :
  assert property (cand_any_s1 == (cand_s1 != '0)
                   && (!cand_any_s1 || ((cand_s1 & (cand_s1 - 1'b1)) == '0
                                        && 32'(new_s1) < ENTRIES && !cand_s1[new_s1]
                                        && valid_q[new_s1] && kind_q[new_s1] == OP_RESTART
                                        && state_q[new_s1] == WS_IDLE && !merged_q[new_s1])))
  else $error("merge stage holds no single candidate or no fresh RESTART");

  a_take_valid :
  assert property (order_alloc_stash_take |-> alloc_order_stash_valid)
  else $error("stash taken while empty");

  // --------------------------------------------------------------------------
  // Stash slots against the window
  // --------------------------------------------------------------------------

  // A START holds its slot from the take until its leaf write is answered
  // RES_DONE. Until then the slot is RESERVED in its block and in no stash.
  logic [BLOCK_BITS-1:0] take_block;
  logic [    D_BITS-1:0] take_offset;
  logic [   ENTRIES-1:0] slot_held;
  logic                  take_behind_clear;

  assign take_block = alloc_order_stash.slot[SLOT_BITS-1:D_BITS];
  assign take_offset = alloc_order_stash.slot[D_BITS-1:0];
  assign take_behind_clear = valid_q[FENCE_HELD] && block_q[FENCE_HELD] == take_block;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      slot_held[i] = valid_q[i] && kind_q[i] == OP_START
                     && state_q[i] != WS_WAIT && state_q[i] != WS_DONE
                     && block_q[i] == take_block && entry_q[i].offset == take_offset;
    end
  end

  a_take_unique :
  assert property (order_alloc_stash_take |-> slot_held == '0)
  else
    $error(
        "stash slot %0h taken while the START in entries %b still holds it",
        $sampled(
            alloc_order_stash.slot
        ),
        $sampled(
            slot_held
        )
    );

  a_harvest_behind_clear :
  assert property (alloc_order_harvest_valid && order_alloc_harvest_ready
                   && !alloc_order_harvest.handover
                   |-> !(valid_q[FENCE_HELD] && block_q[FENCE_HELD] == alloc_order_harvest.block))
  else
    $error(
        "HARVEST of block %0d taken behind its fence clear", $sampled(alloc_order_harvest.block)
    );

  // --------------------------------------------------------------------------
  // Window invariants
  // --------------------------------------------------------------------------

  a_result_issued :
  assert property (lcache_order_result_valid |-> result_issued)
  else $error("result for entry %0d, which is not issued", lcache_order_result.win);

  a_result_in_order :
  assert property (!result_early)
  else
    $error(
        "leaf cache executed entry %0d ahead of an older parked or retried one",
        lcache_order_result.win
    );

  a_block_order :
  assert property (order_violation == '0)
  else $error("operation issued ahead of an older one of its block");

  a_retry_alone :
  assert property (retry_violation == '0)
  else $error("retried operation issued while another of its block is in flight");

  a_open_once :
  assert property (op_fire |-> !leaf_open_q[order_lcache_op.win])
  else $error("entry %0d sent to the leaf cache while it is open there", order_lcache_op.win);

  a_harvest_max :
  assert property (32'(harvest_count_q) <= HARVEST_MAX)
  else $error("more than HARVEST_MAX harvests in the window");

  a_one_issue :
  assert property ($onehot0(issue))
  else $error("more than one operation issued");

  a_one_candidate :
  assert property ($onehot0(cand_s1))
  else $error("more than one tail of one block");

  for (genvar i = SHARED_ENTRIES; i < ENTRIES; i++) begin : g_held
    a_wait_shared :
    assert property (!(valid_q[i] && state_q[i] == WS_WAIT))
    else $error("held entry %0d waits for a slot", i);
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    a_cpl_progress :
    assert property ($rose(
        cpl_pend_q[i] || merge_pend_q[i]
    ) |-> ##[1:CPL_BOUND] !(cpl_pend_q[i] || merge_pend_q[i]))
    else $error("completion of entry %0d not sent within %0d cycles", i, CPL_BOUND);
  end

  // Completion pick. An entry's age plus twice its distance from the pick
  // pointer, plus one while the entry at the pointer owes a merge
  // completion, never grows, so it bounds the wait.
  localparam int unsigned CPL_REACH = 2 * ENTRIES - 1;

  logic [        ENTRIES-1:0][7:0] cpl_age_q;
  logic [$clog2(ENTRIES)-1:0]      cpl_pointer;
  logic [        ENTRIES-1:0]      cpl_reach_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_age_q <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (!(cpl_pend_q[i] || merge_pend_q[i])) begin
          cpl_age_q[i] <= '0;
        end else if (cpl_age_q[i] != '1) begin
          cpl_age_q[i] <= cpl_age_q[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    cpl_pointer = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (cpl_mask_q[i]) cpl_pointer = $clog2(ENTRIES)'(i);
    end
    for (int i = 0; i < ENTRIES; i++) begin
      int distance;
      distance = (i >= 32'(cpl_pointer)) ? i - 32'(cpl_pointer) : i + ENTRIES - 32'(cpl_pointer);
      cpl_reach_wrong[i] = (cpl_pend_q[i] || merge_pend_q[i])
                           && 32'(cpl_age_q[i]) + 2 * distance + 32'(merge_pend_q[cpl_pointer])
                              > CPL_REACH;
    end
  end

  a_cpl_mask :
  assert property (((cpl_mask_q << 1) & ~cpl_mask_q) == '0)
  else $error("completion pick mask %b is not a suffix", cpl_mask_q);

  a_cpl_reach :
  assert property (cpl_reach_wrong == '0)
  else $error("pending completion too far from the pick pointer (entries %b)", cpl_reach_wrong);

  // --------------------------------------------------------------------------
  // Held entries, fence clear and sweeps
  // --------------------------------------------------------------------------

  logic                         fence_fire;
  logic                         sweep_fire;
  logic [          ENTRIES-1:0] is_sweep;
  logic [          ENTRIES-1:0] is_fence;
  logic [$clog2(ENTRIES+1)-1:0] sweep_entries;
  logic [                  7:0] sweep_open_q;

  assign fence_fire = csr_order_fence_valid && order_csr_fence_ready;
  assign sweep_fire = sweep_order_op_valid && order_sweep_op_ready;

  always_comb begin
    sweep_entries = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      is_sweep[i] = valid_q[i] && (kind_q[i] == OP_SWEEP || kind_q[i] == OP_REBUILD);
      is_fence[i] = valid_q[i] && kind_q[i] == OP_FENCE_CLEAR;
      sweep_entries += ($clog2(ENTRIES + 1))'(is_sweep[i]);
    end
  end

  // sweep operations accepted and not yet reported done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_open_q <= '0;
    end else begin
      sweep_open_q <= sweep_open_q + 8'(sweep_fire) - 8'(order_sweep_done_valid);
    end
  end

  a_fence_stable :
  assert property (csr_order_fence_valid && !order_csr_fence_ready |=>
                   csr_order_fence_valid && $stable(
      csr_order_fence
  ))
  else $error("fence clear changed while stalled");

  a_sweep_stable :
  assert property (sweep_order_op_valid && !order_sweep_op_ready |=>
                   sweep_order_op_valid && $stable(
      sweep_order_op
  ))
  else $error("sweep operation changed while stalled");

  a_sweep_kind :
  assert property (sweep_order_op_valid |->
                   sweep_order_op.kind == OP_SWEEP || sweep_order_op.kind == OP_REBUILD)
  else $error("sweep offered an operation of kind %0d", sweep_order_op.kind);

  a_sweep_max :
  assert property (32'(sweep_count_q) <= WIN_SWEEP && 32'(sweep_entries) <= WIN_SWEEP)
  else $error("more than WIN_SWEEP sweep operations in the window");

  a_sweep_count :
  assert property (32'(sweep_count_q) == 32'(sweep_entries))
  else $error("sweep count %0d, %0d sweep entries", sweep_count_q, sweep_entries);

  a_sweep_done_once :
  assert property (order_sweep_done_valid |-> sweep_open_q != '0)
  else $error("sweep done reported with no sweep operation open");

  a_sweep_done_bound :
  assert property (32'(sweep_open_q) <= WIN_SWEEP)
  else $error("sweep operations accepted beyond WIN_SWEEP");

  a_fence_ready :
  assert property (order_csr_fence_ready == !valid_q[FENCE_HELD])
  else $error("fence clear not admitted into a free held entry");

  a_fence_held_only :
  assert property ((is_fence & ~(ENTRIES'(1) << FENCE_HELD)) == '0)
  else $error("fence clear outside its held entry");

  a_fence_entry_kind :
  assert property (valid_q[FENCE_HELD] |-> kind_q[FENCE_HELD] == OP_FENCE_CLEAR)
  else $error("held fence entry taken by kind %0d", kind_q[FENCE_HELD]);

  a_harvest_entry_kind :
  assert property (valid_q[HARVEST_HELD] |-> kind_q[HARVEST_HELD] == OP_HARVEST)
  else $error("held harvest entry taken by kind %0d", kind_q[HARVEST_HELD]);

  for (genvar e = EXPIRE_FIRST; e < EXPIRE_FIRST + EXPIRE_ENTRIES; e++) begin : g_expire_held
    a_expire_entry_kind :
    assert property (valid_q[e] |-> kind_q[e] == OP_EXPIRE)
    else $error("held expire entry %0d taken by kind %0d", e, kind_q[e]);
  end

  logic [ENTRIES-1:0] is_expire;
  logic [ENTRIES-1:0] expire_mask;

  assign expire_mask = ((ENTRIES'(1) << EXPIRE_ENTRIES) - 1'b1) << EXPIRE_FIRST;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      is_expire[i] = valid_q[i] && kind_q[i] == OP_EXPIRE;
    end
  end

  a_expire_held_only :
  assert property ((is_expire & ~expire_mask) == '0)
  else $error("EXPIRE outside the EXPIRE entries");

  a_expire_ready :
  assert property (order_root_expire_ready == ((valid_q & expire_mask) != expire_mask))
  else $error("EXPIRE refused with an EXPIRE entry free, or admitted with none");

  a_sweep_shared :
  assert property ((is_sweep >> SHARED_ENTRIES) == '0)
  else $error("sweep operation in a held entry");

  // --------------------------------------------------------------------------
  // Nothing lost or duplicated
  // --------------------------------------------------------------------------

  a_cmd_once :
  assert property (cmd_fire |-> !cpl_open_q[cmd_slot])
  else $error("command accepted for a response slot still open");

  a_cpl_once :
  assert property (order_ingress_cpl_valid |-> cpl_open_q[cpl_slot])
  else
    $error(
        "completion for port %0d slot %0d, which has none open",
        order_ingress_cpl.port,
        order_ingress_cpl.rob
    );

  a_retire_once :
  assert property (order_root_retire_valid |-> gate_open_q[order_root_retire.gate_id])
  else $error("gate entry %0d retired twice", order_root_retire.gate_id);

  a_marker_once :
  assert property (result_gate |-> gate_open_q[issued_gate_q[lcache_order_result.win]])
  else $error("gate entry returned twice");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_merge :
  cover property (order_root_retire_valid && $past(cmd_fire));

  c_expire_with_cmd :
  cover property (root_order_expire_valid && order_root_expire_ready && cmd_fire);

  c_window_full :
  cover property (ingress_order_cmd_valid && !order_ingress_cmd_ready);

  c_parked :
  cover property (lcache_order_result_valid && lcache_order_result.result == RES_PARKED);

  c_retry :
  cover property (lcache_order_result_valid && lcache_order_result.result == RES_RETRY);

  c_sweep_full :
  cover property (sweep_order_op_valid && !order_sweep_op_ready && 32'(sweep_count_q) == WIN_SWEEP);

  c_sweep_with_cmd :
  cover property (sweep_order_op_valid && ingress_order_cmd_valid && |valid_q[SHARED_ENTRIES-1:0]);

  c_fence_busy :
  cover property (csr_order_fence_valid && !order_csr_fence_ready);

  c_follow :
  cover property (follow);

  c_late_follow :
  cover property (late_follow);

  c_expire_full :
  cover property (root_order_expire_valid && !order_root_expire_ready);

  c_take_behind_clear :
  cover property (order_alloc_stash_take && take_behind_clear);

  c_harvest_held :
  cover property (alloc_order_harvest_valid && !alloc_order_harvest.handover
                  && valid_q[FENCE_HELD] && block_q[FENCE_HELD] == alloc_order_harvest.block);

  // --------------------------------------------------------------------------
  // Completions owed
  // --------------------------------------------------------------------------

  // A command entry owes one completion for the port and response slot it
  // entered with. It may leave the window only after that completion, or
  // when a merge removes it, because the younger RESTART then answers for it.
  // The debt ends at the merge, so that the entry's next occupant (a HARVEST
  // or a sweep operation) does not inherit it.
  logic [ENTRIES-1:0][$clog2(CPL_SLOTS)-1:0] owed_slot_q;
  logic [ENTRIES-1:0]                        owed_q;
  logic [ENTRIES-1:0]                        owed_valid_q;
  logic [ENTRIES-1:0]                        owed_kill_q;
  logic [ENTRIES-1:0]                        owed_lost;

  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      owed_slot_q[cmd_index] <= cmd_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q       <= '0;
      owed_valid_q <= '0;
      owed_kill_q  <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        owed_valid_q[i] <= valid_q[i] && owed_q[i];
        owed_kill_q[i]  <= merge_kill[i];
        if (cmd_fire && 32'(cmd_index) == i) begin
          owed_q[i] <= 1'b1;
        end else if (merge_kill[i]
                     || (order_ingress_cpl_valid && valid_q[i] && owed_slot_q[i] == cpl_slot)) begin
          owed_q[i] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      owed_lost[i] = owed_valid_q[i] && !valid_q[i] && !owed_kill_q[i] && owed_q[i];
    end
  end

  a_not_lost :
  assert property (owed_lost == '0)
  else $error("entry left the window owing its completion (entries %b)", $sampled(owed_lost));

endmodule

bind utm_order utm_order_checker #(
    .SHARED_ENTRIES(SHARED_ENTRIES),
    .EXPIRE_ENTRIES(EXPIRE_ENTRIES)
) u_checker (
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
    .enter                    (enter),
    .kind_q                   (kind_q),
    .entry_q                  (entry_q),
    .issue                    (issue),
    .cpl_pend_q               (cpl_pend_q),
    .merge_pend_q             (merge_pend_q),
    .cand_s1                  (cand_s1),
    .replay_q                 (replay_q),
    .retried_q                (retried_q),
    .harvest_count_q          (harvest_count_q),
    .sweep_count_q            (sweep_count_q),
    .cmd_index                (cmd_index),
    .merge_kill               (merge_kill),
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
    .cand_any_s1              (u_merge.cand_any_s1),
    .new_s1                   (u_merge.new_s1),
    .tail_q                   (u_merge.tail_q),
    .merged_q                 (merged_q),
    .match_q                  (u_deps.match_q),
    .cpl_mask_q               (u_cpl.cpl_mask_q)
);
