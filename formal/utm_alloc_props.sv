// ============================================================================
// utm_alloc_props.sv
// Proof environment and properties of the allocator
// ============================================================================

module utm_alloc_props
  import utm_pkg::*;
#(
    localparam int unsigned ROOT_BITS  = SLOT_BITS + 1,
    localparam int unsigned SLOTS      = 1 << SLOT_BITS,
    localparam int unsigned STASH_BITS = $clog2(STASH_DEPTH),
    localparam int unsigned INFLIGHT   = STASH_DEPTH / HARVEST_TAKE,
    localparam int unsigned TAKE_BITS  = $clog2(HARVEST_TAKE + 1),
    localparam int unsigned TARGET_BITS = $clog2(HARVEST_TAKE),
    localparam int unsigned DELTA_BITS = D_BITS + 2,
    localparam int unsigned NODE_BITS  = D_BITS + 1,
    localparam int unsigned CHANGE_DEPTH = 16,
    localparam int unsigned CHANGE_BITS = $clog2(CHANGE_DEPTH),
    localparam int unsigned CHANGE_WIDTH = BLOCK_BITS + 2 + DELTA_BITS
) (
    input logic clk,
    input logic rst_n,

    // ports
    input logic         enable,
    input logic         init_done,
    input logic         alloc_order_stash_valid,
    input stash_slot_t  alloc_order_stash,
    input logic         order_alloc_stash_take,
    input logic         alloc_order_full,
    input logic         alloc_order_harvest_valid,
    input logic         order_alloc_harvest_ready,
    input harvest_req_t alloc_order_harvest,
    input logic         lcache_alloc_harvest_valid,
    input harvest_rsp_t lcache_alloc_harvest,
    input logic         lcache_alloc_count_valid,
    input count_delta_t lcache_alloc_count,
    input logic         lcache_alloc_line_valid,
    input line_notice_t lcache_alloc_line,
    input logic          lcache_alloc_fence_valid,
    input fence_notice_t lcache_alloc_fence,
    input logic          sweep_alloc_rd_valid,
    input logic          alloc_sweep_rd_ready,
    input logic          alloc_sweep_rd_valid,

    // allocator state
    input logic        [     LEVELS-2:0]                 level_upd_valid_s1,
    input logic        [     LEVELS-2:0][BLOCK_BITS-1:0] level_upd_node_s1,
    input logic        [     LEVELS-2:0][ ROOT_BITS-1:0] level_upd_after_s1,
    input logic        [  ROOT_BITS-1:0]                 root_count_q,
    input stash_slot_t [STASH_DEPTH-1:0]                 stash_q,
    input logic        [STASH_DEPTH-1:0]                 stash_resident_q,
    input logic        [ STASH_BITS-1:0]                 stash_pick,
    input logic        [   STASH_BITS:0]                 stash_count_q,
    input logic        [   TAKE_BITS-1:0]                stage_count_q,
    input stash_slot_t [HARVEST_TAKE-1:0]                stage_slot_q,
    input logic                                          req_valid_q,
    input logic                                          descent_busy_q,
    input logic        [   INFLIGHT-1:0]                 flight_valid_q,
    input logic        [STASH_DEPTH-1:0]                 stash_live_q,
    input logic        [                4:0]             change_count_q,
    input logic                                          applied_valid_q,
    input logic        [STASH_DEPTH-1:0]                 head_onehot_q,
    input logic        [STASH_DEPTH-1:0][STASH_DEPTH-1:0] stash_older_q,
    input logic        [STASH_DEPTH-1:0]                 target_valid_q,
    input logic        [STASH_DEPTH-1:0][TARGET_BITS-1:0] target_rank_q,
    input logic        [                2:0]             credit_count_q,
    input logic                                          req_handover_q,
    input logic                                          req_fenced_q,
    input logic        [BLOCK_BITS-1:0]                  req_block_q,
    input logic        [INFLIGHT-1:0][BLOCK_BITS-1:0]    flight_block_q,
    input logic                                          descent_read_q,
    input logic                                          descent_wait_q,
    input logic        [$clog2(LEVELS)-1:0]              descent_level_q,
    input logic                                          descent_line_mode_q,
    input logic                                          unit_enable_seen_q,
    input logic                                          unit_sweep_read_q,
    input logic        [BLOCK_BITS-1:0]                  stage_block_q,
    input logic                                          stage_resident_q,
    input logic                                          descent_start,
    input logic                                          line_load,
    input logic                                          sweep_turn_q,
    input logic        [BLOCK_BITS-1:0]                  descent_prefix_q,
    input logic        [D_BITS-1:0]                      descent_column_q,
    input logic        [CACHE_BLOCKS-1:0]                line_resident_q,
    input logic        [CACHE_BLOCKS-1:0]                line_free_q,
    input logic        [CACHE_BLOCKS-1:0][BLOCK_BITS-1:0] line_block_q,

    // change queue and the last level's write stage
    input logic        [CHANGE_DEPTH-1:0][CHANGE_WIDTH-1:0] change_q,
    input logic        [ CHANGE_BITS-1:0]                 change_head_q,
    input logic        [ CHANGE_BITS-1:0]                 change_tail_q,
    input logic                                          upd_row_q,
    input logic        [            1:0]                  upd_kind_q,
    input logic        [ DELTA_BITS-1:0]                  upd_value_q,
    input logic        [D-1:0][NODE_BITS-1:0]             upd_row_s1,
    input logic        [D-1:0][NODE_BITS-1:0]             count_row,
    input logic        [ DELTA_BITS-1:0]                  applied_value_q
);

  // The environment is a leaf model of every slot: FREE, ARMED or RESERVED.
  // The leaf cache may answer any requested harvest with any FREE entries of
  // its block, and may free any ARMED slot at any time (a STOP or expiry).
  // While a handover credit is out it may return it, reserving one ARMED slot
  // (a STOP that handed its own slot over) or none, and none from a fenced
  // block. Line notices are free, except that a result with slots comes
  // from a block that the notices show resident. Fence notices come only
  // with UTM_FORMAL_FENCES, in a job of its own at a smaller depth, because
  // they slow the solver several times over.
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] ARMED = 2'd1;
  localparam logic [1:0] RESERVED = 2'd2;
  localparam int unsigned PROGRESS = 2 * LEVELS + 4;

  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // A count increase is a STOP or expiry of one ARMED slot. The offset of
  // that slot is taken from the FREE count of the line notice, which the
  // allocator uses only as a hint.
  logic                 stop_valid;
  logic [SLOT_BITS-1:0] stop_slot;

  assign stop_valid = lcache_alloc_count_valid && !lcache_alloc_count.dec;
  assign stop_slot  = {lcache_alloc_count.block, lcache_alloc_line.free_count[D_BITS-1:0]};

  logic [       SLOTS-1:0][          1:0] leaf_q;
  logic [      BLOCKS-1:0]                fenced_q;
  logic [      BLOCKS-1:0]                resident_q;
  logic [      BLOCKS-1:0][          3:0] asked_q;
  logic [      BLOCKS-1:0][     D_BITS:0] free_ref;
  logic [   ROOT_BITS-1:0]                root_ref;
  logic                                   harvest_fire;
  logic                                   credit_fire;
  logic                                   handover;
  logic [                           2:0]  credits_q;
  logic [HARVEST_TAKE-1:0][SLOT_BITS-1:0] harvest_slot;
  logic [        D_BITS:0]                harvest_count;

  assign harvest_fire = alloc_order_harvest_valid && order_alloc_harvest_ready
                        && !alloc_order_harvest.handover;
  assign credit_fire = alloc_order_harvest_valid && order_alloc_harvest_ready
                       && alloc_order_harvest.handover;
  assign handover = lcache_alloc_harvest_valid && lcache_alloc_harvest.handover;

  always_comb begin
    for (int k = 0; k < HARVEST_TAKE; k++) begin
      harvest_slot[k] = {lcache_alloc_harvest.block, lcache_alloc_harvest.offset[k]};
    end
    harvest_count = '0;
    for (int k = 0; k < HARVEST_TAKE; k++) begin
      harvest_count += (D_BITS + 1)'(lcache_alloc_harvest.valid[k]);
    end
    root_ref = '0;
    for (int b = 0; b < BLOCKS; b++) begin
      free_ref[b] = '0;
      for (int o = 0; o < D; o++) begin
        free_ref[b] += (D_BITS + 1)'(leaf_q[b*D+o] == FREE && !fenced_q[b]);
      end
      root_ref += ROOT_BITS'(free_ref[b]);
    end
  end

  // harvests in flight of each block
  logic [BLOCKS-1:0][2:0] block_flights;

  always_comb begin
    for (int b = 0; b < BLOCKS; b++) begin
      block_flights[b] = '0;
      for (int f = 0; f < INFLIGHT; f++) begin
        block_flights[b] += 3'(flight_valid_q[f] && flight_block_q[f] == BLOCK_BITS'(b));
      end
    end
  end

  // count or fence notice in the last cycle
  logic notice_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      notice_q <= 1'b0;
    end else begin
      notice_q <= lcache_alloc_count_valid || lcache_alloc_fence_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  always_comb begin
    assume (rst_n == !init_q);
    assume (!order_alloc_stash_take || alloc_order_stash_valid);
    if (!init_done) begin
      assume (!lcache_alloc_harvest_valid && !lcache_alloc_count_valid);
    end

    // a handover returns a credit with its own ARMED slot or nothing
    if (handover) begin
      assume (credits_q != '0);
      assume (lcache_alloc_harvest.valid[HARVEST_TAKE-1:1] == '0);
      assume (!lcache_alloc_harvest.valid[0] || leaf_q[harvest_slot[0]] == ARMED);
    end

    // slots come from a resident block
    if (lcache_alloc_harvest_valid && lcache_alloc_harvest.valid != '0
        && !(lcache_alloc_line_valid && lcache_alloc_line.block == lcache_alloc_harvest.block)) begin
      assume (resident_q[lcache_alloc_harvest.block]);
    end

    // a harvest answers a request and takes distinct FREE entries
    if (lcache_alloc_harvest_valid && !handover) begin
      assume (asked_q[lcache_alloc_harvest.block] != '0);
      for (int k = 0; k < HARVEST_TAKE; k++) begin
        if (lcache_alloc_harvest.valid[k]) begin
          assume (leaf_q[harvest_slot[k]] == FREE);
          for (int j = 0; j < k; j++) begin
            assume (!lcache_alloc_harvest.valid[j]
                    || lcache_alloc_harvest.offset[j] != lcache_alloc_harvest.offset[k]);
          end
        end
      end
    end

    // The residency job reaches two harvests and an eviction only past
    // depth 20, so it keeps sweep reads and STOPs off to stay tractable.
`ifdef UTM_FORMAL_RESIDENT
    assume (!sweep_alloc_rd_valid);
    assume (!stop_valid);
`endif

    // A fence notice fences a block, or unfences a fenced one after the fence
    // clear has freed its entries. Nothing else of a fenced block changes,
    // but a result with slots may arrive in the cycle of its fence.
`ifndef UTM_FORMAL_FENCES
    assume (!lcache_alloc_fence_valid);
`endif
    if (lcache_alloc_fence_valid) begin
      assume (init_done);
      if (lcache_alloc_fence.fenced) begin
        assume (!fenced_q[lcache_alloc_fence.block]);
      end else begin
        assume (fenced_q[lcache_alloc_fence.block]);
        assume (lcache_alloc_fence.free_count == (D_BITS + 1)'(D));
      end
      assume (!lcache_alloc_count_valid
              || lcache_alloc_count.block != lcache_alloc_fence.block
              || (lcache_alloc_fence.fenced && !stop_valid));
      assume (!lcache_alloc_harvest_valid
              || lcache_alloc_harvest.block != lcache_alloc_fence.block
              || harvest_count == '0 || lcache_alloc_fence.fenced);
    end
    if (lcache_alloc_harvest_valid && fenced_q[lcache_alloc_harvest.block]) begin
      assume (harvest_count == '0);
    end

    // The window holds a HARVEST of a block behind its fence clear and
    // executes the older ones first, so a harvest dropped from the flights at
    // the fence notice has been answered before the unfence notice.
    if (lcache_alloc_fence_valid && !lcache_alloc_fence.fenced) begin
      assume (asked_q[lcache_alloc_fence.block] == 4'(block_flights[lcache_alloc_fence.block]));
    end
    if (stop_valid) begin
      assume (!fenced_q[lcache_alloc_count.block]);
    end

    // The leaf cache never sends more notices than the change queue holds,
    // which the checker's a_change_room asserts in the benches.
    assume (32'(change_count_q) + 32'(lcache_alloc_count_valid && init_done)
            + 32'(lcache_alloc_fence_valid && init_done)
            <= CHANGE_DEPTH + 32'(change_count_q != '0));

    // With UTM_FORMAL_PROGRESS the notices keep to the rate of the leaf
    // cache, whose items leave s3 every other cycle with one count or fence
    // notice at most (a_notice_single and a_notice_rate of its checker). Its
    // line notices also show the FREE counts of the leaf, so a line that the
    // allocator holds resident with FREE entries is of an open block that
    // has FREE entries.
`ifdef UTM_FORMAL_PROGRESS
    assume (!(lcache_alloc_count_valid && lcache_alloc_fence_valid));
    assume (!notice_q || !(lcache_alloc_count_valid || lcache_alloc_fence_valid));
    for (int i = 0; i < CACHE_BLOCKS; i++) begin
      if (line_resident_q[i] && line_free_q[i]) begin
        assume (!fenced_q[line_block_q[i]] && free_ref[line_block_q[i]] != '0);
      end
    end
`endif

    // every count change comes from a leaf result in the same cycle
    if (stop_valid) begin
      assume (leaf_q[stop_slot] == ARMED);
      assume (!(lcache_alloc_harvest_valid && harvest_count != '0));
    end
    assume (lcache_alloc_count_valid
            == (stop_valid || (lcache_alloc_harvest_valid && !handover && harvest_count != '0)));
    if (stop_valid) begin
      assume (lcache_alloc_count.amount == 1);
    end else if (lcache_alloc_count_valid) begin
      assume (lcache_alloc_count.block == lcache_alloc_harvest.block);
      assume (lcache_alloc_count.dec && lcache_alloc_count.amount == harvest_count);
    end
  end

  // With UTM_FORMAL_EARLY_CLEAR the leaf cache may run the fence clear of a
  // block before the allocator has heard of its fence, as after a fill error
  // whose notice is still on its way. The clear frees the block's RESERVED
  // slots, which harvests may then hand out again. The window executes the
  // harvests of the block taken before the clear ahead of it and holds later
  // ones until the clear has left, so none is open in the leaf at the clear.
  logic                  early_clear_valid;
  logic [BLOCK_BITS-1:0] early_clear_block;

`ifdef UTM_FORMAL_EARLY_CLEAR
  always_comb begin
    if (early_clear_valid) begin
      assume (init_done && !fenced_q[early_clear_block]);
      assume (asked_q[early_clear_block] == '0);
      assume (!lcache_alloc_harvest_valid || lcache_alloc_harvest.block != early_clear_block);
      assume (!order_alloc_stash_take
              || alloc_order_stash.slot[SLOT_BITS-1:D_BITS] != early_clear_block);
      assume (!stop_valid || lcache_alloc_count.block != early_clear_block);
    end
  end
`else
  assign early_clear_valid = 1'b0;
  assign early_clear_block = '0;
`endif

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leaf_q     <= '0;
      asked_q    <= '0;
      fenced_q   <= '0;
      resident_q <= '0;
      credits_q  <= '0;
    end else begin
      if (lcache_alloc_line_valid) begin
        resident_q[lcache_alloc_line.block] <= lcache_alloc_line.resident;
      end
      credits_q <= credits_q + 3'(credit_fire) - 3'(handover);
      if (lcache_alloc_fence_valid) begin
        fenced_q[lcache_alloc_fence.block] <= lcache_alloc_fence.fenced;
        if (!lcache_alloc_fence.fenced) begin
          for (int o = 0; o < D; o++) leaf_q[lcache_alloc_fence.block*D+o] <= FREE;
        end
      end
      if (harvest_fire) begin
        asked_q[alloc_order_harvest.block] <= asked_q[alloc_order_harvest.block] + 1'b1;
      end
      if (lcache_alloc_harvest_valid && !handover) begin
        asked_q[lcache_alloc_harvest.block] <= asked_q[lcache_alloc_harvest.block]
                                               + (harvest_fire && alloc_order_harvest.block
                                                  == lcache_alloc_harvest.block) - 1'b1;
      end
      if (lcache_alloc_harvest_valid) begin
        for (int k = 0; k < HARVEST_TAKE; k++) begin
          if (lcache_alloc_harvest.valid[k]) leaf_q[harvest_slot[k]] <= RESERVED;
        end
      end
      if (early_clear_valid) begin
        for (int o = 0; o < D; o++) begin
          if (leaf_q[early_clear_block*D+o] == RESERVED) leaf_q[early_clear_block*D+o] <= FREE;
        end
      end
      if (order_alloc_stash_take) leaf_q[alloc_order_stash.slot] <= ARMED;
      if (stop_valid) leaf_q[stop_slot] <= FREE;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic [STASH_DEPTH-1:0] live;
  logic [STASH_DEPTH-1:0] resident_ref;
  logic                   resident_wrong;
  logic                   duplicate;
  logic                   not_reserved;
  logic                   count_wrong;
  logic                   stash_fenced;
  logic                   tree_idle;
  logic [            7:0] idle_q;
  logic [      SLOTS-1:0] held;
  logic                   reserved_open;
  logic                   reserved_lost;
  logic [      SLOTS-1:0] armed;

  always_comb begin
    duplicate    = 1'b0;
    not_reserved = 1'b0;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      live[e]         = stash_live_q[e];
      resident_ref[e] = resident_q[stash_q[e].slot[SLOT_BITS-1:D_BITS]];
      if (live[e] && leaf_q[stash_q[e].slot] != RESERVED) not_reserved = 1'b1;
    end
    resident_wrong = (live & (stash_resident_q ^ resident_ref)) != '0;
    stash_fenced = 1'b0;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (live[e] && stash_live_q[e] && fenced_q[stash_q[e].slot[SLOT_BITS-1:D_BITS]]) begin
        stash_fenced = 1'b1;
      end
    end
    for (int a = 0; a < STASH_DEPTH; a++) begin
      for (int b = a + 1; b < STASH_DEPTH; b++) begin
        if (live[a] && live[b] && stash_q[a].slot == stash_q[b].slot) duplicate = 1'b1;
      end
    end
    // every RESERVED slot of an unfenced block is in the stash or its stage
    held = '0;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (live[e]) held[stash_q[e].slot] = 1'b1;
    end
    for (int r = 0; r < HARVEST_TAKE; r++) begin
      if (TAKE_BITS'(r) < stage_count_q) held[stage_slot_q[r].slot] = 1'b1;
    end
    for (int a = 0; a < SLOTS; a++) begin
      armed[a] = leaf_q[a] == ARMED;
    end
    reserved_open = 1'b0;
    reserved_lost = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (leaf_q[s] == RESERVED && !fenced_q[s/D]) begin
        reserved_open = 1'b1;
        if (!held[s]) reserved_lost = 1'b1;
      end
    end
    count_wrong = 1'b0;
    for (int l = 0; l < LEVELS - 1; l++) begin
      // the last level is exact once no later change waits in the queue
      if (l == LEVELS - 2 && level_upd_valid_s1[l] && change_count_q == '0
          && level_upd_after_s1[l] != (fenced_q[level_upd_node_s1[l]] ? ROOT_BITS'({(D_BITS + 1) {1'b1}})
                                       : ROOT_BITS'(free_ref[level_upd_node_s1[l]]))) begin
        count_wrong = 1'b1;
      end
      if (level_upd_valid_s1[l] && level_upd_after_s1[l] > (ROOT_BITS'(1) << (LEVELS - 1 - l) * D_BITS)
          && !(l == LEVELS - 2 && level_upd_after_s1[l] == ROOT_BITS'({(D_BITS + 1) {1'b1}}))) begin
        count_wrong = 1'b1;
      end
    end
  end

  // ENABLE seen high since reset
  logic enable_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_seen_q <= 1'b0;
    end else if (enable) begin
      enable_seen_q <= 1'b1;
    end
  end

  // sweep reads are answered two cycles later, in order
  logic [1:0] sweep_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_read_q <= '0;
    end else begin
      sweep_read_q <= {sweep_read_q[0], sweep_alloc_rd_valid && alloc_sweep_rd_ready};
    end
  end

  assign tree_idle = change_count_q == '0 && !level_upd_valid_s1[LEVELS-2] && !applied_valid_q;

  // Consecutive cycles with free slots, an empty stash, no harvest asked for
  // or in flight, and no count change, which holds a descent back.
  always_ff @(posedge clk) begin
    if (!rst_n || !init_done || !enable_seen_q || root_count_q == '0 || alloc_order_stash_valid
        || alloc_order_harvest_valid || flight_valid_q != '0 || lcache_alloc_count_valid
        || lcache_alloc_fence_valid || stash_count_q != '0) begin
      idle_q <= '0;
    end else begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Stash invariants
  // --------------------------------------------------------------------------

  function automatic logic [STASH_DEPTH-1:0] head_ref(
      logic [STASH_DEPTH-1:0]                  live_entries,
      logic [STASH_DEPTH-1:0]                  resident,
      logic [STASH_DEPTH-1:0][STASH_DEPTH-1:0] older);
    logic [STASH_DEPTH-1:0] candidate;
    candidate = |(live_entries & resident) ? live_entries & resident : live_entries;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      head_ref[e] = candidate[e];
      for (int o = 0; o < STASH_DEPTH; o++) begin
        if (o != e && candidate[o] && older[o][e]) head_ref[e] = 1'b0;
      end
    end
  endfunction

  logic [STASH_BITS:0]   live_count;
  logic [STASH_BITS:0]   free_count;
  logic [STASH_DEPTH:0]  live_rank_seen;
  logic                  older_clash;
  logic [HARVEST_TAKE:0] target_rank_seen;
  logic [TAKE_BITS:0]    target_count;
  logic                  stage_wrong;
  logic [7:0]            room_used;
  logic [BLOCKS-1:0]     asked_wrong;

  always_comb begin
    live_count     = '0;
    live_rank_seen = '0;
    older_clash    = 1'b0;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      logic [STASH_BITS:0] rank;
      live_count += (STASH_BITS + 1)'(stash_live_q[e]);
      rank = '0;
      for (int o = 0; o < STASH_DEPTH; o++) begin
        if (o != e && stash_live_q[o] && stash_live_q[e]) begin
          rank += (STASH_BITS + 1)'(stash_older_q[o][e]);
          if (stash_older_q[o][e] == stash_older_q[e][o]) older_clash = 1'b1;
        end
      end
      if (stash_live_q[e]) live_rank_seen[rank] = 1'b1;
    end
    free_count = (STASH_BITS + 1)'(STASH_DEPTH) - live_count;

    target_rank_seen = '0;
    target_count     = '0;
    for (int e = 0; e < STASH_DEPTH; e++) begin
      if (target_valid_q[e]) begin
        target_rank_seen[target_rank_q[e]] = 1'b1;
        target_count += (TAKE_BITS + 1)'(1);
      end
    end

    // staged slots: distinct, RESERVED in an open block, and none in the stash
    stage_wrong = 32'(stage_count_q) > HARVEST_TAKE
                  || (stage_count_q != '0 && (stage_resident_q != resident_q[stage_block_q]
                                              || fenced_q[stage_block_q]));
    for (int r = 0; r < HARVEST_TAKE; r++) begin
      if (TAKE_BITS'(r) < stage_count_q) begin
        if (stage_slot_q[r].slot[SLOT_BITS-1:D_BITS] != stage_block_q) stage_wrong = 1'b1;
        if (leaf_q[stage_slot_q[r].slot] != RESERVED) stage_wrong = 1'b1;
        for (int e = 0; e < STASH_DEPTH; e++) begin
          if (stash_live_q[e] && stash_q[e].slot == stage_slot_q[r].slot) stage_wrong = 1'b1;
        end
        for (int t = 0; t < r; t++) begin
          if (stage_slot_q[t].slot == stage_slot_q[r].slot) stage_wrong = 1'b1;
        end
      end
    end

    // each harvest asked for is in flight until answered or fenced
    for (int b = 0; b < BLOCKS; b++) begin
      // a fence drops at most every flight and the waiting request
      asked_wrong[b] = fenced_q[b] ? asked_q[b] < 4'(block_flights[b])
                                     || 32'(asked_q[b]) > 32'(block_flights[b]) + INFLIGHT + 1
                                        - 32'(req_valid_q && !req_handover_q && req_fenced_q
                                              && req_block_q == BLOCK_BITS'(b))
                                   : asked_q[b] != 4'(block_flights[b]);
    end

    room_used = 8'(stash_count_q) + 8'(stage_count_q) + 8'(credit_count_q)
                + 8'(HARVEST_TAKE) * (8'($countones(flight_valid_q))
                                      + 8'(req_valid_q && !req_handover_q)
                                      + 8'(descent_busy_q));
  end

  // The same order stated pairwise, which the solvers take more easily than
  // the ranks: antisymmetric and transitive on the live entries, and the
  // head the one resident entry, or with none resident the one entry, that
  // no other candidate is older than.
  logic order_wrong;
  logic head_wrong;

  always_comb begin
    logic [STASH_DEPTH-1:0] candidate;
    order_wrong = 1'b0;
    for (int a = 0; a < STASH_DEPTH; a++) begin
      for (int b = 0; b < STASH_DEPTH; b++) begin
        if (a != b && stash_live_q[a] && stash_live_q[b]) begin
          if (stash_older_q[a][b] == stash_older_q[b][a]) order_wrong = 1'b1;
          for (int c = 0; c < STASH_DEPTH; c++) begin
            if (c != a && c != b && stash_live_q[c] && stash_older_q[a][b]
                && stash_older_q[b][c] && !stash_older_q[a][c]) begin
              order_wrong = 1'b1;
            end
          end
        end
      end
    end
    candidate  = |(stash_live_q & stash_resident_q) ? stash_live_q & stash_resident_q
                                                     : stash_live_q;
    head_wrong = (head_onehot_q & ~candidate) != '0
                 || $countones(head_onehot_q) != (candidate != '0 ? 1 : 0);
    for (int e = 0; e < STASH_DEPTH; e++) begin
      for (int o = 0; o < STASH_DEPTH; o++) begin
        if (o != e && head_onehot_q[e] && candidate[o] && !stash_older_q[e][o]) head_wrong = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      a_stash_count : assert (stash_count_q == live_count);
      a_stash_age : assert (!older_clash && live_rank_seen == (STASH_DEPTH + 1)'((1 << live_count) - 1));
      a_stash_head : assert (head_onehot_q == head_ref(stash_live_q, stash_resident_q, stash_older_q));
      a_stash_order : assert (!order_wrong);
      a_stash_pick : assert (!head_wrong);
      a_stash_targets : assert ((target_valid_q & stash_live_q) == '0
                                && target_rank_seen == (HARVEST_TAKE + 1)'((1 << target_count) - 1)
                                && 32'(target_count) >= 32'(stage_count_q));
      a_stage_slots : assert (!stage_wrong);
      a_harvest_room : assert (32'(room_used) <= STASH_DEPTH);
      a_credits : assert (32'(credits_q) + 32'(req_valid_q && req_handover_q) == 32'(credit_count_q) && 32'(credit_count_q) <= HANDOVER_MAX);
      a_asked : assert (asked_wrong == '0);
      a_req_fenced : assert (!(req_valid_q && !req_handover_q && req_fenced_q) || fenced_q[req_block_q]);
      a_sweep_read : assert (unit_sweep_read_q == sweep_read_q[0]);
      a_enable_seen : assert (unit_enable_seen_q == enable_seen_q
                              && (enable_seen_q || (!req_valid_q && !descent_busy_q
                                                    && flight_valid_q == '0 && credit_count_q == '0)));
      a_descent : assert (!(req_valid_q && descent_busy_q) && descent_read_q == descent_wait_q
                          && (!descent_wait_q || descent_busy_q)
                          && descent_level_q != '0 && 32'(descent_level_q) < LEVELS
                          && (!descent_line_mode_q || 32'(descent_level_q) == LEVELS - 1));
`ifndef UTM_FORMAL_FENCES
      a_no_fence : assert (fenced_q == '0 && !req_fenced_q);
`endif
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      a_stash_unique : assert (!duplicate);
      a_stash_not_armed : assert ((held & armed) == '0);
      a_take_reserved : assert (!order_alloc_stash_take || (leaf_q[alloc_order_stash.slot] == RESERVED
                                && !fenced_q[alloc_order_stash.slot[SLOT_BITS-1:D_BITS]]));
      a_stash_reserved : assert (!not_reserved);
      a_counts : assert (!count_wrong);
      a_root : assert (!init_done || !tree_idle || root_count_q == root_ref);
      a_stash_not_fenced : assert (!stash_fenced);
      a_sweep_answer : assert (alloc_sweep_rd_valid == sweep_read_q[1]);
      a_full : assert (!alloc_order_full || (root_ref == '0 && !reserved_open));
      a_stash_room : assert (32'(stash_count_q) + 32'(stage_count_q) <= STASH_DEPTH);
      a_reserved_kept : assert (!reserved_lost);
      a_stash_residency : assert (!resident_wrong);
      a_stash_resident_first :
      assert (!alloc_order_stash_valid || resident_ref[stash_pick] || (live & resident_ref) == '0);
      a_stash_offer : assert (alloc_order_stash_valid == (live != '0) && (!alloc_order_stash_valid
                                                                         || live[stash_pick]));
      a_progress : assert (idle_q <= PROGRESS);
      a_quiet_before_enable : assert (!alloc_order_harvest_valid || enable_seen_q);
    end
  end

  // --------------------------------------------------------------------------
  // Count tree invariants
  // --------------------------------------------------------------------------

  // Written for LEVELS = 2, where the last level is one RAM row below the
  // root. Every block's count as stored, or as written by the stage this
  // cycle, followed by the changes of that block still queued, must end at
  // the leaf model's count, and pass only through counts in range.
  localparam logic [NODE_BITS-1:0] NODE_FULL = NODE_BITS'(D);
  localparam logic [NODE_BITS-1:0] NODE_FENCED = '1;

  function automatic logic [NODE_BITS-1:0] change_apply(logic [NODE_BITS-1:0] count,
                                                        logic [1:0] kind,
                                                        logic [DELTA_BITS-1:0] value);
    unique case (kind)
      2'd1:    change_apply = NODE_FENCED;
      2'd2:    change_apply = NODE_BITS'(value);
      default: change_apply = (count == NODE_FENCED) ? count : count + NODE_BITS'(value);
    endcase
  endfunction

  function automatic logic node_in_range(logic [NODE_BITS-1:0] count);
    node_in_range = count <= NODE_FULL || count == NODE_FENCED;
  endfunction

  // an addition that stays within 0 to FULL, with no wrap of the count
  function automatic logic change_fits(logic [NODE_BITS-1:0] count, logic [1:0] kind,
                                       logic [DELTA_BITS-1:0] value);
    logic signed [DELTA_BITS:0] sum;
    sum = $signed({2'b00, count}) + $signed({value[DELTA_BITS-1], value});
    change_fits = kind == 2'd1 || kind == 2'd2 || count == NODE_FENCED
                  || (!sum[DELTA_BITS] && sum <= $signed((DELTA_BITS + 1)'(NODE_FULL)));
  endfunction

  // a change as the leaf cache can send it
  function automatic logic change_sound(logic [1:0] kind, logic [DELTA_BITS-1:0] value);
    unique case (kind)
      2'd0:    change_sound = $signed(value) >= -$signed(DELTA_BITS'(HARVEST_TAKE))
                              && $signed(value) <= $signed(DELTA_BITS'(1));
      2'd1:    change_sound = 1'b1;
      2'd2:    change_sound = value == DELTA_BITS'(D);
      default: change_sound = 1'b0;
    endcase
  endfunction

  // The count that each queued change leaves its block with, as the leaf
  // model had it when the change arrived
  logic [CHANGE_DEPTH-1:0][NODE_BITS-1:0] expect_q;

  always_ff @(posedge clk) begin
    logic [NODE_BITS-1:0] delta_after;
    delta_after = NODE_BITS'(free_ref[lcache_alloc_count.block])
                  + (lcache_alloc_count.dec ? -NODE_BITS'(lcache_alloc_count.amount)
                                            : NODE_BITS'(lcache_alloc_count.amount));
    if (lcache_alloc_count_valid && init_done) begin
      expect_q[change_tail_q] <= delta_after;
    end
    if (lcache_alloc_fence_valid && init_done) begin
      expect_q[change_tail_q+CHANGE_BITS'(lcache_alloc_count_valid)] <=
          lcache_alloc_fence.fenced ? NODE_FENCED : NODE_BITS'(lcache_alloc_fence.free_count);
    end
  end

  logic                 tree_wrong;
  logic                 row_wrong;
  logic [   D_BITS-1:0] upd_column;

  assign upd_column = D_BITS'(level_upd_node_s1[LEVELS-2]);
  logic [ROOT_BITS-1:0] row_sum;
  logic                 init_wrong;

  always_comb begin
    tree_wrong = 1'b0;
    row_sum    = '0;
    for (int b = 0; b < BLOCKS; b++) begin
      logic [NODE_BITS-1:0] count;
      count = (level_upd_valid_s1[LEVELS-2] && level_upd_node_s1[LEVELS-2] == BLOCK_BITS'(b))
              ? NODE_BITS'(level_upd_after_s1[LEVELS-2]) : count_row[b];
      if (!node_in_range(count) || !node_in_range(count_row[b])) tree_wrong = 1'b1;
      for (int i = 0; i < CHANGE_DEPTH; i++) begin
        logic [ CHANGE_BITS-1:0] position;
        logic [CHANGE_WIDTH-1:0] change;
        position = change_head_q + CHANGE_BITS'(i);
        change   = change_q[position];
        if (32'(i) < 32'(change_count_q)
            && change[CHANGE_WIDTH-1-:BLOCK_BITS] == BLOCK_BITS'(b)) begin
          if (!change_sound(change[DELTA_BITS+:2], change[DELTA_BITS-1:0])
              || !change_fits(count, change[DELTA_BITS+:2], change[DELTA_BITS-1:0])
              || change_apply(count, change[DELTA_BITS+:2], change[DELTA_BITS-1:0])
                 != expect_q[position]
              || !node_in_range(expect_q[position])) begin
            tree_wrong = 1'b1;
          end
          count = expect_q[position];
        end
      end
      if (count != (fenced_q[b] ? NODE_FENCED : NODE_BITS'(free_ref[b]))) tree_wrong = 1'b1;
      if (count_row[b] != NODE_FENCED) row_sum += ROOT_BITS'(count_row[b]);
    end

    row_wrong = level_upd_valid_s1[LEVELS-2] && (upd_row_q != '0 || upd_row_s1 != count_row
                                                 || !change_sound(upd_kind_q, upd_value_q)
                                                 || !change_fits(upd_row_s1[upd_column], upd_kind_q,
                                                                 upd_value_q));

    init_wrong = !init_done && (leaf_q != '0 || fenced_q != '0 || change_count_q != '0
                                || level_upd_valid_s1 != '0 || applied_valid_q
                                || root_count_q != ROOT_BITS'(SLOTS));
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      a_change_room : assert (32'(change_count_q) <= CHANGE_DEPTH
                              && change_tail_q == change_head_q + CHANGE_BITS'(change_count_q));
      a_tree_init : assert (!init_wrong);
      a_tree_row : assert (!row_wrong);
      a_tree_queue : assert (!init_done || !tree_wrong);
      a_tree_root : assert (!init_done || root_count_q + (applied_valid_q ? ROOT_BITS'($signed(
          applied_value_q)) : '0) == row_sum);
    end
  end

`ifdef UTM_FORMAL_PROGRESS
  // --------------------------------------------------------------------------
  // Progress invariants
  // --------------------------------------------------------------------------

  // Written for LEVELS = 2, where every descent is one read of the last
  // level. A descent is fresh when it was started inside the current run of
  // idle cycles, in which no notice changed a count, so a line it reads still
  // has FREE entries. A stale one ends within four idle cycles, and a fresh
  // one asks for its harvest within four cycles of its start.
  logic [3:0]            load_age_q;
  logic                  fresh;
  logic [BLOCK_BITS-1:0] descent_target;
  logic                  idle_tree_wrong;
  logic                  idle_descent_wrong;

  always_ff @(posedge clk) begin
    if (!rst_n || descent_start || line_load) begin
      load_age_q <= '0;
    end else if (load_age_q != '1) begin
      load_age_q <= load_age_q + 1'b1;
    end
  end

  assign fresh = 8'(load_age_q) < idle_q;
  assign descent_target = BLOCK_BITS'({descent_prefix_q, descent_column_q});

  always_comb begin
    idle_tree_wrong = (idle_q >= 8'd1 && (notice_q || change_count_q != '0))
                      || (idle_q >= 8'd2 && level_upd_valid_s1[LEVELS-2])
                      || (idle_q >= 8'd3 && applied_valid_q);
    idle_descent_wrong = 1'b0;
    if (!descent_busy_q) begin
      if (!req_valid_q && idle_q > 8'd4) idle_descent_wrong = 1'b1;
    end else if (!fresh) begin
      if (descent_wait_q ? idle_q > 8'd3 : idle_q > 8'd2 || (idle_q == 8'd2 && sweep_turn_q)) begin
        idle_descent_wrong = 1'b1;
      end
    end else begin
      if (descent_wait_q ? idle_q > 8'd7 : idle_q > 8'd6 || (idle_q == 8'd6 && sweep_turn_q)) begin
        idle_descent_wrong = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      a_change_single : assert (change_count_q == {4'd0, notice_q});
      a_idle_tree : assert (!idle_tree_wrong);
      a_line_target : assert (!(descent_busy_q && descent_line_mode_q && fresh)
                                 || (!fenced_q[descent_target] && free_ref[descent_target] != '0));
      a_idle_descent : assert (!idle_descent_wrong);
      a_probe_row : assert (!descent_read_q || upd_row_s1 == count_row);
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Covers
  // --------------------------------------------------------------------------

  // A full stash, a full heap and a fence notice meeting a take lie past the
  // depth that the cover engine reaches in reasonable time. The reach jobs
  // state each as an assertion for the bounded engine instead, whose
  // counterexample is the cover trace, and pass only when it fails.
`ifdef UTM_FORMAL_REACH
  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      r_stash_full : assert (stash_count_q != (STASH_BITS + 1)'(STASH_DEPTH));
      r_heap_full : assert (!(alloc_order_full && fenced_q == '0 && root_ref == '0));
      r_fence_take : assert (!(lcache_alloc_fence_valid && lcache_alloc_fence.fenced
                               && order_alloc_stash_take
                               && alloc_order_stash.slot[SLOT_BITS-1:D_BITS] == lcache_alloc_fence.block));
    end
  end
`endif

endmodule

bind utm_alloc utm_alloc_props u_props (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .enable                    (enable),
    .init_done                 (init_done),
    .alloc_order_stash_valid   (alloc_order_stash_valid),
    .alloc_order_stash         (alloc_order_stash),
    .order_alloc_stash_take    (order_alloc_stash_take),
    .alloc_order_full          (alloc_order_full),
    .alloc_order_harvest_valid (alloc_order_harvest_valid),
    .order_alloc_harvest_ready (order_alloc_harvest_ready),
    .alloc_order_harvest       (alloc_order_harvest),
    .lcache_alloc_harvest_valid(lcache_alloc_harvest_valid),
    .lcache_alloc_harvest      (lcache_alloc_harvest),
    .lcache_alloc_count_valid  (lcache_alloc_count_valid),
    .lcache_alloc_count        (lcache_alloc_count),
    .lcache_alloc_line_valid   (lcache_alloc_line_valid),
    .lcache_alloc_line         (lcache_alloc_line),
    .level_upd_valid_s1        (level_upd_valid_s1),
    .level_upd_node_s1         (level_upd_node_s1),
    .level_upd_after_s1        (level_upd_after_s1),
    .root_count_q              (root_count_q),
    .stash_q                   (stash_q),
    .stash_resident_q          (stash_resident_q),
    .stash_pick                (stash_pick),
    .stash_count_q             (stash_count_q),
    .stage_count_q             (stage_count_q),
    .stage_slot_q              (stage_slot_q),
    .req_valid_q               (req_valid_q),
    .descent_busy_q            (descent_busy_q),
    .flight_valid_q            (flight_valid_q),
    .lcache_alloc_fence_valid  (lcache_alloc_fence_valid),
    .lcache_alloc_fence        (lcache_alloc_fence),
    .sweep_alloc_rd_valid      (sweep_alloc_rd_valid),
    .alloc_sweep_rd_ready      (alloc_sweep_rd_ready),
    .alloc_sweep_rd_valid      (alloc_sweep_rd_valid),
    .stash_live_q              (stash_live_q),
    .change_count_q            (change_count_q),
    .applied_valid_q           (applied_valid_q),
    .head_onehot_q             (u_stash.head_onehot_q),
    .stash_older_q             (u_stash.stash_older_q),
    .target_valid_q            (u_stash.target_valid_q),
    .target_rank_q             (u_stash.target_rank_q),
    .credit_count_q            (credit_count_q),
    .req_handover_q            (req_handover_q),
    .req_fenced_q              (req_fenced_q),
    .req_block_q               (req_block_q),
    .flight_block_q            (flight_block_q),
    .descent_read_q            (descent_read_q),
    .descent_wait_q            (descent_wait_q),
    .descent_level_q           (descent_level_q),
    .descent_line_mode_q       (descent_line_mode_q),
    .unit_enable_seen_q        (enable_seen_q),
    .unit_sweep_read_q         (sweep_read_q),
    .stage_block_q             (u_stash.stage_block_q),
    .stage_resident_q          (u_stash.stage_resident_q),
    .descent_start             (descent_start),
    .line_load                 (line_load),
    .sweep_turn_q              (sweep_turn_q),
    .descent_prefix_q          (descent_prefix_q),
    .descent_column_q          (descent_column_q),
    .line_resident_q           (line_resident_q),
    .line_free_q               (line_free_q),
    .line_block_q              (line_block_q),
    .change_q                  (change_q),
    .change_head_q             (change_head_q),
    .change_tail_q             (change_tail_q),
    .upd_row_q                 (g_level[LEVELS-1].u_count.row_q),
    .upd_row_s1                (g_level[LEVELS-1].u_count.row_s1),
    .upd_kind_q                (g_level[LEVELS-1].u_count.kind_q),
    .upd_value_q               (g_level[LEVELS-1].u_count.value_q),
    .count_row                 (g_level[LEVELS-1].u_count.u_ram.g_registers.mem[0]),
    .applied_value_q           (applied_value_q)
);
