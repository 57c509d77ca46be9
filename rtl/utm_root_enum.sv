// ============================================================================
// utm_root_enum.sv
// Enumeration of the blocks of one pop group
// ============================================================================

module utm_root_enum
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // group of the root
    input logic                  group_start,
    input logic [ TIME_BITS-1:0] group_deadline,
    input logic                  group_active,
    input logic                  pop_raise,
    input logic [BLOCK_BITS-1:0] raise_block,
    input logic                  pop_more,
    input logic [BLOCK_BITS-1:0] more_block,

    // filter probe for the root register
    input  logic [BLOCK_BITS-1:0] probe_block,
    output logic                  probe_in_group,

    // messages entering the last on-chip level, and pop markers at the root
    input logic    lcache_root_upd_valid,
    input update_t lcache_root_upd,
    input logic    pop_marker,

    // listed blocks
    input  logic                  list_take,
    output logic                  list_valid,
    output logic [BLOCK_BITS-1:0] list_block,
    output logic                  enum_busy,

    // row reads
    output logic [LEVELS-2:0]                 enum_level_rd_valid,
    output logic [LEVELS-2:0][BLOCK_BITS-1:0] enum_level_rd_row,
    input  logic [LEVELS-2:0]                 level_enum_rd_ready,
    input  logic [LEVELS-2:0]                 level_enum_rd_ack,
    input  min_t [LEVELS-2:0][         D-1:0] level_enum_rd_data
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned ONCHIP      = LEVELS - 1;
  localparam int unsigned QUEUE       = 16;
  localparam int unsigned QUEUE_BITS  = $clog2(QUEUE);
  localparam int unsigned SCAN        = 4;
  localparam int unsigned SCAN_BITS   = $clog2(SCAN);
  localparam int unsigned LIST        = WIN_EXPIRE;
  localparam int unsigned LIST_BITS   = $clog2(LIST);
  localparam int unsigned FLIGHT      = WIN_EXPIRE;
  localparam int unsigned FLIGHT_BITS = $clog2(FLIGHT);
  localparam int unsigned FILTER      = WIN_EXPIRE + 1;
  localparam int unsigned FILTER_BITS = $clog2(FILTER);
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Group state
  // --------------------------------------------------------------------------

  // The enumeration and its list live only as long as the group. A group
  // that ends drops what is left, and those blocks rise through the root.
  logic                 active_q;
  logic                 flush;
  logic [TIME_BITS-1:0] deadline_q;
  logic                 drained;

  assign flush = !group_active && !group_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (group_start) begin
      active_q <= 1'b1;
    end else if (flush || drained) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deadline_q <= '0;
    end else if (group_start) begin
      deadline_q <= group_deadline;
    end
  end

  // --------------------------------------------------------------------------
  // Writes of the last level
  // --------------------------------------------------------------------------

  // A last-level entry written after its row was read may no longer hold the
  // group deadline. Its listing is dropped, and the block rises through the
  // root if it still shows the deadline.
  logic                  write_valid;
  logic [BLOCK_BITS-1:0] write_block;
  logic [BLOCK_BITS-1:0] write_row;
  logic                  write_valid_q;
  logic [BLOCK_BITS-1:0] write_block_q;

  assign write_valid = lcache_root_upd_valid && lcache_root_upd.upd;
  assign write_block = lcache_root_upd.node;
  // The block is widened first, because at LEVELS = 2 a block is exactly
  // D_BITS wide and lint rejects a shift by the full width.
  assign write_row   = BLOCK_BITS'({D_BITS'(0), write_block} >> D_BITS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    write_block_q <= write_block;
  end

  logic unused_write;
  assign unused_write = ^{lcache_root_upd.min, lcache_root_upd.gate, lcache_root_upd.gate_id};

  // --------------------------------------------------------------------------
  // Per level: row queue, reads, answers, scan
  // --------------------------------------------------------------------------

  logic [    ONCHIP-1:0]                 queue_push;
  logic [    ONCHIP-1:0][BLOCK_BITS-1:0] queue_push_row;
  logic [    ONCHIP-1:0]                 queue_full;
  logic [    ONCHIP-1:0]                 level_idle;

  // scan output of the last level
  logic                                  last_pick_valid;
  logic [BLOCK_BITS-1:0]                 last_pick_block;
  logic                                  last_pick_ready;

  // level 1 is loaded with its one row at the decision
  assign queue_push[0]     = 1'b0;
  assign queue_push_row[0] = '0;

  for (genvar l = 0; l < ONCHIP; l++) begin : g_level

    // row queue
    logic [     QUEUE-1:0][BLOCK_BITS-1:0] queue_row_q;
    logic [QUEUE_BITS-1:0]                 queue_head_q;
    logic [QUEUE_BITS-1:0]                 queue_tail_q;
    logic [  QUEUE_BITS:0]                 queue_count_q;
    logic                                  queue_pop;

    // reads in flight, one bit per cycle of read latency
    logic [           1:0]                 sent_q;
    logic [           1:0][BLOCK_BITS-1:0] sent_row_q;
    logic                                  issue;

    // answers waiting for the scan
    logic [      SCAN-1:0]                 scan_valid_q;
    logic [      SCAN-1:0][BLOCK_BITS-1:0] scan_row_q;
    logic [      SCAN-1:0][         D-1:0] scan_mask_q;
    logic [ SCAN_BITS-1:0]                 scan_head_q;
    logic [ SCAN_BITS-1:0]                 scan_tail_q;
    logic [   SCAN_BITS:0]                 scan_used;
    logic                                  answer;
    logic [         D-1:0]                 answer_match;
    logic [         D-1:0]                 head_mask;
    logic [    D_BITS-1:0]                 head_pick;
    logic [BLOCK_BITS-1:0]                 head_node;
    logic                                  head_busy;
    logic                                  head_out;
    logic                                  head_done;

    // row queue
    assign queue_full[l] = queue_count_q == (QUEUE_BITS + 1)'(QUEUE);
    assign queue_pop     = issue;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_head_q  <= '0;
        queue_tail_q  <= '0;
        queue_count_q <= '0;
      end else if (flush || group_start) begin
        queue_head_q  <= '0;
        queue_tail_q  <= QUEUE_BITS'(l == 0 && group_start);
        queue_count_q <= (QUEUE_BITS + 1)'(l == 0 && group_start);
      end else begin
        if (queue_push[l] && !queue_full[l]) begin
          queue_tail_q <= queue_tail_q + 1'b1;
        end
        if (queue_pop) begin
          queue_head_q <= queue_head_q + 1'b1;
        end
        if (queue_push[l] && !queue_full[l] && !queue_pop) begin
          queue_count_q <= queue_count_q + 1'b1;
        end else if (!(queue_push[l] && !queue_full[l]) && queue_pop) begin
          queue_count_q <= queue_count_q - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (group_start) begin
        queue_row_q[0] <= '0;
      end else if (queue_push[l] && !queue_full[l]) begin
        queue_row_q[queue_tail_q] <= queue_push_row[l];
      end
    end

    // A read goes out only with room for its answer. The level serves it
    // whenever it signals ready, so its answer comes 2 cycles later.
    assign scan_used = (SCAN_BITS + 1)'($countones(
        scan_valid_q
    )) + (SCAN_BITS + 1)'(sent_q[0]) + (SCAN_BITS + 1)'(sent_q[1]);

    // The request is formed from registers only, because it drives the RAM
    // read enable in the same cycle. group_active stands in for !flush. A
    // start comes only after a cycle without a pending group, in which flush
    // has cleared active_q, so the request is low in the start cycle either way.
    assign enum_level_rd_valid[l] = active_q && group_active && queue_count_q != '0
                                    && scan_used < (SCAN_BITS + 1)'(SCAN);
    assign enum_level_rd_row[l] = queue_row_q[queue_head_q];
    assign issue = enum_level_rd_valid[l] && level_enum_rd_ready[l];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_q <= '0;
      end else begin
        sent_q <= {sent_q[0], issue};
      end
    end

    always_ff @(posedge clk) begin
      sent_row_q <= {sent_row_q[0], enum_level_rd_row[l]};
    end

    // entries of the group deadline, hidden ones skipped
    for (genvar i = 0; i < D; i++) begin : g_match
      logic written;

      if (l == ONCHIP - 1) begin : g_last
        logic [BLOCK_BITS-1:0] node;

        assign node = BLOCK_BITS'({sent_row_q[1], D_BITS'(i)});
        assign written = (write_valid && write_block == node)
                         || (write_valid_q && write_block_q == node);
      end else begin : g_upper
        assign written = 1'b0;
      end

      assign answer_match[i] = level_enum_rd_data[l][i].valid
                               && level_enum_rd_data[l][i].deadline == deadline_q && !written;
    end

    // group_active stands in for !flush here too, which keeps the root's
    // decision off the path into the scan masks. The two differ only in a
    // start cycle, and active_q is clear in every start cycle.
    assign answer = sent_q[1] && active_q && group_active && answer_match != '0;

    // answers in arrival order
    assign head_mask = scan_mask_q[scan_head_q];
    assign head_busy = scan_valid_q[scan_head_q];

    utm_first_set #(
        .WIDTH(D)
    ) u_head (
        .bits (head_mask),
        .index(head_pick)
    );

    assign head_node = BLOCK_BITS'({scan_row_q[scan_head_q], head_pick});

    if (l == ONCHIP - 1) begin : g_to_list
      assign head_out        = head_busy && head_mask != '0 && last_pick_ready;
      assign last_pick_valid = head_out;
      assign last_pick_block = head_node;
    end else begin : g_to_queue
      assign head_out            = head_busy && head_mask != '0 && !queue_full[l+1];
      assign queue_push[l+1]     = head_out && !flush;
      assign queue_push_row[l+1] = head_node;
    end

    // an answer leaves the scan when its last entry has gone on
    always_comb begin
      head_done = 1'b0;
      if (head_busy) begin
        head_done = head_mask == '0 || (head_out && (head_mask & ~(D'(1) << head_pick)) == '0);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scan_valid_q <= '0;
        scan_head_q  <= '0;
        scan_tail_q  <= '0;
      end else if (flush || group_start) begin
        scan_valid_q <= '0;
        scan_head_q  <= '0;
        scan_tail_q  <= '0;
      end else begin
        if (head_done) begin
          scan_valid_q[scan_head_q] <= 1'b0;
          scan_head_q               <= scan_head_q + 1'b1;
        end
        if (answer) begin
          scan_valid_q[scan_tail_q] <= 1'b1;
          scan_tail_q               <= scan_tail_q + 1'b1;
        end
      end
    end

    // Masks of the last level also lose entries written while they wait.
    always_ff @(posedge clk) begin
      for (int s = 0; s < SCAN; s++) begin
        if (answer && SCAN_BITS'(s) == scan_tail_q) begin
          scan_row_q[s]  <= sent_row_q[1];
          scan_mask_q[s] <= answer_match;
        end else begin
          for (int i = 0; i < D; i++) begin
            if ((head_out && SCAN_BITS'(s) == scan_head_q && D_BITS'(i) == head_pick)
                || (l == ONCHIP - 1 && write_valid && write_row == scan_row_q[s]
                    && write_block[D_BITS-1:0] == D_BITS'(i))) begin
              scan_mask_q[s][i] <= 1'b0;
            end
          end
        end
      end
    end

    assign level_idle[l] = queue_count_q == '0 && sent_q == '0 && scan_valid_q == '0;

    logic unused_level;
    assign unused_level = level_enum_rd_ack[l];
  end

  // --------------------------------------------------------------------------
  // Pop updates in flight through the levels
  // --------------------------------------------------------------------------

  // Every EXPIRE sends exactly one pop update into the last level, and the
  // levels keep their order, so each marker at the root belongs to the oldest
  // block queued here. At most WIN_EXPIRE pops are outstanding.
  logic                                   flight_push;
  logic [     FLIGHT-1:0][BLOCK_BITS-1:0] flight_block_q;
  logic [FLIGHT_BITS-1:0]                 flight_head_q;
  logic [FLIGHT_BITS-1:0]                 flight_tail_q;

  assign flight_push = lcache_root_upd_valid && lcache_root_upd.pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_head_q <= '0;
      flight_tail_q <= '0;
    end else begin
      if (flight_push) begin
        flight_tail_q <= flight_tail_q + 1'b1;
      end
      if (pop_marker) begin
        flight_head_q <= flight_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flight_push) begin
      flight_block_q[flight_tail_q] <= lcache_root_upd.node;
    end
  end

  // --------------------------------------------------------------------------
  // Filter of the group's pops
  // --------------------------------------------------------------------------

  // The filter holds each block raised in the group until its marker is back.
  // The clear is registered once more so that it takes effect two cycles
  // after the marker, when the root snapshot behind root_match_q first shows
  // the root after the marker's update, or a stale root entry of the block
  // would be raised again. One entry more than the outstanding limit is
  // needed, because a raise can come while that clear is pending.
  logic                                   clear_valid_q;
  logic [ BLOCK_BITS-1:0]                 clear_block_q;
  logic [     FILTER-1:0]                 filter_valid_q;
  logic [     FILTER-1:0][BLOCK_BITS-1:0] filter_block_q;
  logic [     FILTER-1:0]                 filter_clear;
  logic [FILTER_BITS-1:0]                 filter_free;

  function automatic logic in_filter(logic [BLOCK_BITS-1:0] block, logic [FILTER-1:0] valid,
                                     logic [FILTER-1:0][BLOCK_BITS-1:0] blocks);
    logic found;
    found = 1'b0;
    for (int g = 0; g < FILTER; g++) begin
      found |= valid[g] && blocks[g] == block;
    end
    return found;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid_q <= 1'b0;
    end else begin
      clear_valid_q <= pop_marker;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_marker) begin
      clear_block_q <= flight_block_q[flight_head_q];
    end
  end

  utm_first_set #(
      .WIDTH(FILTER)
  ) u_filter_free (
      .bits (~filter_valid_q),
      .index(filter_free)
  );

  for (genvar g = 0; g < FILTER; g++) begin : g_filter_clear
    assign filter_clear[g] = clear_valid_q && filter_block_q[g] == clear_block_q;
  end

  // a decision keeps only its own block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_valid_q <= '0;
    end else if (group_start) begin
      filter_valid_q <= FILTER'(1);
    end else if (flush) begin
      filter_valid_q <= '0;
    end else begin
      for (int g = 0; g < FILTER; g++) begin
        if (pop_raise && FILTER_BITS'(g) == filter_free) begin
          filter_valid_q[g] <= 1'b1;
        end else if (filter_clear[g]) begin
          filter_valid_q[g] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_start) begin
      filter_block_q[0] <= raise_block;
    end else if (pop_raise) begin
      filter_block_q[filter_free] <= raise_block;
    end
  end

  assign probe_in_group = in_filter(probe_block, filter_valid_q, filter_block_q);

  // --------------------------------------------------------------------------
  // List
  // --------------------------------------------------------------------------

  logic                                  cand_valid_q;
  logic [BLOCK_BITS-1:0]                 cand_block_q;
  logic                                  cand_keep;
  logic                                  cand_in_group;
  logic [      LIST-1:0]                 list_valid_q;
  logic [      LIST-1:0][BLOCK_BITS-1:0] list_block_q;
  logic [      LIST-1:0]                 list_drop;
  logic [ LIST_BITS-1:0]                 list_free;
  logic [ LIST_BITS-1:0]                 list_pick;
  logic [   LIST_BITS:0]                 list_used;

  // one place is kept for the candidate in flight
  assign list_used = (LIST_BITS + 1)'($countones(list_valid_q));
  assign last_pick_ready = !flush && list_used + (LIST_BITS + 1)'(cand_valid_q)
                           < (LIST_BITS + 1)'(LIST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= last_pick_valid && !group_start;
    end
  end

  always_ff @(posedge clk) begin
    if (last_pick_valid) begin
      cand_block_q <= last_pick_block;
    end
  end

  assign cand_in_group = in_filter(cand_block_q, filter_valid_q, filter_block_q);

  // A candidate written in the cycle of its pick or since is dropped, as is
  // one raised or raised before in the group. A decision clears the list, so
  // the list looks only at the later raises of a group, whose blocks come
  // from registers rather than through the late decision.
  assign cand_keep = cand_valid_q && !flush
                     && !(write_valid && write_block == cand_block_q)
                     && !(write_valid_q && write_block_q == cand_block_q)
                     && !(pop_more && more_block == cand_block_q) && !cand_in_group;

  utm_first_set #(
      .WIDTH(LIST)
  ) u_list_free (
      .bits (~list_valid_q),
      .index(list_free)
  );

  utm_first_set #(
      .WIDTH(LIST)
  ) u_list_pick (
      .bits (list_valid_q),
      .index(list_pick)
  );

  for (genvar j = 0; j < LIST; j++) begin : g_list_drop
    assign list_drop[j] = (pop_more && more_block == list_block_q[j])
                          || (write_valid && write_block == list_block_q[j]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q <= '0;
    end else if (flush || group_start) begin
      list_valid_q <= '0;
    end else begin
      for (int j = 0; j < LIST; j++) begin
        if (cand_keep && LIST_BITS'(j) == list_free) begin
          list_valid_q[j] <= 1'b1;
        end else if (list_drop[j] || (list_take && LIST_BITS'(j) == list_pick)) begin
          list_valid_q[j] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cand_keep) begin
      list_block_q[list_free] <= cand_block_q;
    end
  end

  assign list_valid = list_valid_q != '0;
  assign list_block = list_block_q[list_pick];

  // --------------------------------------------------------------------------
  // End of the descent
  // --------------------------------------------------------------------------

  assign drained = (&level_idle) && !cand_valid_q && !group_start;
  assign enum_busy = active_q || group_start || !(&level_idle);

endmodule
