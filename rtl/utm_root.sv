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

    // updates from level 1, and those entering the last on-chip level
    input logic    level_root_upd_valid,
    input update_t level_root_upd,
    input logic    lcache_root_upd_valid,
    input update_t lcache_root_upd,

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
    output logic [ TIME_BITS-1:0]                 root_lcache_prefetch_deadline,
    output logic                                  root_lcache_group_valid,
    output logic [ TIME_BITS-1:0]                 root_lcache_group_deadline,
    output logic [    LEVELS-2:0]                 root_level_rd_valid,
    output logic [    LEVELS-2:0][BLOCK_BITS-1:0] root_level_rd_row,
    input  logic [    LEVELS-2:0]                 level_root_rd_ready,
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
  utm_first_set #(
      .WIDTH(GATE_ENTRIES)
  ) u_gate_free (
      .bits (~gate_valid_q),
      .index(gate_free_id)
  );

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
  assign root_due = snap_root_q.valid && ($signed(snap_root_key_q) <= 0);
  assign gate_holds = |gate_earlier;
  assign pop_decide = snap_fresh_q && !pop_pending_q && root_due && !gate_holds;

  // --------------------------------------------------------------------------
  // Pops of one deadline
  // --------------------------------------------------------------------------

  // A group of deadline T starts only with no pop outstanding. Further pops
  // of T follow from the enumeration list and from the root register without
  // waiting for markers, up to WIN_EXPIRE at once. Every insert that takes a
  // gate entry after the decision has a deadline no earlier than T, so the
  // group expires timers of T only. The next group waits for the last marker,
  // because the next minimum of a hidden block is unknown until its EXPIRE
  // runs.
  localparam int unsigned POPS_MAX = WIN_EXPIRE;
  localparam int unsigned POP_COUNT_BITS = $clog2(POPS_MAX + 1);

  logic                             expire_valid_q;
  expire_req_t                      expire_q;
  logic                             expire_free;
  logic                             pop_marker;
  logic        [POP_COUNT_BITS-1:0] pop_count_q;
  logic        [POP_COUNT_BITS-1:0] pop_count_next;
  logic                             pop_room;
  logic                             pop_more;
  logic                             pop_from_list;
  logic                             pop_raise;
  logic        [    BLOCK_BITS-1:0] raise_block;
  logic        [    BLOCK_BITS-1:0] more_block;
  logic        [     TIME_BITS-1:0] raise_deadline;
  logic        [               1:0] raise_recent_q;
  logic        [     TIME_BITS-1:0] group_deadline_q;

  logic                             root_in_group;
  logic                             root_match_q;
  logic        [    BLOCK_BITS-1:0] root_match_block_q;
  logic                             list_valid;
  logic        [    BLOCK_BITS-1:0] list_block;
  logic                             enum_busy;

  assign pop_marker = level_root_upd_valid && level_root_upd.pop;

  // The root block of the group's deadline is registered with its match,
  // because the root can move on in the cycle after.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_match_q <= 1'b0;
    end else begin
      root_match_q <= snap_root_q.valid && snap_root_q.deadline == group_deadline_q
                      && !root_in_group;
    end
  end

  always_ff @(posedge clk) begin
    root_match_block_q <= decide_block;
  end

  // The root match waits two cycles after any raise, until the filter holds
  // the raised block. Listed blocks leave the list as they are raised.
  assign expire_free = !expire_valid_q || order_root_expire_ready;
  assign pop_room = pop_count_q != '0 && pop_count_q < POP_COUNT_BITS'(POPS_MAX);
  assign pop_from_list = pop_room && expire_free && list_valid;
  assign pop_more      = pop_from_list
                         || (pop_room && expire_free && root_match_q && raise_recent_q == '0);
  assign pop_raise = pop_decide || pop_more;

  assign more_block = pop_from_list ? list_block : root_match_block_q;

  always_comb begin
    if (pop_decide) begin
      raise_block    = decide_block;
      raise_deadline = snap_root_q.deadline;
    end else begin
      raise_block    = more_block;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_deadline_q <= '0;
    end else if (pop_decide) begin
      group_deadline_q <= snap_root_q.deadline;
    end
  end

  // --------------------------------------------------------------------------
  // Enumeration of the group
  // --------------------------------------------------------------------------

  logic [LEVELS-2:0]                 enum_level_rd_valid;
  logic [LEVELS-2:0][BLOCK_BITS-1:0] enum_level_rd_row;
  logic [LEVELS-2:0]                 walk_level_rd_valid;
  logic [LEVELS-2:0][BLOCK_BITS-1:0] walk_level_rd_row;

  utm_root_enum u_enum (
      .clk                  (clk),
      .rst_n                (rst_n),
      .group_start          (pop_decide),
      .group_deadline       (snap_root_q.deadline),
      .group_active         (pop_pending_q),
      .pop_raise            (pop_raise),
      .raise_block          (raise_block),
      .pop_more             (pop_more),
      .more_block           (more_block),
      .probe_block          (decide_block),
      .probe_in_group       (root_in_group),
      .lcache_root_upd_valid(lcache_root_upd_valid),
      .lcache_root_upd      (lcache_root_upd),
      .pop_marker           (pop_marker),
      .list_take            (pop_from_list),
      .list_valid           (list_valid),
      .list_block           (list_block),
      .enum_busy            (enum_busy),
      .enum_level_rd_valid  (enum_level_rd_valid),
      .enum_level_rd_row    (enum_level_rd_row),
      .level_enum_rd_ready  (level_root_rd_ready),
      .level_enum_rd_ack    (level_root_rd_valid),
      .level_enum_rd_data   (level_root_rd_data)
  );

  // The enumeration has the levels first. The walk is held while a group
  // is enumerated, so the two meet on a level only in a decision cycle.
  logic [LEVELS-2:0] walk_level_rd_ready;

  for (genvar l = 0; l < LEVELS - 1; l++) begin : g_rd_mux
    assign root_level_rd_valid[l] = enum_level_rd_valid[l] || walk_level_rd_valid[l];
    assign root_level_rd_row[l]   = enum_level_rd_valid[l] ? enum_level_rd_row[l]
                                                           : walk_level_rd_row[l];
    assign walk_level_rd_ready[l] = level_root_rd_ready[l] && !enum_level_rd_valid[l];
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

  assign root_order_expire_valid    = expire_valid_q;
  assign root_order_expire          = expire_q;

  // Decided group for the leaf cache's held fills
  assign root_lcache_group_valid    = pop_pending_q;
  assign root_lcache_group_deadline = group_deadline_q;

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

  utm_root_walk u_walk (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .prescaler                    (cfg.prescaler),
      .prescale_count               (prescale_count_q),
      .now                          (now_q),
      .prefetch_lead                (cfg.prefetch_lead),
      .walk_hold                    (enum_busy),
      .group_start                  (pop_decide),
      .group_deadline               (group_deadline_q),
      .write_valid                  (lcache_root_upd_valid && lcache_root_upd.upd),
      .write_block                  (lcache_root_upd.node),
      .root_level_rd_valid          (walk_level_rd_valid),
      .root_level_rd_row            (walk_level_rd_row),
      .level_root_rd_ready          (walk_level_rd_ready),
      .level_root_rd_data           (level_root_rd_data),
      .root_lcache_prefetch_valid   (root_lcache_prefetch_valid),
      .lcache_root_prefetch_ready   (lcache_root_prefetch_ready),
      .root_lcache_prefetch_block   (root_lcache_prefetch_block),
      .root_lcache_prefetch_deadline(root_lcache_prefetch_deadline)
  );
  logic unused_root;
  assign unused_root = ^{level_root_upd.node, cfg.enable, cfg.leaf_base, cfg.wrr_weight};

endmodule
