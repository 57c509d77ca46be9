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
  logic                  write_valid_q;
  logic [BLOCK_BITS-1:0] write_block_q;

  assign write_valid = lcache_root_upd_valid && lcache_root_upd.upd;
  assign write_block = lcache_root_upd.node;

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
  // Descent
  // --------------------------------------------------------------------------

  logic                  last_pick_valid;
  logic [BLOCK_BITS-1:0] last_pick_block;
  logic                  last_pick_ready;
  logic                  levels_idle;

  // group_active stands in for !flush in the reads and answers, which keeps
  // the root's decision off the path into the scan masks and the RAM read
  // enables. The two differ only in a start cycle, and active_q is clear in
  // every start cycle.
  utm_root_descent u_descent (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (group_start),
      .clear              (flush || group_start),
      .run                (active_q && group_active),
      .list_deadline      (deadline_q),
      .follow_valid       (1'b0),
      .follow_deadline    (deadline_q),
      .write_valid        (write_valid),
      .write_block        (write_block),
      .pick_valid         (last_pick_valid),
      .pick_block         (last_pick_block),
      .pick_ready         (last_pick_ready),
      .idle               (levels_idle),
      .desc_level_rd_valid(enum_level_rd_valid),
      .desc_level_rd_row  (enum_level_rd_row),
      .level_desc_rd_ready(level_enum_rd_ready),
      .level_desc_rd_data (level_enum_rd_data)
  );

  logic unused_ack;
  assign unused_ack = ^level_enum_rd_ack;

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

  assign drained = levels_idle && !cand_valid_q && !group_start;
  assign enum_busy = active_q || group_start || !levels_idle;

endmodule
