// ============================================================================
// utm_ingress_checker.sv
// Assertions of the command ingress
// ============================================================================

module utm_ingress_checker
  import utm_pkg::*;
  import utm_ingress_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           enable,
    input logic                                           init_done,
    input logic           [TIME_BITS-1:0]                 now,
    input logic           [    PORTS-1:0]                 s_cmd_tvalid,
    input logic           [    PORTS-1:0]                 s_cmd_tready,
    input logic           [    PORTS-1:0]                 m_rsp_tvalid,
    input logic           [    PORTS-1:0]                 m_rsp_tready,
    input logic           [    PORTS-1:0][          63:0] m_rsp_tdata,
    input logic                                           ingress_order_cmd_valid,
    input logic                                           order_ingress_cmd_ready,
    input win_cmd_t                                       ingress_order_cmd,
    input logic                                           order_ingress_cpl_valid,
    input logic           [PORT_BITS-1:0]                 cpl_port,
    input logic           [ ROB_BITS-1:0]                 cpl_rob,
    input logic                                           ingress_root_gate_valid,
    input logic           [TIME_BITS-1:0]                 ingress_root_gate_deadline,
    input logic                                           root_ingress_gate_ready,
    input logic           [    PORTS-1:0]                 grant,
    input logic           [    PORTS-1:0]                 rob_full,
    input logic           [    PORTS-1:0]                 queue_valid,
    input logic           [    PORTS-1:0][           3:0] weight,
    input logic                                           arbiter_advance,
    input logic                                           gate_taken_q,
    input logic           [TIME_BITS-1:0]                 gate_deadline_q,
    input logic           [   OWNERS-1:0][COUNT_BITS-1:0] count_q,
    input logic           [   OWNERS-1:0]                 count_take,
    input logic           [   OWNERS-1:0][COUNT_BITS-1:0] count_release,
    input owner_cfg_t     [   OWNERS-1:0]                 owner_cfg,
    input logic           [   OWNERS-1:0]                 below_quota_q,
    input logic                                           quota_fresh_q,
    input logic                                           release_a_valid_q,
    input logic                                           release_cpl_valid_q,
    input logic                                           release_b_valid_q,
    input logic                                           release_slots_differ,
    input logic                                           sweep_ingress_release_valid,
    input quota_release_t                                 sweep_ingress_release,
    input logic                                           ingress_csr_idle,
    input logic           [   OWNERS-1:0]                 ingress_sweep_busy,
    input logic                                           ingress_csr_stat_valid,
    input cmd_stat_t                                      ingress_csr_stat
);

  default clocking cb @(posedge clk);
  endclocking

  // the checks pause while the reset is asserted
  /* verilator lint_off SYNCASYNCNET */
  // assertions wait for a first reset
  logic reset_seen_q;

  utm_reset_seen u_reset_seen (
      .clk  (clk),
      .rst_n(rst_n),
      .seen (reset_seen_q)
  );

  default disable iff (!rst_n || !reset_seen_q);
  /* verilator lint_on SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Streams and handshakes
  // --------------------------------------------------------------------------

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_rsp_hold :
    assert property (m_rsp_tvalid[p] && !m_rsp_tready[p] |=> m_rsp_tvalid[p] && $stable(
        m_rsp_tdata[p]
    ))
    else $error("response of port %0d changed while stalled", p);

    a_rsp_known :
    assert property (!$isunknown(m_rsp_tvalid[p]))
    else $error("response valid of port %0d unknown", p);

    a_ready_gated :
    assert property (s_cmd_tready[p] |-> init_done && enable)
    else $error("port %0d ready before init or while disabled", p);

    c_rsp_stall :
    cover property (m_rsp_tvalid[p] && !m_rsp_tready[p]);
    c_rob_full :
    cover property (rob_full[p] && s_cmd_tvalid[p]);
  end

  a_cmd_hold :
  assert property (
    ingress_order_cmd_valid && !order_ingress_cmd_ready |=>
      ingress_order_cmd_valid && $stable(
      ingress_order_cmd
  ))
  else $error("window command changed while stalled");

  // the deadline of a waiting insert moves with now until a gate entry is taken
  a_gate_hold :
  assert property (
    ingress_root_gate_valid && !root_ingress_gate_ready |=>
      ingress_root_gate_valid &&
      ingress_root_gate_deadline - $past(
      ingress_root_gate_deadline
  ) == now - $past(
      now
  ))
  else $error("gate request changed while stalled");

  // once the entry is taken the deadline no longer moves
  a_gate_deadline_kept :
  assert property (gate_taken_q |-> gate_deadline_q == ($past(
      gate_taken_q
  ) ? $past(
      gate_deadline_q
  ) : $past(
      ingress_root_gate_deadline
  )))
  else $error("deadline changed after its gate entry was taken");

  a_known :
  assert property (!$isunknown({ingress_order_cmd_valid, ingress_root_gate_valid, s_cmd_tready}))
  else $error("control output unknown");

  // --------------------------------------------------------------------------
  // Arbitration
  // --------------------------------------------------------------------------

  a_one_grant :
  assert property ($onehot0(grant))
  else $error("more than one grant");

  a_grant_room :
  assert property ((grant & rob_full) == '0)
  else $error("grant to a port with a full reorder buffer");

  // Turn order
  // The rule is followed from the port and run length of the last grant. A
  // port counts as waiting while its queue holds a command, unless its
  // reorder buffer is full and, in the cycle before, its response was held
  // or none of its responses had been taken for RSP_QUIET_CYCLES cycles. A
  // port that is the only one waiting starts a new run after its weight.
  logic [PORT_BITS-1:0] turn_port_q;
  logic [          4:0] turn_run_q;
  logic [    PORTS-1:0] held_q;
  logic [    PORTS-1:0] quiet;
  logic [    PORTS-1:0] waiting;
  logic [          4:0] turn_weight;
  logic                 expect_valid;
  logic [PORT_BITS-1:0] expect_port;
  logic [PORT_BITS-1:0] granted_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= m_rsp_tvalid & ~m_rsp_tready;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_quiet
    int unsigned since_taken_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        since_taken_q <= 0;
      end else if (m_rsp_tvalid[p] && m_rsp_tready[p]) begin
        since_taken_q <= 0;
      end else if (since_taken_q < RSP_QUIET_CYCLES) begin
        since_taken_q <= since_taken_q + 1;
      end
    end

    assign quiet[p] = since_taken_q >= RSP_QUIET_CYCLES;
  end

  assign waiting     = queue_valid & ~(rob_full & (held_q | quiet));
  assign turn_weight = weight[turn_port_q] == '0 ? 5'd1 : 5'(weight[turn_port_q]);

  always_comb begin
    expect_valid = 1'b0;
    expect_port  = '0;
    if (waiting[turn_port_q] && turn_run_q < turn_weight) begin
      expect_valid = 1'b1;
      expect_port  = turn_port_q;
    end else begin
      for (int k = PORTS; k >= 1; k--) begin
        if (waiting[(32'(turn_port_q)+32'(k))%PORTS]) begin
          expect_valid = 1'b1;
          expect_port  = PORT_BITS'((32'(turn_port_q) + 32'(k)) % PORTS);
        end
      end
    end
  end

  always_comb begin
    granted_port = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (grant[p]) begin
        granted_port = PORT_BITS'(p);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_port_q <= '0;
      turn_run_q  <= '0;
    end else if (grant != '0) begin
      turn_port_q <= granted_port;
      turn_run_q  <= granted_port == turn_port_q && turn_run_q < turn_weight ? turn_run_q + 5'd1
                                                                             : 5'd1;
    end
  end

  a_grant_turn :
  assert property (grant != '0 |-> expect_valid && granted_port == expect_port)
  else
    $error(
        "grant to port %0d out of turn, port %0d expected",
        $sampled(
            granted_port
        ),
        $sampled(
            expect_port
        )
    );

  // the grant waits only for a full reorder buffer
  a_grant_progress :
  assert property (arbiter_advance && expect_valid && !rob_full[expect_port] |-> grant != '0)
  else $error("no grant to port %0d with room and a command waiting", $sampled(expect_port));

  c_turn_wait :
  cover property (arbiter_advance && expect_valid && rob_full[expect_port]);

  // --------------------------------------------------------------------------
  // Completions: exactly one per command sent to the window
  // --------------------------------------------------------------------------

  logic [PORTS-1:0][RSP_DEPTH-1:0] pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      if (order_ingress_cpl_valid) begin
        pending_q[cpl_port][cpl_rob] <= 1'b0;
      end
      if (ingress_order_cmd_valid && order_ingress_cmd_ready) begin
        pending_q[ingress_order_cmd.port][ingress_order_cmd.rob] <= 1'b1;
      end
    end
  end

  a_cpl_pending :
  assert property (order_ingress_cpl_valid |-> pending_q[cpl_port][cpl_rob])
  else $error("completion for port %0d slot %0d that is not in the window", cpl_port, cpl_rob);

  a_cmd_unique :
  assert property (
    ingress_order_cmd_valid && order_ingress_cmd_ready |->
      !pending_q[ingress_order_cmd.port][ingress_order_cmd.rob]
  )
  else $error("window command for a slot already in the window");

  // --------------------------------------------------------------------------
  // Quota counts
  // --------------------------------------------------------------------------

  for (genvar o = 0; o < OWNERS; o++) begin : g_owner
    a_no_underflow :
    assert property (count_release[o] <= count_q[o] + COUNT_BITS'(count_take[o]))
    else $error("quota count of owner %0d underflows", o);
  end

  for (genvar o = 0; o < OWNERS; o++) begin : g_headroom
    a_below_quota :
    assert property (!quota_fresh_q |-> below_quota_q[o] == (count_q[o] < $past(
        owner_cfg[o].quota
    )))
    else $error("quota headroom flag of owner %0d disagrees with its count", o);
  end

  a_sweep_release_owner :
  assert property (sweep_ingress_release_valid |-> 32'(sweep_ingress_release.owner) < OWNERS)
  else $error("sweep release for owner %0d beyond OWNERS", sweep_ingress_release.owner);

  // --------------------------------------------------------------------------
  // Commands in flight and counter reports
  // --------------------------------------------------------------------------

  a_idle_no_response :
  assert property (ingress_csr_idle |-> m_rsp_tvalid == '0)
  else $error("idle while a response waits at a port");

  a_idle_no_busy :
  assert property (ingress_csr_idle |-> ingress_sweep_busy == '0)
  else $error("idle while an owner is busy");

  a_stat_kind :
  assert property (ingress_csr_stat_valid |-> ingress_csr_stat.start != ingress_csr_stat.stop)
  else $error("counter report is neither one START nor one STOP");

  a_stat_owner :
  assert property (ingress_csr_stat_valid |-> 32'(ingress_csr_stat.owner) < OWNERS)
  else $error("counter report for owner %0d beyond OWNERS", ingress_csr_stat.owner);

  a_slots_apart :
  assert property (release_a_valid_q && release_b_valid_q |-> release_slots_differ)
  else $error("both release slots name one owner");

  c_release_three :
  cover property (release_a_valid_q && release_b_valid_q && release_cpl_valid_q);

  c_gate_wait :
  cover property (gate_taken_q);
  c_release_both :
  cover property (release_a_valid_q && release_cpl_valid_q);
  c_take_release :
  cover property (|count_take && release_cpl_valid_q);

endmodule

bind utm_ingress utm_ingress_checker u_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .enable                     (cfg.enable),
    .init_done                  (init_done),
    .now                        (now),
    .s_cmd_tvalid               (s_cmd_tvalid),
    .s_cmd_tready               (s_cmd_tready),
    .m_rsp_tvalid               (m_rsp_tvalid),
    .m_rsp_tready               (m_rsp_tready),
    .m_rsp_tdata                (m_rsp_tdata),
    .ingress_order_cmd_valid    (ingress_order_cmd_valid),
    .order_ingress_cmd_ready    (order_ingress_cmd_ready),
    .ingress_order_cmd          (ingress_order_cmd),
    .order_ingress_cpl_valid    (order_ingress_cpl_valid),
    .cpl_port                   (order_ingress_cpl.port),
    .cpl_rob                    (order_ingress_cpl.rob),
    .ingress_root_gate_valid    (ingress_root_gate_valid),
    .ingress_root_gate_deadline (ingress_root_gate_deadline),
    .root_ingress_gate_ready    (root_ingress_gate_ready),
    .grant                      (grant),
    .rob_full                   (rob_full),
    .queue_valid                (queue_valid),
    .weight                     (cfg.wrr_weight),
    .arbiter_advance            (arbiter_advance),
    .gate_taken_q               (gate_taken_q),
    .gate_deadline_q            (gate_deadline_q),
    .count_q                    (count_q),
    .count_take                 (count_take),
    .count_release              (count_release),
    .owner_cfg                  (owner_cfg),
    .below_quota_q              (below_quota_q),
    .quota_fresh_q              (quota_fresh_q),
    .release_a_valid_q          (release_a_valid_q),
    .release_cpl_valid_q        (release_cpl_valid_q),
    .release_b_valid_q          (release_b_valid_q),
    .release_slots_differ       (release_a_owner_q != release_b_owner_q),
    .sweep_ingress_release_valid(sweep_ingress_release_valid),
    .sweep_ingress_release      (sweep_ingress_release),
    .ingress_csr_idle           (ingress_csr_idle),
    .ingress_sweep_busy         (ingress_sweep_busy),
    .ingress_csr_stat_valid     (ingress_csr_stat_valid),
    .ingress_csr_stat           (ingress_csr_stat)
);
