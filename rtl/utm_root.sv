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

  // A group of deadline T starts only with no pop outstanding. Further pops
  // of T for other blocks, from the root or the walk list, follow without
  // waiting for markers, up to WIN_EXPIRE at once. Every insert that takes a
  // gate entry after the decision has a deadline no earlier than T, so the
  // group expires timers of T only. The next group waits for the last marker,
  // because the next minimum of a hidden block is unknown until its EXPIRE
  // runs.
  //
  // The recent filter covers twice the outstanding pops. A walk list can be
  // read before a block's EXPIRE ran and arrive after its marker and a few
  // further pops, and a block popped again costs an EXPIRE that finds nothing.
  localparam int unsigned POPS_MAX       = WIN_EXPIRE;
  localparam int unsigned POP_COUNT_BITS = $clog2(POPS_MAX + 1);
  localparam int unsigned RECENT         = 2 * POPS_MAX;
  localparam int unsigned NEXT           = 4;
  localparam int unsigned NEXT_BITS      = $clog2(NEXT);

  logic                                 expire_valid_q;
  expire_req_t                          expire_q;
  logic                                 pop_marker;
  logic        [POP_COUNT_BITS-1:0]     pop_count_q;
  logic        [POP_COUNT_BITS-1:0]     pop_count_next;
  logic                                 pop_more;
  logic                                 pop_raise;
  logic        [    BLOCK_BITS-1:0]     raise_block;
  logic        [     TIME_BITS-1:0]     raise_deadline;
  logic        [               1:0]     raise_recent_q;

  logic        [     TIME_BITS-1:0]     group_deadline_q;
  logic        [        RECENT-1:0]     recent_valid_q;
  logic        [    BLOCK_BITS-1:0]     recent_block_q   [RECENT];

  logic        [          NEXT-1:0]                 next_valid;
  logic        [          NEXT-1:0][BLOCK_BITS-1:0] next_block;
  logic        [          NEXT-1:0][ TIME_BITS-1:0] next_deadline;
  logic        [          NEXT-1:0]                 next_match_q;
  logic        [          NEXT-1:0][BLOCK_BITS-1:0] next_match_block_q;
  logic                                             root_match_q;
  logic        [    BLOCK_BITS-1:0]                 root_match_block_q;
  logic        [     NEXT_BITS-1:0]                 next_pick;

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

  // Candidates of the group are registered with their blocks, because the
  // root and the walk list can move on in the cycle after the match.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_match_q <= '0;
      root_match_q <= 1'b0;
    end else begin
      for (int j = 0; j < NEXT; j++) begin
        next_match_q[j] <= next_valid[j] && next_deadline[j] == group_deadline_q
                           && !in_group(next_block[j], recent_valid_q, recent_block_q);
      end
      root_match_q <= snap_root_q.valid && snap_root_q.deadline == group_deadline_q
                      && !in_group(decide_block, recent_valid_q, recent_block_q);
    end
  end

  always_ff @(posedge clk) begin
    next_match_block_q <= next_block;
    root_match_block_q <= decide_block;
  end

  always_comb begin
    next_pick = '0;
    for (int j = NEXT - 1; j >= 0; j--) begin
      if (next_match_q[j]) begin
        next_pick = NEXT_BITS'(j);
      end
    end
  end

  assign pop_more = pop_count_q != '0 && pop_count_q < POP_COUNT_BITS'(POPS_MAX) && !expire_valid_q
                    && raise_recent_q == '0 && (root_match_q || next_match_q != '0);
  assign pop_raise = pop_decide || pop_more;

  // the root block first, so a group of one block never needs the walk
  always_comb begin
    if (pop_decide) begin
      raise_block    = decide_block;
      raise_deadline = snap_root_q.deadline;
    end else if (root_match_q) begin
      raise_block    = root_match_block_q;
      raise_deadline = group_deadline_q;
    end else begin
      raise_block    = next_match_block_q[next_pick];
      raise_deadline = group_deadline_q;
    end
  end

  // a raise holds the next two cycles, until the registered matches see it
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

  assign root_csr_idle = idle_q;

  // --------------------------------------------------------------------------
  // Prefetch walk
  // --------------------------------------------------------------------------

  utm_root_walk #(
      .PICKS(NEXT)
  ) u_walk (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .prescaler                 (cfg.prescaler),
      .prescale_count            (prescale_count_q),
      .now                       (now_q),
      .pop_raise                 (pop_raise),
      .raise_block               (raise_block),
      .raise_deadline            (raise_deadline),
      .walk_root_next_valid      (next_valid),
      .walk_root_next_block      (next_block),
      .walk_root_next_deadline   (next_deadline),
      .root_level_rd_valid       (root_level_rd_valid),
      .root_level_rd_row         (root_level_rd_row),
      .level_root_rd_valid       (level_root_rd_valid),
      .level_root_rd_data        (level_root_rd_data),
      .root_lcache_prefetch_valid(root_lcache_prefetch_valid),
      .lcache_root_prefetch_ready(lcache_root_prefetch_ready),
      .root_lcache_prefetch_block(root_lcache_prefetch_block)
  );

  logic unused_root;
  assign unused_root = ^{level_root_upd.node, cfg.enable, cfg.leaf_base, cfg.wrr_weight};

endmodule
