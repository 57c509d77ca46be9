// ============================================================================
// utm_alloc.sv
// Free-count tree, slot stash and harvest requests
// ============================================================================

module utm_alloc
  import utm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    output logic init_done,

    // window
    output logic         alloc_order_stash_valid,
    output stash_slot_t  alloc_order_stash,
    input  logic         order_alloc_stash_take,
    output logic         alloc_order_full,
    output logic         alloc_order_harvest_valid,
    input  logic         order_alloc_harvest_ready,
    output harvest_req_t alloc_order_harvest,

    // leaf cache
    input logic         lcache_alloc_harvest_valid,
    input harvest_rsp_t lcache_alloc_harvest,
    input logic         lcache_alloc_count_valid,
    input count_delta_t lcache_alloc_count,
    input logic         lcache_alloc_line_valid,
    input line_notice_t lcache_alloc_line
);

  localparam int unsigned ROOT_BITS = SLOT_BITS + 1;
  localparam int unsigned INIT_ROWS = 1 << ((LEVELS - 2) * D_BITS);
  localparam int unsigned INIT_BITS = (LEVELS > 2) ? (LEVELS - 2) * D_BITS : 1;
  localparam int unsigned STASH_BITS = $clog2(STASH_DEPTH);
  localparam int unsigned INFLIGHT = STASH_DEPTH / HARVEST_TAKE;
  localparam int unsigned INFLIGHT_BITS = $clog2(INFLIGHT + 1);
  localparam int unsigned LEVEL_BITS = $clog2(LEVELS);
  localparam int unsigned TAKE_BITS = $clog2(HARVEST_TAKE + 1);
  localparam int unsigned CREDIT_BITS = $clog2(HANDOVER_MAX + 1);

  if (STASH_DEPTH != (1 << STASH_BITS)) begin : g_bad_stash
    $error("STASH_DEPTH must be a power of two");
  end

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------

  // Every row of every level is written full, the largest level setting the
  // length of the walk.
  logic                 init_done_q;
  logic [INIT_BITS-1:0] init_row_q;
  logic                 init_valid;

  assign init_valid = !init_done_q;
  assign init_done  = init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (init_valid) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == INIT_BITS'(INIT_ROWS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Count levels and root
  // --------------------------------------------------------------------------

  // Fenced blocks will leave the tree through a second delta source here.
  logic                                  delta_valid;
  logic                                  descent_issue;
  logic [LEVEL_BITS-1:0]                 descent_level_q;
  logic [BLOCK_BITS-1:0]                 descent_prefix_q;
  logic [    LEVELS-2:0]                 level_descent_valid_s1;
  logic [    LEVELS-2:0][         D-1:0] level_descent_nonzero_s1;
  logic [ ROOT_BITS-1:0]                 root_count_q;
  // count changes as written, read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    LEVELS-2:0]                 level_upd_valid_s1;
  logic [    LEVELS-2:0][BLOCK_BITS-1:0] level_upd_node_s1;
  logic [    LEVELS-2:0][ ROOT_BITS-1:0] level_upd_before_s1;
  logic [    LEVELS-2:0][ ROOT_BITS-1:0] level_upd_after_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign delta_valid = lcache_alloc_count_valid && init_done_q;

  for (genvar l = 1; l < LEVELS; l++) begin : g_level
    localparam int unsigned ROW_BITS = (l > 1) ? (l - 1) * D_BITS : 1;
    localparam int unsigned NODE_BITS = (LEVELS - l) * D_BITS + 1;

    logic [NODE_BITS-1:0] upd_before_s1;
    logic [NODE_BITS-1:0] upd_after_s1;

    utm_alloc_count #(
        .LEVEL(l)
    ) u_count (
        .clk               (clk),
        .rst_n             (rst_n),
        .init_valid        (init_valid),
        .init_row          (ROW_BITS'(init_row_q)),
        .delta_valid       (delta_valid),
        .delta             (lcache_alloc_count),
        .descent_valid     (descent_issue && descent_level_q == LEVEL_BITS'(l)),
        .descent_row       (ROW_BITS'(descent_prefix_q)),
        .descent_valid_s1  (level_descent_valid_s1[l-1]),
        .descent_nonzero_s1(level_descent_nonzero_s1[l-1]),
        .upd_valid_s1      (level_upd_valid_s1[l-1]),
        .upd_node_s1       (level_upd_node_s1[l-1]),
        .upd_before_s1     (upd_before_s1),
        .upd_after_s1      (upd_after_s1)
    );

    assign level_upd_before_s1[l-1] = ROOT_BITS'(upd_before_s1);
    assign level_upd_after_s1[l-1]  = ROOT_BITS'(upd_after_s1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_count_q <= ROOT_BITS'(1) << SLOT_BITS;
    end else if (delta_valid) begin
      root_count_q <= lcache_alloc_count.dec ? root_count_q - ROOT_BITS'(lcache_alloc_count.amount)
                                             : root_count_q + ROOT_BITS'(lcache_alloc_count.amount);
    end
  end

  // --------------------------------------------------------------------------
  // Slot stash
  // --------------------------------------------------------------------------

  stash_slot_t [ STASH_DEPTH-1:0] stash_q;
  logic        [  STASH_BITS-1:0] stash_head_q;
  logic        [  STASH_BITS-1:0] stash_tail_q;
  logic        [    STASH_BITS:0] stash_count_q;
  logic        [HARVEST_TAKE-1:0] push_valid;
  logic        [   TAKE_BITS-1:0] push_count;
  logic                           stash_pop;

  assign push_valid = lcache_alloc_harvest_valid ? lcache_alloc_harvest.valid : '0;
  assign stash_pop  = order_alloc_stash_take;

  always_comb begin
    push_count = '0;
    for (int k = 0; k < HARVEST_TAKE; k++) begin
      push_count += TAKE_BITS'(push_valid[k]);
    end
  end

  // Reserved slots are packed into consecutive stash entries with the
  // generation of their next timer.
  logic [HARVEST_TAKE-1:0][STASH_BITS-1:0] push_position;

  always_comb begin
    for (int k = 0; k < HARVEST_TAKE; k++) begin
      push_position[k] = stash_tail_q;
      for (int j = 0; j < k; j++) begin
        push_position[k] += STASH_BITS'(push_valid[j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < HARVEST_TAKE; k++) begin
      if (push_valid[k]) begin
        stash_q[push_position[k]].slot <= {
          lcache_alloc_harvest.block, lcache_alloc_harvest.offset[k]
        };
        stash_q[push_position[k]].gen <= lcache_alloc_harvest.gen[k] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stash_head_q  <= '0;
      stash_tail_q  <= '0;
      stash_count_q <= '0;
    end else begin
      stash_tail_q <= stash_tail_q + STASH_BITS'(push_count);
      stash_head_q <= stash_head_q + STASH_BITS'(stash_pop);
      stash_count_q <= stash_count_q + (STASH_BITS + 1)'(push_count) - (STASH_BITS + 1)'(stash_pop);
    end
  end

  assign alloc_order_stash_valid = stash_count_q != '0;
  assign alloc_order_stash       = stash_q[stash_head_q];

  // --------------------------------------------------------------------------
  // Resident lines
  // --------------------------------------------------------------------------

  logic [CACHE_BLOCKS-1:0]                 line_resident_q;
  logic [CACHE_BLOCKS-1:0]                 line_free_q;
  logic [CACHE_BLOCKS-1:0]                 line_pending_q;
  logic [CACHE_BLOCKS-1:0][BLOCK_BITS-1:0] line_block_q;
  logic [CACHE_BLOCKS-1:0]                 line_eligible;
  logic [CACHE_BLOCKS-1:0]                 line_upper;
  logic [   LINE_BITS-1:0]                 line_pointer_q;
  logic [   LINE_BITS-1:0]                 line_pick;
  logic                                    line_any;
  logic                                    line_load;
  logic                                    pending_clear;
  logic [   LINE_BITS-1:0]                 pending_clear_line;

  function automatic logic [LINE_BITS-1:0] first_line(logic [CACHE_BLOCKS-1:0] vector);
    first_line = '0;
    for (int i = CACHE_BLOCKS - 1; i >= 0; i--) begin
      if (vector[i]) first_line = LINE_BITS'(i);
    end
  endfunction

  always_comb begin
    line_eligible = line_resident_q & line_free_q & ~line_pending_q;
    for (int i = 0; i < CACHE_BLOCKS; i++) begin
      line_upper[i] = line_eligible[i] && LINE_BITS'(i) >= line_pointer_q;
    end
  end

  assign line_any  = |line_eligible;
  assign line_pick = |line_upper ? first_line(line_upper) : first_line(line_eligible);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_resident_q <= '0;
      line_free_q     <= '0;
      line_pending_q  <= '0;
      line_pointer_q  <= '0;
    end else begin
      if (lcache_alloc_line_valid) begin
        line_resident_q[lcache_alloc_line.line] <= lcache_alloc_line.resident;
        line_free_q[lcache_alloc_line.line]     <= lcache_alloc_line.free_count != '0;
      end
      if (pending_clear) begin
        line_pending_q[pending_clear_line] <= 1'b0;
      end
      if (line_load) begin
        line_pending_q[line_pick] <= 1'b1;
        line_pointer_q            <= line_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lcache_alloc_line_valid) begin
      line_block_q[lcache_alloc_line.line] <= lcache_alloc_line.block;
    end
  end

  // --------------------------------------------------------------------------
  // Enable
  // --------------------------------------------------------------------------

  // No harvest is asked for until ENABLE has been set once, because the leaf
  // region has no base address and no contents before that.
  logic enable_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_seen_q <= 1'b0;
    end else if (enable) begin
      enable_seen_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Harvest requests
  // --------------------------------------------------------------------------

  logic                     req_valid_q;
  logic                     req_handover_q;
  logic [   BLOCK_BITS-1:0] req_block_q;
  logic [    LINE_BITS-1:0] req_line_q;
  logic                     req_from_line_q;
  logic                     req_fire;
  logic                     descent_busy_q;
  logic                     descent_start;
  logic                     descent_found;
  logic [   BLOCK_BITS-1:0] descent_block;
  logic [INFLIGHT_BITS-1:0] inflight_count;
  logic [  INFLIGHT_BITS:0] outstanding;
  logic [  CREDIT_BITS-1:0] credit_count_q;
  logic                     credit_load;
  logic                     credit_return;
  logic                     room;
  logic                     credit_room;

  // Room for the next harvest beyond every one in flight, requested or in
  // descent, and one slot for every handover credit out, so the stash never
  // overflows.
  assign outstanding = (INFLIGHT_BITS + 1)'(inflight_count)
                       + (INFLIGHT_BITS + 1)'(req_valid_q && !req_handover_q)
                       + (INFLIGHT_BITS + 1)'(descent_busy_q);
  assign room = 32'(stash_count_q) + HARVEST_TAKE * (32'(outstanding) + 1) + 32'(credit_count_q)
                <= STASH_DEPTH;
  assign credit_room = 32'(stash_count_q) + HARVEST_TAKE * 32'(outstanding) + 32'(credit_count_q)
                       < STASH_DEPTH;

  // Credits go first, because a STOP that hands over its slot saves a
  // HARVEST and its window entry.
  assign credit_load = init_done_q && enable_seen_q && !req_valid_q && !descent_busy_q
                       && credit_count_q < CREDIT_BITS'(HANDOVER_MAX) && credit_room;
  assign line_load = init_done_q && enable_seen_q && !req_valid_q && !descent_busy_q && room
                     && !credit_load && line_any;
  assign descent_start = init_done_q && enable_seen_q && !req_valid_q && !descent_busy_q && room
                         && !credit_load
                         && !line_any && root_count_q != '0;
  assign req_fire = req_valid_q && order_alloc_harvest_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q    <= 1'b0;
      req_handover_q <= 1'b0;
    end else if (credit_load || line_load || descent_found) begin
      req_valid_q    <= 1'b1;
      req_handover_q <= credit_load;
    end else if (req_fire) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (line_load || descent_found) begin
      req_block_q     <= line_load ? line_block_q[line_pick] : descent_block;
      req_line_q      <= line_pick;
      req_from_line_q <= line_load;
    end
  end

  assign alloc_order_harvest_valid    = req_valid_q;
  assign alloc_order_harvest.handover = req_handover_q;
  assign alloc_order_harvest.block    = req_block_q;

  // A credit is out from its request until the STOP that used it reports
  assign credit_return = lcache_alloc_harvest_valid && lcache_alloc_harvest.handover;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= '0;
    end else if (credit_load != credit_return) begin
      credit_count_q <= credit_load ? credit_count_q + 1'b1 : credit_count_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Descent
  // --------------------------------------------------------------------------

  // One row read per level, each picking the next child with a nonzero count
  // from that level's pointer. The pointers step as an odometer: the last
  // level's pointer moves past its pick on every descent, and a level above
  // moves past its pick only when every level below it wrapped. If every
  // level stepped at once, successive descents would keep to D blocks.
  logic                              descent_wait_q;
  logic [    LEVELS-2:0][D_BITS-1:0] descent_pointer_q;
  logic                              descent_read_s1;
  logic [         D-1:0]             descent_nonzero;
  logic [         D-1:0]             descent_upper;
  logic [    D_BITS-1:0]             descent_child;
  logic                              descent_last;
  logic [BLOCK_BITS-1:0]             descent_prefix_d;
  logic                              descent_wrap;
  logic [    LEVELS-2:0]             descent_wrap_q;
  logic [    LEVELS-2:0]             descent_carry;

  function automatic logic [D_BITS-1:0] first_child(logic [D-1:0] vector);
    first_child = '0;
    for (int i = D - 1; i >= 0; i--) begin
      if (vector[i]) first_child = D_BITS'(i);
    end
  endfunction

  assign descent_issue   = descent_busy_q && !descent_wait_q && !delta_valid;
  assign descent_read_s1 = |level_descent_valid_s1;
  assign descent_nonzero = level_descent_nonzero_s1[descent_level_q-1'b1];
  assign descent_last    = descent_level_q == LEVEL_BITS'(LEVELS - 1);

  always_comb begin
    for (int c = 0; c < D; c++) begin
      descent_upper[c] = descent_nonzero[c] && D_BITS'(c) >= descent_pointer_q[descent_level_q-1'b1];
    end
  end

  assign descent_child = |descent_upper ? first_child(descent_upper) : first_child(descent_nonzero);
  assign descent_prefix_d = BLOCK_BITS'({descent_prefix_q, descent_child});
  assign descent_found = descent_read_s1 && |descent_nonzero && descent_last;

  // The pick wrapped when nothing was found at or after the pointer, or when
  // it was the last child of the row.
  assign descent_wrap = !(|descent_upper) || descent_child == D_BITS'(D - 1);

  always_comb begin
    logic carry;
    carry = descent_wrap;
    descent_carry = '0;
    for (int l = LEVELS - 2; l >= 1; l--) begin
      descent_carry[l-1] = carry;
      carry = carry && descent_wrap_q[l-1];
    end
  end
  assign descent_block = descent_prefix_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      descent_busy_q    <= 1'b0;
      descent_wait_q    <= 1'b0;
      descent_level_q   <= LEVEL_BITS'(1);
      descent_prefix_q  <= '0;
      descent_pointer_q <= '0;
      descent_wrap_q    <= '0;
    end else begin
      if (descent_start) begin
        descent_busy_q   <= 1'b1;
        descent_wait_q   <= 1'b0;
        descent_level_q  <= LEVEL_BITS'(1);
        descent_prefix_q <= '0;
      end
      if (descent_issue) begin
        descent_wait_q <= 1'b1;
      end
      if (descent_read_s1) begin
        descent_wait_q <= 1'b0;
        if (!(|descent_nonzero) || descent_last) begin
          descent_busy_q <= 1'b0;
        end else begin
          descent_level_q  <= descent_level_q + 1'b1;
          descent_prefix_q <= descent_prefix_d;
        end
        if (|descent_nonzero && !descent_last) begin
          descent_pointer_q[descent_level_q-1'b1] <= descent_child;
          descent_wrap_q[descent_level_q-1'b1]    <= descent_wrap;
        end
        if (descent_found) begin
          descent_pointer_q[LEVELS-2] <= descent_child + 1'b1;
          for (int l = 1; l < LEVELS - 1; l++) begin
            if (descent_carry[l-1]) begin
              descent_pointer_q[l-1] <= descent_prefix_q[(LEVELS-2-l)*D_BITS+:D_BITS] + 1'b1;
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Harvests in flight
  // --------------------------------------------------------------------------

  logic [INFLIGHT-1:0]                 flight_valid_q;
  logic [INFLIGHT-1:0][BLOCK_BITS-1:0] flight_block_q;
  logic [INFLIGHT-1:0][ LINE_BITS-1:0] flight_line_q;
  logic [INFLIGHT-1:0]                 flight_from_line_q;
  logic [INFLIGHT-1:0]                 flight_match;
  logic [INFLIGHT-1:0]                 flight_done;
  logic [INFLIGHT-1:0]                 flight_push;

  always_comb begin
    flight_match = '0;
    for (int f = 0; f < INFLIGHT; f++) begin
      flight_match[f] = flight_valid_q[f] && flight_block_q[f] == lcache_alloc_harvest.block;
    end
    flight_done = '0;
    for (int f = INFLIGHT - 1; f >= 0; f--) begin
      if (lcache_alloc_harvest_valid && !lcache_alloc_harvest.handover && flight_match[f]) begin
        flight_done = '0;
        flight_done[f] = 1'b1;
      end
    end
    flight_push = '0;
    for (int f = INFLIGHT - 1; f >= 0; f--) begin
      if (req_fire && !req_handover_q && !flight_valid_q[f]) begin
        flight_push = '0;
        flight_push[f] = 1'b1;
      end
    end
    pending_clear      = 1'b0;
    pending_clear_line = '0;
    inflight_count     = '0;
    for (int f = 0; f < INFLIGHT; f++) begin
      if (flight_done[f] && flight_from_line_q[f]) begin
        pending_clear      = 1'b1;
        pending_clear_line = flight_line_q[f];
      end
      inflight_count += INFLIGHT_BITS'(flight_valid_q[f]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
    end else begin
      flight_valid_q <= (flight_valid_q & ~flight_done) | flight_push;
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < INFLIGHT; f++) begin
      if (flight_push[f]) begin
        flight_block_q[f]     <= req_block_q;
        flight_line_q[f]      <= req_line_q;
        flight_from_line_q[f] <= req_from_line_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Full
  // --------------------------------------------------------------------------

  // A harvest in flight may still bring slots, so it keeps STARTs waiting.
  assign alloc_order_full = stash_count_q == '0 && root_count_q == '0 && flight_valid_q == '0
                            && !(req_valid_q && !req_handover_q) && !descent_busy_q;

endmodule
