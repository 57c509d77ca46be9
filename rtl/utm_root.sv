// ============================================================================
// utm_root.sv
// Time base, root register and pop sequencing
// ============================================================================

module utm_root
  import utm_pkg::*;
(
  input logic        clk,
  input logic        rst_n,
  input global_cfg_t cfg,

  // time base and root
  output logic [TIME_BITS-1:0] now,
  output logic                 tick,
  output min_t                 root_min,

  // time base writes from the registers
  input  logic                 csr_root_now_valid,
  input  logic [TIME_BITS-1:0] csr_root_now,
  output logic                 root_csr_idle,

  // updates from level 1
  input logic    level_root_upd_valid,
  input update_t level_root_upd,

  // pop gate
  input  logic                         ingress_root_gate_valid,
  input  logic         [TIME_BITS-1:0] ingress_root_gate_deadline,
  output logic                         root_ingress_gate_ready,
  output logic         [GATE_BITS-1:0] root_ingress_gate_id,
  input  logic                         order_root_retire_valid,
  input  gate_retire_t                 order_root_retire,

  // expiry requests
  output logic        root_order_expire_valid,
  input  logic        order_root_expire_ready,
  output expire_req_t root_order_expire,

  // prefetch
  output logic                                  root_lcache_prefetch_valid,
  input  logic                                  lcache_root_prefetch_ready,
  output logic [BLOCK_BITS-1:0]                 root_lcache_prefetch_block,
  output logic [    LEVELS-2:0]                 root_level_rd_valid,
  output logic [    LEVELS-2:0][BLOCK_BITS-1:0] root_level_rd_row,
  input  logic [    LEVELS-2:0]                 level_root_rd_valid,
  input  min_t [    LEVELS-2:0][         D-1:0] level_root_rd_data
);

  // --------------------------------------------------------------------------
  // Prescaler and time base
  // --------------------------------------------------------------------------

  logic [TIME_BITS-1:0] prescale_count_q;
  logic [TIME_BITS-1:0] prescale_count_next;
  logic [TIME_BITS-1:0] prescale_seen_q;
  logic                 prescale_running;
  logic                 prescale_changed;
  logic                 prescale_due;
  logic                 prescale_wrap;
  logic [TIME_BITS-1:0] now_q;
  logic                 tick_q;

  // A new prescaler value or a write of now restarts the count towards the
  // next tick. A write wins over a tick in the same cycle and hides it.
  assign prescale_running    = cfg.prescaler != '0;
  assign prescale_changed    = cfg.prescaler != prescale_seen_q;
  assign prescale_count_next = prescale_count_q + 1'b1;
  assign prescale_due        = prescale_count_next >= cfg.prescaler;
  assign prescale_wrap       = prescale_running && !prescale_changed && prescale_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_seen_q <= '0;
    end else if (prescale_changed) begin
      prescale_seen_q <= cfg.prescaler;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_count_q <= '0;
    end else if (prescale_changed || prescale_wrap || csr_root_now_valid) begin
      prescale_count_q <= '0;
    end else if (prescale_running) begin
      prescale_count_q <= prescale_count_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else if (csr_root_now_valid) begin
      now_q <= csr_root_now;
    end else if (prescale_wrap) begin
      now_q <= now_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= 1'b0;
    end else begin
      tick_q <= prescale_wrap && !csr_root_now_valid;
    end
  end

  assign now  = now_q;
  assign tick = tick_q;

  // --------------------------------------------------------------------------
  // Root register
  // --------------------------------------------------------------------------

  min_t root_q;
  logic root_load;

  // the idle flag reads only the valid bit of the next root
  /* verilator lint_off UNUSEDSIGNAL */
  min_t root_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign root_load = level_root_upd_valid && level_root_upd.upd;
  assign root_next = root_load ? level_root_upd.min : root_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_q <= '0;
    end else if (root_load) begin
      root_q <= level_root_upd.min;
    end
  end

  assign root_min = root_q;

  // --------------------------------------------------------------------------
  // Pop gate
  // --------------------------------------------------------------------------

  logic [GATE_ENTRIES-1:0]                gate_valid_q;
  logic [GATE_ENTRIES-1:0]                gate_valid_next;
  logic [GATE_ENTRIES-1:0][TIME_BITS-1:0] gate_deadline_q;
  logic [GATE_ENTRIES-1:0]                gate_insert;
  logic [GATE_ENTRIES-1:0]                gate_retire;
  logic [   GATE_BITS-1:0]                gate_free_id;

  // lowest free entry
  always_comb begin
    gate_free_id = '0;
    for (int i = GATE_ENTRIES - 1; i >= 0; i--) begin
      if (!gate_valid_q[i]) begin
        gate_free_id = GATE_BITS'(i);
      end
    end
  end

  assign root_ingress_gate_ready = !(&gate_valid_q);
  assign root_ingress_gate_id    = gate_free_id;

  always_comb begin
    gate_insert = '0;
    gate_retire = '0;
    if (ingress_root_gate_valid && root_ingress_gate_ready) begin
      gate_insert[root_ingress_gate_id] = 1'b1;
    end
    if (level_root_upd_valid && level_root_upd.gate) begin
      gate_retire[level_root_upd.gate_id] = 1'b1;
    end
    if (order_root_retire_valid) begin
      gate_retire[order_root_retire.gate_id] = 1'b1;
    end
  end

  assign gate_valid_next = (gate_valid_q & ~gate_retire) | gate_insert;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_valid_q <= '0;
    end else begin
      gate_valid_q <= gate_valid_next;
    end
  end

  for (genvar i = 0; i < GATE_ENTRIES; i++) begin : g_gate
    always_ff @(posedge clk) begin
      if (gate_insert[i]) begin
        gate_deadline_q[i] <= ingress_root_gate_deadline;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pop decision: keys
  // --------------------------------------------------------------------------

  // The root, the gate and now are sampled in one cycle, keys are formed in
  // that stage and compared in the next. A snapshot is fresh only when no pop
  // was outstanding or being raised when it was taken.
  //
  // The gate may miss an entry inserted in the snapshot cycle or after it.
  // That is safe: ingress forms such a deadline from a now no earlier than the
  // snapshot now, and a root that is due in the snapshot has a deadline at or
  // before that now, so the missed entry is never earlier than the root.
  min_t                                   snap_root_q;
  logic [   TIME_BITS-1:0]                snap_root_key_q;
  logic [GATE_ENTRIES-1:0]                snap_gate_valid_q;
  logic [GATE_ENTRIES-1:0][TIME_BITS-1:0] snap_gate_key_q;
  logic                                   snap_fresh_q;
  logic                                   pop_pending_q;
  logic                                   pop_decide;
  logic [  BLOCK_BITS-1:0]                decide_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_fresh_q <= 1'b0;
    end else begin
      snap_fresh_q <= !pop_pending_q && !pop_decide;
    end
  end

  always_ff @(posedge clk) begin
    snap_root_q       <= root_q;
    snap_root_key_q   <= key_of(root_q.deadline, now_q);
    snap_gate_valid_q <= gate_valid_q;
  end

  for (genvar i = 0; i < GATE_ENTRIES; i++) begin : g_gate_key
    always_ff @(posedge clk) begin
      snap_gate_key_q[i] <= key_of(gate_deadline_q[i], now_q);
    end
  end

  // --------------------------------------------------------------------------
  // Pop decision: compare
  // --------------------------------------------------------------------------

  logic [GATE_ENTRIES-1:0] gate_earlier;
  logic                    root_due;
  logic                    gate_holds;

  for (genvar i = 0; i < GATE_ENTRIES; i++) begin : g_gate_cmp
    assign gate_earlier[i] = snap_gate_valid_q[i] && key_before(
        snap_gate_key_q[i], snap_root_key_q
    );
  end

  assign decide_block = snap_root_q.slot[SLOT_BITS-1:D_BITS];
  assign root_due   = snap_root_q.valid && ($signed(snap_root_key_q) <= 0);
  assign gate_holds = |gate_earlier;
  assign pop_decide = snap_fresh_q && !pop_pending_q && root_due && !gate_holds;

  // --------------------------------------------------------------------------
  // Pops of one deadline
  // --------------------------------------------------------------------------

  // A pop of deadline T is decided from the root only when no pop is
  // outstanding. Until every marker of T has returned, further pops of T may
  // follow for other blocks, from the root or from the blocks that the walk
  // found last. That is safe: when T was decided nothing earlier was live or
  // held by the gate, and every insert accepted since is not earlier than T,
  // so all events of the group share one deadline and the next group waits
  // for the last marker. A block among the last RECENT popped for T is not
  // asked for again, because its EXPIRE has taken or will take every timer of
  // T in it. Matches are registered, and a decision holds the next for two
  // cycles so that no match can name a block just popped.
  localparam int unsigned POPS_MAX   = WIN_EXPIRE;
  localparam int unsigned POP_COUNT_BITS = $clog2(POPS_MAX + 1);
  localparam int unsigned RECENT     = 8;
  localparam int unsigned NEXT       = 4;

  logic                   expire_valid_q;
  expire_req_t            expire_q;
  logic                   pop_marker;
  logic [ POP_COUNT_BITS-1:0] pop_count_q;
  logic [ POP_COUNT_BITS-1:0] pop_count_next;
  logic                   pop_more;
  logic                   pop_raise;
  logic [ BLOCK_BITS-1:0] raise_block;
  logic [  TIME_BITS-1:0] raise_deadline;
  logic [            1:0] raise_recent_q;

  logic [  TIME_BITS-1:0] group_deadline_q;
  logic [     RECENT-1:0] recent_valid_q;
  logic [ BLOCK_BITS-1:0] recent_block_q   [RECENT];

  logic [       NEXT-1:0] next_valid_q;
  logic [ BLOCK_BITS-1:0] next_block_q     [NEXT];
  logic [  TIME_BITS-1:0] next_deadline_q  [NEXT];
  logic [       NEXT-1:0] next_match_q;
  logic                   root_match_q;
  logic [$clog2(NEXT)-1:0] next_pick;

  assign pop_marker = level_root_upd_valid && level_root_upd.pop;

  function automatic logic in_group(logic [BLOCK_BITS-1:0] block,
                                    logic [RECENT-1:0] valid,
                                    logic [BLOCK_BITS-1:0] blocks[RECENT]);
    for (int g = 0; g < RECENT; g++) begin
      if (valid[g] && blocks[g] == block) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // candidates of the group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_match_q <= '0;
      root_match_q <= 1'b0;
    end else begin
      for (int j = 0; j < NEXT; j++) begin
        next_match_q[j] <= next_valid_q[j] && next_deadline_q[j] == group_deadline_q
                           && !in_group(next_block_q[j], recent_valid_q, recent_block_q);
      end
      root_match_q <= snap_root_q.valid && snap_root_q.deadline == group_deadline_q
                      && !in_group(decide_block, recent_valid_q, recent_block_q);
    end
  end

  always_comb begin
    next_pick = '0;
    for (int j = NEXT - 1; j >= 0; j--) begin
      if (next_match_q[j]) begin
        next_pick = $clog2(NEXT)'(j);
      end
    end
  end

  assign pop_more = pop_count_q != '0 && pop_count_q < POP_COUNT_BITS'(POPS_MAX) && !expire_valid_q
                    && raise_recent_q == '0 && (root_match_q || next_match_q != '0);
  assign pop_raise = pop_decide || pop_more;

  // the root block first, so a group of one block never needs the walk
  always_comb begin
    if (pop_decide || root_match_q) begin
      raise_block    = decide_block;
      raise_deadline = snap_root_q.deadline;
    end else begin
      raise_block    = next_block_q[next_pick];
      raise_deadline = group_deadline_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raise_recent_q <= '0;
    end else begin
      raise_recent_q <= {raise_recent_q[0], pop_raise};
    end
  end

  // a decision of a new deadline starts the record again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid_q <= '0;
    end else if (pop_decide && snap_root_q.deadline != group_deadline_q) begin
      recent_valid_q <= RECENT'(1);
    end else if (pop_raise) begin
      recent_valid_q <= {recent_valid_q[RECENT-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_deadline_q <= '0;
    end else if (pop_decide) begin
      group_deadline_q <= snap_root_q.deadline;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_raise) begin
      recent_block_q[0] <= raise_block;
      for (int g = 1; g < RECENT; g++) begin
        recent_block_q[g] <= recent_block_q[g-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Expiry request and pop markers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expire_valid_q <= 1'b0;
    end else if (pop_raise) begin
      expire_valid_q <= 1'b1;
    end else if (order_root_expire_ready) begin
      expire_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_raise) begin
      expire_q.block    <= raise_block;
      expire_q.deadline <= raise_deadline;
    end
  end

  // outstanding from each decision until the marker of its EXPIRE returns
  logic pop_pending_next;

  always_comb begin
    pop_count_next = pop_count_q;
    if (pop_raise && !pop_marker) begin
      pop_count_next = pop_count_q + 1'b1;
    end else if (!pop_raise && pop_marker) begin
      pop_count_next = pop_count_q - 1'b1;
    end
  end

  assign pop_pending_next = pop_count_next != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_count_q   <= '0;
      pop_pending_q <= 1'b0;
    end else begin
      pop_count_q   <= pop_count_next;
      pop_pending_q <= pop_pending_next;
    end
  end

  assign root_order_expire_valid = expire_valid_q;
  assign root_order_expire       = expire_q;

  // --------------------------------------------------------------------------
  // Idle flag for time base writes
  // --------------------------------------------------------------------------

  // The flag is formed from the next state, so it describes the registered
  // root, gate and pop state of the cycle in which it is high. The root of
  // the cycle before must be invalid as well, because a pop can still be
  // decided from the snapshot taken of it.
  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= !root_next.valid && !root_q.valid && !(|(gate_valid_q & ~gate_retire))
                && !(ingress_root_gate_valid && root_ingress_gate_ready) && !pop_pending_next;
    end
  end

  assign root_csr_idle              = idle_q;

  // --------------------------------------------------------------------------
  // Prefetch horizon
  // --------------------------------------------------------------------------

  // A block is prefetched when its deadline is reached within one tick plus
  // HORIZON_CYCLES. With HORIZON_CYCLES = q x N + r, that is a key of at most
  // 1 + q, or 2 + q once the next tick is no more than r cycles away. q and r
  // are found by repeated subtraction after every change of the prescaler.
  localparam int unsigned HORIZON_CYCLES = 256;
  localparam int unsigned HORIZON_BITS   = $clog2(HORIZON_CYCLES) + 1;

  logic [   TIME_BITS-1:0] span_prescale_q;
  logic                    span_busy_q;
  logic [HORIZON_BITS-1:0] span_rest_q;
  logic [HORIZON_BITS-1:0] span_ticks_q;
  logic [   TIME_BITS-1:0] span_threshold_q;
  logic                    span_fits;
  logic                    span_start;
  logic                    tick_near_q;
  logic [HORIZON_BITS:0]   horizon_bound_q;

  assign span_start = cfg.prescaler != span_prescale_q;
  assign span_fits  = span_prescale_q != '0 && span_prescale_q < TIME_BITS'(HORIZON_CYCLES + 1)
                      && TIME_BITS'(span_rest_q) >= span_prescale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_prescale_q  <= '0;
      span_busy_q      <= 1'b0;
      span_rest_q      <= '0;
      span_ticks_q     <= '0;
      span_threshold_q <= '0;
    end else if (span_start) begin
      span_prescale_q <= cfg.prescaler;
      span_busy_q     <= 1'b1;
      span_rest_q     <= HORIZON_BITS'(HORIZON_CYCLES);
      span_ticks_q    <= '0;
    end else if (span_busy_q && span_fits) begin
      span_rest_q  <= span_rest_q - HORIZON_BITS'(span_prescale_q);
      span_ticks_q <= span_ticks_q + 1'b1;
    end else if (span_busy_q) begin
      span_busy_q      <= 1'b0;
      span_threshold_q <= span_prescale_q - TIME_BITS'(span_rest_q);
    end
  end

  // a held time base brings no deadline closer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_near_q     <= 1'b0;
      horizon_bound_q <= '0;
    end else begin
      tick_near_q <= prescale_count_q >= span_threshold_q;
      if (span_prescale_q == '0) begin
        horizon_bound_q <= '0;
      end else if (span_busy_q || span_start) begin
        horizon_bound_q <= (HORIZON_BITS + 1)'(1);
      end else begin
        horizon_bound_q <= (HORIZON_BITS + 1)'(1) + span_ticks_q + tick_near_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Prefetch walk: control
  // --------------------------------------------------------------------------

  // The four earliest entries of level l lie under the four earliest of
  // level l - 1, so the walk reads level 1 and then at most four rows of
  // every lower level. Entries beyond the horizon are skipped, because their
  // subtrees are beyond it too. Keys are taken against now as it was when
  // the walk began, so that a tick in mid-walk cannot reorder them.
  localparam int unsigned ONCHIP     = LEVELS - 1;
  localparam int unsigned LEVEL_BITS = (ONCHIP > 1) ? $clog2(ONCHIP) : 1;
  localparam int unsigned PICKS      = 4;
  localparam int unsigned PICK_BITS  = $clog2(PICKS);
  localparam int unsigned ACK_WAIT   = 2;

  typedef enum logic [2:0] {
    WALK_START,
    WALK_REQUEST,
    WALK_WAIT,
    WALK_ANSWER,
    WALK_SCAN,
    WALK_NEXT,
    WALK_FILTER,
    WALK_ISSUE
  } walk_state_e;

  walk_state_e                       walk_state_q;
  logic        [     TIME_BITS-1:0] walk_now_q;
  logic        [     TIME_BITS-1:0] walk_horizon_q;
  logic        [    LEVEL_BITS-1:0] walk_level_q;
  logic        [         PICKS-1:0] walk_rows_valid_q;
  logic        [    BLOCK_BITS-1:0] walk_rows_q       [PICKS];
  logic        [     PICK_BITS-1:0] walk_row_index_q;
  logic        [    BLOCK_BITS-1:0] walk_row_q;
  logic        [               1:0] walk_wait_q;
  logic                             walk_last_row;
  logic                             walk_last_level;
  logic                             walk_drained;

  // row answer
  min_t        [             D-1:0] answer_data;
  logic                             answer_ack;
  logic        [             D-1:0] answer_near;

  // scan and candidate
  logic        [             D-1:0] scan_mask_q;
  logic        [             D-1:0] scan_rest;
  logic        [        D_BITS-1:0] scan_pick;
  logic                             pick_valid_q;
  logic        [        D_BITS-1:0] pick_index_q;
  logic        [    BLOCK_BITS-1:0] pick_row_q;
  logic        [     TIME_BITS-1:0] pick_deadline_q;
  logic                             cand_valid_q;
  logic        [     TIME_BITS-1:0] cand_key_q;
  logic        [    BLOCK_BITS-1:0] cand_node_q;

  // four earliest entries of the level, earliest first
  logic        [         PICKS-1:0] list_valid_q;
  logic        [     TIME_BITS-1:0] list_key_q        [PICKS];
  logic        [    BLOCK_BITS-1:0] list_node_q       [PICKS];
  logic                             list_clear;

  // prefetch issue
  logic        [         PICKS-1:0] send_mask_q;
  logic        [         PICKS-1:0] send_mask;
  logic        [     PICK_BITS-1:0] send_pick;
  logic                             prefetch_valid_q;
  logic        [    BLOCK_BITS-1:0] prefetch_block_q;
  logic                             prefetch_done;

  assign walk_last_row   = walk_row_index_q == PICK_BITS'(PICKS - 1)
                           || !walk_rows_valid_q[walk_row_index_q + 1'b1];
  assign walk_last_level = walk_level_q == LEVEL_BITS'(ONCHIP - 1);
  assign walk_drained    = !pick_valid_q && !cand_valid_q;
  assign answer_data     = level_root_rd_data[walk_level_q];
  assign answer_ack      = level_root_rd_valid[walk_level_q];
  assign prefetch_done   = prefetch_valid_q && lcache_root_prefetch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q      <= WALK_START;
      walk_now_q        <= '0;
      walk_horizon_q    <= '0;
      walk_level_q      <= '0;
      walk_rows_valid_q <= '0;
      walk_row_index_q  <= '0;
      walk_row_q        <= '0;
      walk_wait_q       <= '0;
      scan_mask_q       <= '0;
      send_mask_q       <= '0;
      for (int i = 0; i < PICKS; i++) begin
        walk_rows_q[i] <= '0;
      end
    end else begin
      unique case (walk_state_q)

        // level 1 has the one row 0
        WALK_START: begin
          walk_now_q        <= now_q;
          walk_horizon_q    <= now_q + TIME_BITS'(horizon_bound_q);
          walk_level_q      <= '0;
          walk_rows_valid_q <= PICKS'(1);
          walk_rows_q[0]    <= '0;
          walk_row_index_q  <= '0;
          walk_state_q      <= WALK_REQUEST;
        end

        WALK_REQUEST: begin
          walk_row_q   <= walk_rows_q[walk_row_index_q];
          walk_wait_q  <= '0;
          walk_state_q <= WALK_WAIT;
        end

        WALK_WAIT: begin
          walk_wait_q <= walk_wait_q + 1'b1;
          if (walk_wait_q == 2'(ACK_WAIT - 1)) begin
            walk_state_q <= WALK_ANSWER;
          end
        end

        // a read the level did not serve is asked again
        WALK_ANSWER: begin
          scan_mask_q  <= answer_near;
          walk_state_q <= answer_ack ? WALK_SCAN : WALK_REQUEST;
        end

        WALK_SCAN: begin
          scan_mask_q <= scan_rest;
          if (scan_rest == '0) begin
            walk_state_q <= WALK_NEXT;
          end
        end

        WALK_NEXT: begin
          if (!walk_last_row) begin
            walk_row_index_q <= walk_row_index_q + 1'b1;
            walk_state_q     <= WALK_REQUEST;
          end else if (walk_drained) begin
            walk_row_index_q <= '0;
            walk_rows_valid_q <= list_valid_q;
            for (int i = 0; i < PICKS; i++) begin
              walk_rows_q[i] <= list_node_q[i];
            end
            if (list_valid_q == '0) begin
              walk_state_q <= WALK_START;
            end else if (walk_last_level) begin
              walk_state_q <= WALK_FILTER;
            end else begin
              walk_level_q <= walk_level_q + 1'b1;
              walk_state_q <= WALK_REQUEST;
            end
          end
        end

        WALK_FILTER: begin
          send_mask_q  <= send_mask;
          walk_state_q <= WALK_ISSUE;
        end

        WALK_ISSUE: begin
          if (!prefetch_valid_q || prefetch_done) begin
            send_mask_q[send_pick] <= 1'b0;
            if (send_mask_q == '0) begin
              walk_state_q <= WALK_START;
            end
          end
        end

        default: walk_state_q <= WALK_START;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Prefetch walk: row reads
  // --------------------------------------------------------------------------

  logic [LEVELS-2:0] rd_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= '0;
      if (walk_state_q == WALK_REQUEST) begin
        rd_valid_q[walk_level_q] <= 1'b1;
      end
    end
  end

  for (genvar l = 0; l < ONCHIP; l++) begin : g_rd
    assign root_level_rd_valid[l] = rd_valid_q[l];
    assign root_level_rd_row[l]   = walk_row_q;
  end

  // The answer stays in the level's register until the next served read, so
  // the scan below reads its entries from there.
  // Every level's answer is compared with the horizon and the level is
  // picked after the compare, to keep the level mux out of the path. The
  // sign of deadline minus horizon is formed from a compare of the low bits,
  // because synthesis builds the subtract as a ripple chain.
  logic [ONCHIP-1:0][D-1:0] level_near;

  for (genvar l = 0; l < ONCHIP; l++) begin : g_level_near
    for (genvar i = 0; i < D; i++) begin : g_near
      logic [TIME_BITS-1:0] deadline;
      logic                 low_below;

      assign deadline          = level_root_rd_data[l][i].deadline;
      assign low_below         = below_bytewise({1'b0, deadline[TIME_BITS-2:0]},
                                                {1'b0, walk_horizon_q[TIME_BITS-2:0]});
      assign level_near[l][i]  = level_root_rd_data[l][i].valid
          && (deadline == walk_horizon_q
              || (deadline[TIME_BITS-1] ^ walk_horizon_q[TIME_BITS-1] ^ low_below));
    end
  end

  assign answer_near = level_near[walk_level_q];

  // --------------------------------------------------------------------------
  // Prefetch walk: scan and insert
  // --------------------------------------------------------------------------

  always_comb begin
    scan_pick = '0;
    for (int i = D - 1; i >= 0; i--) begin
      if (scan_mask_q[i]) begin
        scan_pick = D_BITS'(i);
      end
    end
    scan_rest = scan_mask_q;
    scan_rest[scan_pick] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      cand_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= walk_state_q == WALK_SCAN && scan_mask_q != '0;
      cand_valid_q <= pick_valid_q;
    end
  end

  // The entry is taken in the scan cycle so that the subtract of now starts
  // from a register. The answer does not change before the next request.
  always_ff @(posedge clk) begin
    if (walk_state_q == WALK_SCAN) begin
      pick_index_q    <= scan_pick;
      pick_row_q      <= walk_row_q;
      pick_deadline_q <= answer_data[scan_pick].deadline;
    end
  end

  // subtract of now
  always_ff @(posedge clk) begin
    if (pick_valid_q) begin
      cand_key_q  <= key_of(pick_deadline_q, walk_now_q);
      cand_node_q <= BLOCK_BITS'({pick_row_q, pick_index_q});
    end
  end

  // Insert behind every entry with an equal or earlier key
  logic [PICKS-1:0] cand_before;
  logic [PICKS-1:0] cand_place;

  for (genvar j = 0; j < PICKS; j++) begin : g_before
    assign cand_before[j] = !list_valid_q[j] || key_before(cand_key_q, list_key_q[j]);
  end

  always_comb begin
    cand_place = '0;
    for (int j = PICKS - 1; j >= 0; j--) begin
      if (cand_before[j]) begin
        cand_place    = '0;
        cand_place[j] = 1'b1;
      end
    end
  end

  // the list of the last level is kept for the filter and issue
  assign list_clear = walk_state_q == WALK_START
                      || (walk_state_q == WALK_NEXT && walk_last_row && walk_drained
                          && !walk_last_level);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q <= '0;
    end else if (list_clear) begin
      list_valid_q <= '0;
    end else if (cand_valid_q && cand_before != '0) begin
      list_valid_q <= {list_valid_q[PICKS-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid_q) begin
      for (int j = 0; j < PICKS; j++) begin
        if (cand_place[j]) begin
          list_key_q[j]  <= cand_key_q;
          list_node_q[j] <= cand_node_q;
        end else if (j > 0 && cand_before[j-1]) begin
          list_key_q[j]  <= list_key_q[j-1];
          list_node_q[j] <= list_node_q[j-1];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Prefetch walk: filter and issue
  // --------------------------------------------------------------------------

  // The last level may still show a block at the deadline just popped, until
  // the EXPIRE's update passes it. Such an entry is dropped, because a new
  // timer of the block always lies later. A block sent lately is not sent
  // again until RESEND_CYCLES have passed or a pop has been decided.
  localparam int unsigned POPPED       = 4;
  localparam int unsigned SENT         = 4;
  localparam int unsigned SENT_BITS    = $clog2(SENT);
  localparam int unsigned RESEND_CYCLES = 255;
  localparam int unsigned AGE_BITS     = $clog2(RESEND_CYCLES + 1);

  logic [    POPPED-1:0] popped_valid_q;
  logic [BLOCK_BITS-1:0] popped_block_q [POPPED];
  logic [ TIME_BITS-1:0] popped_deadline_q [POPPED];
  logic [ TIME_BITS-1:0] popped_key_q [POPPED];

  logic [  AGE_BITS-1:0] sent_age_q [SENT];
  logic [BLOCK_BITS-1:0] sent_block_q [SENT];
  logic [ SENT_BITS-1:0] sent_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_valid_q <= '0;
    end else if (pop_raise) begin
      popped_valid_q <= {popped_valid_q[POPPED-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (pop_raise) begin
      popped_block_q[0]    <= raise_block;
      popped_deadline_q[0] <= raise_deadline;
      for (int k = 1; k < POPPED; k++) begin
        popped_block_q[k]    <= popped_block_q[k-1];
        popped_deadline_q[k] <= popped_deadline_q[k-1];
      end
    end
  end

  // subtract of now
  always_ff @(posedge clk) begin
    for (int k = 0; k < POPPED; k++) begin
      popped_key_q[k] <= key_of(popped_deadline_q[k], walk_now_q);
    end
  end

  always_comb begin
    for (int j = 0; j < PICKS; j++) begin
      send_mask[j] = list_valid_q[j];
      for (int k = 0; k < POPPED; k++) begin
        if (popped_valid_q[k] && popped_block_q[k] == list_node_q[j]
            && !key_before(popped_key_q[k], list_key_q[j])) begin
          send_mask[j] = 1'b0;
        end
      end
      for (int k = 0; k < SENT; k++) begin
        if (sent_age_q[k] != '0 && sent_block_q[k] == list_node_q[j]) begin
          send_mask[j] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    send_pick = '0;
    for (int j = PICKS - 1; j >= 0; j--) begin
      if (send_mask_q[j]) begin
        send_pick = PICK_BITS'(j);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_valid_q <= 1'b0;
    end else if (walk_state_q == WALK_ISSUE && (!prefetch_valid_q || prefetch_done)) begin
      prefetch_valid_q <= send_mask_q != '0;
    end else if (prefetch_done) begin
      prefetch_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_state_q == WALK_ISSUE && (!prefetch_valid_q || prefetch_done)) begin
      prefetch_block_q <= list_node_q[send_pick];
    end
  end

  // Sent blocks age out, and every pop clears them all. The EXPIRE frees a
  // protected way, so a line that was installed without protection can be
  // protected by the next prefetch that hits it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_next_q <= '0;
      for (int k = 0; k < SENT; k++) begin
        sent_age_q[k]   <= '0;
        sent_block_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < SENT; k++) begin
        if (pop_raise) begin
          sent_age_q[k] <= '0;
        end else if (sent_age_q[k] != '0) begin
          sent_age_q[k] <= sent_age_q[k] - 1'b1;
        end
      end
      if (prefetch_done) begin
        sent_age_q[sent_next_q]   <= AGE_BITS'(RESEND_CYCLES);
        sent_block_q[sent_next_q] <= prefetch_block_q;
        sent_next_q               <= sent_next_q + 1'b1;
      end
    end
  end

  // blocks of the last walk, for further pops of one deadline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= '0;
    end else if (walk_state_q == WALK_FILTER) begin
      next_valid_q <= list_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_state_q == WALK_FILTER) begin
      for (int j = 0; j < NEXT; j++) begin
        next_block_q[j]    <= list_node_q[j];
        next_deadline_q[j] <= list_key_q[j] + walk_now_q;
      end
    end
  end

  assign root_lcache_prefetch_valid = prefetch_valid_q;
  assign root_lcache_prefetch_block = prefetch_block_q;

  logic unused_prefetch;
  assign unused_prefetch = ^{level_root_upd.node, cfg.enable, cfg.leaf_base, cfg.wrr_weight,
                             answer_data};

endmodule
