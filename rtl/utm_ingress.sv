// ============================================================================
// utm_ingress.sv
// Command ports, checks, quota and response order
// ============================================================================

module utm_ingress
  import utm_pkg::*;
  import utm_ingress_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic        [TIME_BITS-1:0] now,
    // the unit reads only the enable, the weights and each owner's enable,
    // port mask and quota
    /* verilator lint_off UNUSEDSIGNAL */
    input global_cfg_t                 cfg,
    input owner_cfg_t  [   OWNERS-1:0] owner_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        init_done,

    // command and response streams
    input  logic [PORTS-1:0]        s_cmd_tvalid,
    output logic [PORTS-1:0]        s_cmd_tready,
    input  logic [PORTS-1:0][127:0] s_cmd_tdata,
    output logic [PORTS-1:0]        m_rsp_tvalid,
    input  logic [PORTS-1:0]        m_rsp_tready,
    output logic [PORTS-1:0][ 63:0] m_rsp_tdata,

    // window
    output logic        ingress_order_cmd_valid,
    input  logic        order_ingress_cmd_ready,
    output win_cmd_t    ingress_order_cmd,
    input  logic        order_ingress_cpl_valid,
    input  completion_t order_ingress_cpl,

    // pop gate
    output logic                 ingress_root_gate_valid,
    output logic [TIME_BITS-1:0] ingress_root_gate_deadline,
    input  logic                 root_ingress_gate_ready,
    input  logic [GATE_BITS-1:0] root_ingress_gate_id,

    // quota
    input  logic                                        evq_ingress_release_valid,
    input  quota_release_t                              evq_ingress_release,
    input  logic                                        sweep_ingress_release_valid,
    input  quota_release_t                              sweep_ingress_release,
    output logic           [OWNERS-1:0][COUNT_BITS-1:0] ingress_csr_count,

    // commands in flight and counters
    output logic                   ingress_csr_idle,
    output logic      [OWNERS-1:0] ingress_sweep_busy,
    output logic                   ingress_csr_stat_valid,
    output cmd_stat_t              ingress_csr_stat
);

  // --------------------------------------------------------------------------
  // Port queues
  // --------------------------------------------------------------------------

  logic                    live_q;
  logic                    accept_enable;
  logic        [PORTS-1:0] queue_room;
  logic        [PORTS-1:0] queue_valid;
  port_entry_t [PORTS-1:0] queue_head;
  logic        [PORTS-1:0] rob_full;
  logic        [PORTS-1:0] grant;

  // ready stays low while the unit is in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign accept_enable = live_q && init_done && cfg.enable;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    // the reserved bits of word 3 are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    cmd_beat_t   beat;
    /* verilator lint_on UNUSEDSIGNAL */
    port_entry_t entry;
    logic        owner_enable;
    logic        owner_port;

    assign beat = s_cmd_tdata[p];

    always_comb begin
      owner_enable = 1'b0;
      owner_port   = 1'b0;
      for (int o = 0; o < OWNERS; o++) begin
        if (beat.owner == 8'(o)) begin
          owner_enable = owner_cfg[o].enable;
          owner_port   = owner_cfg[o].port_mask[p];
        end
      end
    end

    assign entry.owner_ok  = owner_enable && owner_port;
    assign entry.opcode    = beat.opcode;
    assign entry.owner     = beat.owner;
    assign entry.cookie    = beat.cookie;
    assign entry.handle    = beat.handle;
    assign entry.duration  = beat.duration;
    assign entry.tag       = beat.tag;
    assign s_cmd_tready[p] = queue_room[p] && accept_enable;

    utm_ingress_fifo #(
        .WIDTH($bits(port_entry_t))
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .room      (queue_room[p]),
        .push      (s_cmd_tvalid[p] && s_cmd_tready[p]),
        .push_data (entry),
        .head_valid(queue_valid[p]),
        .head_data (queue_head[p]),
        .pop       (grant[p])
    );
  end

  // --------------------------------------------------------------------------
  // Arbitration
  // --------------------------------------------------------------------------

  logic                                  decode_valid_q;
  decode_t                               decode_q;
  logic                                  commit_valid_q;
  commit_t                               commit_q;
  logic                                  commit_fire;
  logic                                  decode_advance;
  logic                                  arbiter_advance;
  logic    [    PORTS-1:0]               rsp_held_q;
  logic    [    PORTS-1:0]               rsp_quiet;
  logic    [    PORTS-1:0]               arbiter_request;
  logic                                  select_valid;
  logic                                  grant_valid;
  logic    [    PORTS-1:0]               grant_select;
  logic    [PORT_BITS-1:0]               grant_port;
  logic    [    PORTS-1:0][ROB_BITS-1:0] rob_tail;

  assign decode_advance  = !commit_valid_q || commit_fire;
  assign arbiter_advance = !decode_valid_q || decode_advance;

  // Response stream state
  // The stream of each port is seen one cycle late, to keep m_rsp_tready off
  // the arbiter path.
  for (genvar p = 0; p < PORTS; p++) begin : g_rsp_state
    logic [RSP_QUIET_BITS-1:0] rsp_idle_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_held_q[p] <= 1'b0;
        rsp_idle_q    <= '0;
      end else begin
        rsp_held_q[p] <= m_rsp_tvalid[p] && !m_rsp_tready[p];
        if (m_rsp_tvalid[p] && m_rsp_tready[p]) begin
          rsp_idle_q <= '0;
        end else if (rsp_idle_q != RSP_QUIET_BITS'(RSP_QUIET_CYCLES)) begin
          rsp_idle_q <= rsp_idle_q + 1'b1;
        end
      end
    end

    assign rsp_quiet[p] = rsp_idle_q == RSP_QUIET_BITS'(RSP_QUIET_CYCLES);
  end

  // A port with a full reorder buffer keeps its turn while its responses
  // leave. It is passed over while its stream is held, or after a long wait
  // for its oldest command, so that neither stops the other ports.
  assign arbiter_request = queue_valid & ~(rob_full & (rsp_held_q | rsp_quiet));

  utm_ingress_wrr u_wrr (
      .clk         (clk),
      .rst_n       (rst_n),
      .weight      (cfg.wrr_weight),
      .request     (arbiter_request),
      .room        (~rob_full),
      .advance     (arbiter_advance),
      .select_valid(select_valid),
      .grant_valid (grant_valid),
      .grant       (grant),
      .select      (grant_select),
      .grant_port  (grant_port)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid_q <= 1'b0;
    end else if (arbiter_advance) begin
      decode_valid_q <= grant_valid;
    end
  end

  // The one-hot select picks the entry by an AND-OR over the ports. It leaves
  // out the advance, which the load enable of decode_q already holds. The
  // load does not wait for the room of the selected port, which would put
  // the select on the enable of every bit, so decode_q may load an entry
  // that decode_valid_q marks invalid.
  port_entry_t                grant_entry;
  logic        [ROB_BITS-1:0] grant_rob;

  always_comb begin
    grant_entry = '0;
    grant_rob   = '0;
    for (int p = 0; p < PORTS; p++) begin
      grant_entry |= grant_select[p] ? queue_head[p] : '0;
      grant_rob |= grant_select[p] ? rob_tail[p] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      decode_q.entry <= grant_entry;
      decode_q.port  <= grant_port;
      decode_q.rob   <= grant_rob;
    end
  end

  // --------------------------------------------------------------------------
  // Decode: opcode, owner, handle range, horizon and deadline
  // --------------------------------------------------------------------------

  port_entry_t decode_entry;
  logic        decode_is_start;
  logic        decode_is_stop;
  logic        decode_is_restart;
  logic        decode_handle_ok;
  logic        decode_horizon_ok;
  status_e     decode_status;

  assign decode_entry      = decode_q.entry;
  assign decode_is_start   = decode_entry.opcode == OPC_START;
  assign decode_is_stop    = decode_entry.opcode == OPC_STOP;
  assign decode_is_restart = decode_entry.opcode == OPC_RESTART;

  // the slot field is 20 bits wide at every geometry
  if (SLOT_BITS < HSLOT_BITS) begin : g_slot_range
    assign decode_handle_ok = !(decode_is_stop || decode_is_restart) ||
                              decode_entry.handle.slot[HSLOT_BITS-1:SLOT_BITS] == '0;
  end else begin : g_slot_full
    assign decode_handle_ok = 1'b1;
  end

  assign decode_horizon_ok = !(decode_is_start || decode_is_restart) ||
                             !decode_entry.duration[TIME_BITS-1];

  always_comb begin
    if (!(decode_is_start || decode_is_stop || decode_is_restart)) begin
      decode_status = ST_BAD_OPCODE;
    end else if (!decode_entry.owner_ok) begin
      decode_status = ST_BAD_OWNER;
    end else if (!decode_handle_ok) begin
      decode_status = ST_BAD_HANDLE;
    end else if (!decode_horizon_ok) begin
      decode_status = ST_HORIZON;
    end else begin
      decode_status = ST_OK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_valid_q <= 1'b0;
    end else if (decode_advance) begin
      commit_valid_q <= decode_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_valid_q && decode_advance) begin
      commit_q.port      <= decode_q.port;
      commit_q.rob       <= decode_q.rob;
      commit_q.opcode    <= opcode_e'(decode_entry.opcode);
      commit_q.is_start  <= decode_is_start;
      commit_q.is_stop   <= decode_is_stop;
      commit_q.is_insert <= decode_is_start || decode_is_restart;
      commit_q.counted   <= 32'(decode_entry.owner) < OWNERS;
      commit_q.owner     <= decode_entry.owner[OWNER_BITS-1:0];
      commit_q.handle    <= decode_entry.handle;
      commit_q.cookie    <= decode_entry.cookie;
      commit_q.tag       <= decode_entry.tag;
      commit_q.duration  <= decode_entry.duration;
      commit_q.status    <= decode_status;
    end
  end

  // --------------------------------------------------------------------------
  // Commit: quota, gate entry and window or reorder buffer
  // --------------------------------------------------------------------------

  logic     [   OWNERS-1:0][COUNT_BITS-1:0] count_q;
  logic     [   OWNERS-1:0]                 below_quota_q;
  logic                                     quota_fresh_q;
  logic                                     commit_below_quota;
  logic                                     commit_checks_ok;
  logic                                     commit_quota_fail;
  status_e                                  commit_status;
  logic                                     commit_pass;
  logic                                     commit_needs_gate;
  logic                                     gate_taken_q;
  logic     [GATE_BITS-1:0]                 gate_id_q;
  logic     [TIME_BITS-1:0]                 gate_deadline_q;
  logic     [TIME_BITS-1:0]                 commit_deadline;
  logic                                     gate_fire;
  logic                                     window_room;
  logic                                     window_push;
  win_cmd_t                                 window_cmd;
  logic                                     commit_take;

  // In the first cycle after reset every count is zero, and the flags have
  // not yet seen the quotas.
  always_comb begin
    commit_below_quota = 1'b0;
    for (int o = 0; o < OWNERS; o++) begin
      if (commit_q.owner == OWNER_BITS'(o)) begin
        commit_below_quota = below_quota_q[o] || quota_fresh_q && owner_cfg[o].quota != '0;
      end
    end
  end

  assign commit_checks_ok = commit_q.status == ST_OK;
  assign commit_quota_fail = commit_q.is_start && !commit_below_quota;
  assign commit_status = !commit_checks_ok ? commit_q.status : commit_quota_fail ? ST_QUOTA : ST_OK;
  assign commit_pass = commit_checks_ok && !commit_quota_fail;

  // The stall does not wait for the quota compare: an insert that passed the
  // earlier checks waits for a gate entry even when it will fail its quota.
  assign commit_needs_gate = commit_checks_ok && commit_q.is_insert;
  assign commit_fire       = commit_valid_q && window_room &&
                             (!commit_needs_gate || gate_taken_q || root_ingress_gate_ready);

  // The deadline is fixed from now in the cycle that takes the gate entry,
  // and held from then on. An insert whose deadline was fixed while the gate
  // was full could fall due before a pop that the gate did not hold back.
  assign commit_deadline = now + commit_q.duration;
  assign ingress_root_gate_valid    = commit_valid_q && commit_needs_gate &&
                                      !commit_quota_fail && !gate_taken_q;
  assign ingress_root_gate_deadline = commit_deadline;
  assign gate_fire = ingress_root_gate_valid && root_ingress_gate_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_taken_q <= 1'b0;
    end else if (commit_fire) begin
      gate_taken_q <= 1'b0;
    end else if (gate_fire) begin
      gate_taken_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (gate_fire) begin
      gate_id_q       <= root_ingress_gate_id;
      gate_deadline_q <= commit_deadline;
    end
  end

  assign window_push = commit_fire && commit_pass;
  assign commit_take = window_push && commit_q.is_start;

  always_comb begin
    window_cmd          = '0;
    window_cmd.opcode   = commit_q.opcode;
    window_cmd.port     = commit_q.port;
    window_cmd.rob      = commit_q.rob;
    window_cmd.owner    = commit_q.owner;
    window_cmd.handle   = commit_q.is_start ? '0 : commit_q.handle;
    window_cmd.deadline = gate_taken_q ? gate_deadline_q : commit_deadline;
    window_cmd.tag      = commit_q.is_start ? commit_q.tag : '0;
    window_cmd.gate_id  = gate_taken_q ? gate_id_q : root_ingress_gate_id;
  end

  utm_ingress_fifo #(
      .WIDTH($bits(win_cmd_t))
  ) u_window_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .room      (window_room),
      .push      (window_push),
      .push_data (window_cmd),
      .head_valid(ingress_order_cmd_valid),
      .head_data (ingress_order_cmd),
      .pop       (ingress_order_cmd_valid && order_ingress_cmd_ready)
  );

  // --------------------------------------------------------------------------
  // Completions
  // --------------------------------------------------------------------------

  logic                         cpl_valid_q;
  completion_t                  cpl_q;
  rob_meta_t   [     PORTS-1:0] rob_cpl_meta;
  logic                         cpl_is_start;
  logic                         cpl_is_stop;
  logic        [OWNER_BITS-1:0] cpl_owner;
  logic                         cpl_release;
  logic                         release_cpl_valid_q;
  logic        [OWNER_BITS-1:0] release_cpl_owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= order_ingress_cpl_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (order_ingress_cpl_valid) begin
      cpl_q <= order_ingress_cpl;
    end
  end

  always_comb begin
    cpl_is_start = 1'b0;
    cpl_is_stop  = 1'b0;
    cpl_owner    = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (cpl_q.port == PORT_BITS'(p)) begin
        cpl_is_start = rob_cpl_meta[p].is_start;
        cpl_is_stop  = rob_cpl_meta[p].is_stop;
        cpl_owner    = rob_cpl_meta[p].owner;
      end
    end
  end

  assign cpl_release  = cpl_valid_q &&
                        ((cpl_is_start && cpl_q.status != ST_OK) ||
                         (cpl_is_stop && cpl_q.status == ST_OK));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_cpl_valid_q <= 1'b0;
    end else begin
      release_cpl_valid_q <= cpl_release;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_release) begin
      release_cpl_owner_q <= cpl_owner;
    end
  end

  // successful STARTs and STOPs for the owner counters
  logic      stat_valid;
  logic      stat_valid_q;
  cmd_stat_t stat_q;

  assign stat_valid = cpl_valid_q && cpl_q.status == ST_OK && (cpl_is_start || cpl_is_stop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_valid_q <= 1'b0;
    end else begin
      stat_valid_q <= stat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stat_valid) begin
      stat_q.owner <= cpl_owner;
      stat_q.start <= cpl_is_start;
      stat_q.stop  <= cpl_is_stop;
    end
  end

  assign ingress_csr_stat_valid = stat_valid_q;
  assign ingress_csr_stat       = stat_q;

  // --------------------------------------------------------------------------
  // Reorder buffers
  // --------------------------------------------------------------------------

  rob_meta_t                             commit_meta;
  logic      [PORTS-1:0]                 rsp_counted;
  logic      [PORTS-1:0][OWNER_BITS-1:0] rsp_owner;

  assign commit_meta.counted  = commit_q.counted;
  assign commit_meta.is_start = commit_q.is_start;
  assign commit_meta.is_stop  = commit_q.is_stop;
  assign commit_meta.owner    = commit_q.owner;
  assign commit_meta.cookie   = commit_q.cookie;
  assign commit_meta.handle   = commit_q.is_start ? '0 : commit_q.handle;

  for (genvar p = 0; p < PORTS; p++) begin : g_rob
    utm_ingress_rob u_rob (
        .clk          (clk),
        .rst_n        (rst_n),
        .reserve      (grant[p]),
        .reserve_index(rob_tail[p]),
        .full         (rob_full[p]),
        .commit_valid (commit_fire && commit_q.port == PORT_BITS'(p)),
        .commit_index (commit_q.rob),
        .commit_meta  (commit_meta),
        .commit_reject(!commit_pass),
        .commit_status(commit_status),
        .cpl_valid    (cpl_valid_q && cpl_q.port == PORT_BITS'(p)),
        .cpl_index    (cpl_q.rob),
        .cpl_status   (cpl_q.status),
        .cpl_handle   (cpl_q.handle),
        .cpl_meta     (rob_cpl_meta[p]),
        .m_rsp_tvalid (m_rsp_tvalid[p]),
        .m_rsp_tready (m_rsp_tready[p]),
        .m_rsp_tdata  (m_rsp_tdata[p]),
        .rsp_counted  (rsp_counted[p]),
        .rsp_owner    (rsp_owner[p])
    );
  end

  // --------------------------------------------------------------------------
  // Quota counts
  // --------------------------------------------------------------------------

  // The releases of the event queue and the sweep form two slots of
  // different owners, so each owner sees one of them. Slot A holds the sum
  // of both when they name one owner. The sums are formed from the inputs,
  // which come from registers in both units.
  logic                                  release_a_valid_q;
  logic [OWNER_BITS-1:0]                 release_a_owner_q;
  logic [COUNT_BITS-1:0]                 release_a_amount_q;
  logic [COUNT_BITS-1:0]                 release_a_amount_plus_q;
  logic                                  release_b_valid_q;
  logic [OWNER_BITS-1:0]                 release_b_owner_q;
  logic [COUNT_BITS-1:0]                 release_b_amount_q;
  logic [COUNT_BITS-1:0]                 release_b_amount_plus_q;
  logic                                  release_same;
  logic                                  release_merge;
  logic [COUNT_BITS-1:0]                 release_sum;
  logic [COUNT_BITS-1:0]                 release_sum_plus;
  logic [COUNT_BITS-1:0]                 release_evq_plus;
  logic [COUNT_BITS-1:0]                 release_sweep_plus;
  logic [COUNT_BITS-1:0]                 release_a_amount;
  logic [COUNT_BITS-1:0]                 release_a_amount_plus;
  logic [    OWNERS-1:0]                 count_take;
  logic [    OWNERS-1:0][COUNT_BITS-1:0] count_release;
  logic [    OWNERS-1:0]                 count_update;

  assign release_same = evq_ingress_release.owner == sweep_ingress_release.owner;
  assign release_merge = evq_ingress_release_valid && sweep_ingress_release_valid && release_same;
  assign release_sum = evq_ingress_release.amount + sweep_ingress_release.amount;
  assign release_sum_plus = evq_ingress_release.amount + sweep_ingress_release.amount + 1'b1;
  assign release_evq_plus = evq_ingress_release.amount + 1'b1;
  assign release_sweep_plus = sweep_ingress_release.amount + 1'b1;

  always_comb begin
    if (release_merge) begin
      release_a_amount      = release_sum;
      release_a_amount_plus = release_sum_plus;
    end else if (evq_ingress_release_valid) begin
      release_a_amount      = evq_ingress_release.amount;
      release_a_amount_plus = release_evq_plus;
    end else begin
      release_a_amount      = sweep_ingress_release.amount;
      release_a_amount_plus = release_sweep_plus;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_a_valid_q <= 1'b0;
      release_b_valid_q <= 1'b0;
    end else begin
      release_a_valid_q <= evq_ingress_release_valid || sweep_ingress_release_valid;
      release_b_valid_q <= evq_ingress_release_valid && sweep_ingress_release_valid
                           && !release_same;
    end
  end

  always_ff @(posedge clk) begin
    if (evq_ingress_release_valid || sweep_ingress_release_valid) begin
      release_a_owner_q       <= evq_ingress_release_valid ? evq_ingress_release.owner
                                                           : sweep_ingress_release.owner;
      release_a_amount_q <= release_a_amount;
      release_a_amount_plus_q <= release_a_amount_plus;
    end
    if (sweep_ingress_release_valid) begin
      release_b_owner_q       <= sweep_ingress_release.owner;
      release_b_amount_q      <= sweep_ingress_release.amount;
      release_b_amount_plus_q <= release_sweep_plus;
    end
  end

  // Each owner sees at most one take, one slot and one completion release
  // per cycle.
  always_comb begin
    for (int o = 0; o < OWNERS; o++) begin
      logic a_hit;
      logic b_hit;
      logic cpl_hit;
      a_hit = release_a_valid_q && release_a_owner_q == OWNER_BITS'(o);
      b_hit = release_b_valid_q && release_b_owner_q == OWNER_BITS'(o);
      cpl_hit = release_cpl_valid_q && release_cpl_owner_q == OWNER_BITS'(o);
      count_take[o] = commit_take && commit_q.owner == OWNER_BITS'(o);
      if (a_hit) begin
        count_release[o] = cpl_hit ? release_a_amount_plus_q : release_a_amount_q;
      end else if (b_hit) begin
        count_release[o] = cpl_hit ? release_b_amount_plus_q : release_b_amount_q;
      end else begin
        count_release[o] = COUNT_BITS'(cpl_hit);
      end
      count_update[o] = a_hit || b_hit || cpl_hit || count_take[o];
    end
  end

  // The releases are subtracted from the registers alone, and the take from
  // the late quota compare only selects the incremented value.
  logic [OWNERS-1:0][COUNT_BITS-1:0] count_base;

  always_comb begin
    for (int o = 0; o < OWNERS; o++) begin
      count_base[o] = count_q[o] - count_release[o];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int o = 0; o < OWNERS; o++) begin
        if (count_update[o]) begin
          count_q[o] <= count_take[o] ? count_base[o] + 1'b1 : count_base[o];
        end
      end
    end
  end

  // Quota headroom
  // Every owner compares its next count with its quota a cycle ahead, so the
  // commit selects a flag instead of comparing a selected count. Both
  // outcomes of a take are compared, and the late take only picks one.
  logic [OWNERS-1:0] below_quota_next;

  always_comb begin
    for (int o = 0; o < OWNERS; o++) begin
      logic [COUNT_BITS-1:0] quota_less_one;
      quota_less_one = owner_cfg[o].quota - 1'b1;
      below_quota_next[o] = count_take[o] ? owner_cfg[o].quota != '0 && count_base[o] < quota_less_one
                                          : count_base[o] < owner_cfg[o].quota;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      below_quota_q <= '0;
      quota_fresh_q <= 1'b1;
    end else begin
      below_quota_q <= below_quota_next;
      quota_fresh_q <= 1'b0;
    end
  end

  assign ingress_csr_count = count_q;

  // --------------------------------------------------------------------------
  // Commands between acceptance and response
  // --------------------------------------------------------------------------

  localparam int unsigned FLIGHT_BITS = $clog2(PORTS * (RSP_DEPTH + 8)) + 1;

  typedef logic [FLIGHT_BITS-1:0] flight_t;

  logic    [ PORTS-1:0]                 accept;
  logic    [ PORTS-1:0]                 accept_counted;
  logic    [ PORTS-1:0][OWNER_BITS-1:0] accept_owner;
  logic    [ PORTS-1:0]                 response;
  logic    [OWNERS-1:0]                 accept_hit;
  logic    [ PORTS-1:0]                 accept_q;
  logic    [ PORTS-1:0]                 accept_counted_q;
  logic    [ PORTS-1:0][OWNER_BITS-1:0] accept_owner_q;
  logic    [ PORTS-1:0]                 response_q;
  logic    [ PORTS-1:0]                 response_counted_q;
  logic    [ PORTS-1:0][OWNER_BITS-1:0] response_owner_q;
  flight_t                              flight_q;
  flight_t                              flight_next;
  flight_t [OWNERS-1:0]                 owner_flight_q;
  flight_t [OWNERS-1:0]                 owner_flight_next;
  logic                                 idle_q;
  logic    [OWNERS-1:0]                 owner_busy_q;

  for (genvar p = 0; p < PORTS; p++) begin : g_flight_port
    assign accept[p]         = s_cmd_tvalid[p] && s_cmd_tready[p];
    assign accept_counted[p] = 32'(s_cmd_tdata[p][15:8]) < OWNERS;
    assign accept_owner[p]   = s_cmd_tdata[p][8+:OWNER_BITS];
    assign response[p]       = m_rsp_tvalid[p] && m_rsp_tready[p];
  end

  always_comb begin
    accept_hit = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int o = 0; o < OWNERS; o++) begin
        if (accept[p] && accept_counted[p] && accept_owner[p] == OWNER_BITS'(o)) begin
          accept_hit[o] = 1'b1;
        end
      end
    end
  end

  // The handshakes are registered, and the counts follow one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q   <= '0;
      response_q <= '0;
    end else begin
      accept_q   <= accept;
      response_q <= response;
    end
  end

  always_ff @(posedge clk) begin
    accept_counted_q   <= accept_counted;
    accept_owner_q     <= accept_owner;
    response_counted_q <= rsp_counted;
    response_owner_q   <= rsp_owner;
  end

  // Each count moves by the number of its accepts minus its responses, so
  // every owner sees one add and one subtract of small popcounts.
  logic [OWNERS-1:0][PORTS-1:0] owner_accepts;
  logic [OWNERS-1:0][PORTS-1:0] owner_responses;

  always_comb begin
    for (int o = 0; o < OWNERS; o++) begin
      for (int p = 0; p < PORTS; p++) begin
        owner_accepts[o][p]   = accept_q[p] && accept_counted_q[p]
                                && accept_owner_q[p] == OWNER_BITS'(o);
        owner_responses[o][p] = response_q[p] && response_counted_q[p]
                                && response_owner_q[p] == OWNER_BITS'(o);
      end
    end
  end

  always_comb begin
    flight_next = flight_q + flight_t'($countones(accept_q)) - flight_t'($countones(response_q));
    for (int o = 0; o < OWNERS; o++) begin
      owner_flight_next[o] = owner_flight_q[o] + flight_t'($countones(owner_accepts[o])) -
          flight_t'($countones(owner_responses[o]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q       <= '0;
      owner_flight_q <= '0;
      idle_q         <= 1'b1;
      owner_busy_q   <= '0;
    end else begin
      flight_q <= flight_next;
      idle_q   <= flight_next == '0 && accept == '0;
      for (int o = 0; o < OWNERS; o++) begin
        owner_flight_q[o] <= owner_flight_next[o];
        owner_busy_q[o]   <= owner_flight_next[o] != '0 || accept_hit[o];
      end
    end
  end

  assign ingress_csr_idle   = idle_q;
  assign ingress_sweep_busy = owner_busy_q;

endmodule
