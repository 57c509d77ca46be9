// ============================================================================
// utm_alloc_checker.sv
// Free-count and stash assertions of the allocator
// ============================================================================

module utm_alloc_checker
  import utm_pkg::*;
#(
    localparam int unsigned ROOT_BITS  = SLOT_BITS + 1,
    localparam int unsigned STASH_BITS = $clog2(STASH_DEPTH),
    localparam int unsigned INFLIGHT   = STASH_DEPTH / HARVEST_TAKE
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic         enable,
    input logic         init_done,
    input logic         alloc_order_stash_valid,
    input logic         order_alloc_stash_take,
    input logic         alloc_order_full,
    input logic         alloc_order_harvest_valid,
    input logic         order_alloc_harvest_ready,
    input harvest_req_t alloc_order_harvest,
    input logic         lcache_alloc_harvest_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input harvest_rsp_t lcache_alloc_harvest,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         lcache_alloc_count_valid,
    input count_delta_t lcache_alloc_count,

    // allocator state
    input logic        [     LEVELS-2:0]                 level_upd_valid_s1,
    input logic        [     LEVELS-2:0][BLOCK_BITS-1:0] level_upd_node_s1,
    input logic        [     LEVELS-2:0][ ROOT_BITS-1:0] level_upd_before_s1,
    input logic        [     LEVELS-2:0][ ROOT_BITS-1:0] level_upd_after_s1,
    input logic        [  ROOT_BITS-1:0]                 root_count_q,
    input stash_slot_t [STASH_DEPTH-1:0]                 stash_q,
    input logic        [ STASH_BITS-1:0]                 stash_head_q,
    input logic        [   STASH_BITS:0]                 stash_count_q,
    input logic        [   INFLIGHT-1:0]                 flight_match,
    input logic        [$clog2(HANDOVER_MAX+1)-1:0]      credit_count_q
);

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
  // Reference counts
  // --------------------------------------------------------------------------

  // Each level keeps its own count per node, changed at the same edge as the
  // allocator takes the delta.
  logic [  ROOT_BITS-1:0] root_ref_q;
  logic [     LEVELS-2:0] level_mismatch;
  logic [STASH_DEPTH-1:0] stash_live;
  logic                   stash_duplicate;
  logic [            3:0] push_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_ref_q <= ROOT_BITS'(1) << SLOT_BITS;
    end else if (lcache_alloc_count_valid && init_done) begin
      root_ref_q <= lcache_alloc_count.dec ? root_ref_q - ROOT_BITS'(lcache_alloc_count.amount)
                                           : root_ref_q + ROOT_BITS'(lcache_alloc_count.amount);
    end
  end

  for (genvar l = 1; l < LEVELS; l++) begin : g_level
    localparam int unsigned NODES = 1 << (l * D_BITS);
    localparam int unsigned NODE_BITS = l * D_BITS;
    localparam int unsigned SHIFT = (LEVELS - 1 - l) * D_BITS;
    localparam logic [ROOT_BITS-1:0] FULL = ROOT_BITS'(1) << ((LEVELS - l) * D_BITS);

    logic [ROOT_BITS-1:0] count_ref_q[NODES];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int n = 0; n < NODES; n++) begin
          count_ref_q[n] <= FULL;
        end
      end else if (lcache_alloc_count_valid && init_done) begin
        logic [NODE_BITS-1:0] node;
        node = NODE_BITS'(lcache_alloc_count.block >> SHIFT);
        count_ref_q[node] <= lcache_alloc_count.dec
                           ? count_ref_q[node] - ROOT_BITS'(lcache_alloc_count.amount)
                           : count_ref_q[node] + ROOT_BITS'(lcache_alloc_count.amount);
      end
    end

    assign level_mismatch[l-1] = level_upd_valid_s1[l-1]
                                 && level_upd_after_s1[l-1] != count_ref_q[level_upd_node_s1[l-1][NODE_BITS-1:0]];

    a_count_range :
    assert property (level_upd_valid_s1[l-1] |-> level_upd_after_s1[l-1] <= FULL)
    else $error("level %0d count %0d above %0d", l, level_upd_after_s1[l-1], FULL);

    a_count_no_wrap :
    assert property (level_upd_valid_s1[l-1] && $past(
        lcache_alloc_count.dec
    ) |-> level_upd_after_s1[l-1] <= level_upd_before_s1[l-1])
    else $error("level %0d count went below zero", l);
  end

  // --------------------------------------------------------------------------
  // Stash
  // --------------------------------------------------------------------------

  always_comb begin
    push_count = '0;
    for (int k = 0; k < HARVEST_TAKE; k++) begin
      push_count += 4'(lcache_alloc_harvest_valid && lcache_alloc_harvest.valid[k]);
    end
    for (int e = 0; e < STASH_DEPTH; e++) begin
      stash_live[e] = 32'(STASH_BITS'(e - 32'(stash_head_q))) < 32'(stash_count_q);
    end
    stash_duplicate = 1'b0;
    for (int a = 0; a < STASH_DEPTH; a++) begin
      for (int b = a + 1; b < STASH_DEPTH; b++) begin
        if (stash_live[a] && stash_live[b] && stash_q[a].slot == stash_q[b].slot) begin
          stash_duplicate = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Enable
  // --------------------------------------------------------------------------

  logic enable_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_seen_q <= 1'b0;
    end else if (enable) begin
      enable_seen_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_quiet_before_enable :
  assert property (alloc_order_harvest_valid |-> enable_seen_q)
  else $error("harvest asked for before ENABLE was set");

  a_no_delta_in_init :
  assert property (!init_done |-> !lcache_alloc_count_valid && !lcache_alloc_harvest_valid)
  else $error("leaf result before the initialization walk ended");

  a_counts_exact :
  assert property (level_mismatch == '0)
  else $error("free count differs from the reference count");

  a_root_exact :
  assert property (root_count_q == root_ref_q)
  else $error("root count %0d, reference %0d", root_count_q, root_ref_q);

  a_root_range :
  assert property (root_count_q <= (ROOT_BITS'(1) << SLOT_BITS))
  else $error("root count above the number of slots");

  a_stash_bound :
  assert property (32'(stash_count_q) + 32'(push_count) <= STASH_DEPTH + 32'(order_alloc_stash_take))
  else $error("stash overflow");

  a_stash_unique :
  assert property (!stash_duplicate)
  else $error("one slot held twice in the stash");

  a_take_valid :
  assert property (order_alloc_stash_take |-> alloc_order_stash_valid)
  else $error("stash taken while empty");

  a_full_empty :
  assert property (alloc_order_full |-> !alloc_order_stash_valid)
  else $error("full while the stash holds a slot");

  a_harvest_stable :
  assert property (alloc_order_harvest_valid && !order_alloc_harvest_ready |=>
                   alloc_order_harvest_valid && $stable(
      alloc_order_harvest
  ))
  else $error("harvest request changed while stalled");

  a_harvest_known :
  assert property (lcache_alloc_harvest_valid && !lcache_alloc_harvest.handover
                   |-> flight_match != '0)
  else
    $error(
        "harvest result for block %0d, which has no harvest in flight", lcache_alloc_harvest.block
    );

  a_credit_known :
  assert property (lcache_alloc_harvest_valid && lcache_alloc_harvest.handover
                   |-> credit_count_q != '0)
  else $error("handover from block %0d without a credit out", lcache_alloc_harvest.block);

  a_credit_bound :
  assert property (32'(credit_count_q) <= HANDOVER_MAX)
  else $error("more than HANDOVER_MAX handover credits out");

  a_handover_one :
  assert property (lcache_alloc_harvest_valid && lcache_alloc_harvest.handover
                   |-> lcache_alloc_harvest.valid[HARVEST_TAKE-1:1] == '0)
  else $error("handover of more than one slot");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_back_to_back :
  cover property (lcache_alloc_count_valid ##1 lcache_alloc_count_valid && $stable(
      lcache_alloc_count.block
  ));

  c_full :
  cover property (alloc_order_full);

  c_stash_full :
  cover property (32'(stash_count_q) == STASH_DEPTH);

  c_handover :
  cover property (lcache_alloc_harvest_valid && lcache_alloc_harvest.handover
                  && lcache_alloc_harvest.valid[0]);

endmodule

bind utm_alloc utm_alloc_checker u_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .enable                    (enable),
    .init_done                 (init_done),
    .alloc_order_stash_valid   (alloc_order_stash_valid),
    .order_alloc_stash_take    (order_alloc_stash_take),
    .alloc_order_full          (alloc_order_full),
    .alloc_order_harvest_valid (alloc_order_harvest_valid),
    .order_alloc_harvest_ready (order_alloc_harvest_ready),
    .alloc_order_harvest       (alloc_order_harvest),
    .lcache_alloc_harvest_valid(lcache_alloc_harvest_valid),
    .lcache_alloc_harvest      (lcache_alloc_harvest),
    .lcache_alloc_count_valid  (lcache_alloc_count_valid),
    .lcache_alloc_count        (lcache_alloc_count),
    .level_upd_valid_s1        (level_upd_valid_s1),
    .level_upd_node_s1         (level_upd_node_s1),
    .level_upd_before_s1       (level_upd_before_s1),
    .level_upd_after_s1        (level_upd_after_s1),
    .root_count_q              (root_count_q),
    .stash_q                   (stash_q),
    .stash_head_q              (stash_head_q),
    .stash_count_q             (stash_count_q),
    .flight_match              (flight_match),
    .credit_count_q            (credit_count_q)
);
