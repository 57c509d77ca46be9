// ============================================================================
// utm_root_walk.sv
// Prefetch walk for the next deadline
// ============================================================================

module utm_root_walk
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // time base
    input logic [TIME_BITS-1:0] prescaler,
    input logic [TIME_BITS-1:0] prescale_count,
    input logic [TIME_BITS-1:0] now,
    input logic [LEAD_BITS-1:0] prefetch_lead,

    // group of the root, held while a group is enumerated
    input logic                 walk_hold,
    input logic                 group_start,
    input logic [TIME_BITS-1:0] group_deadline,

    // writes of last-level entries
    input logic                  write_valid,
    input logic [BLOCK_BITS-1:0] write_block,

    // row reads
    output logic [LEVELS-2:0]                 root_level_rd_valid,
    output logic [LEVELS-2:0][BLOCK_BITS-1:0] root_level_rd_row,
    input  logic [LEVELS-2:0]                 level_root_rd_ready,
    input  min_t [LEVELS-2:0][         D-1:0] level_root_rd_data,

    // prefetch
    output logic                  root_lcache_prefetch_valid,
    input  logic                  lcache_root_prefetch_ready,
    output logic [BLOCK_BITS-1:0] root_lcache_prefetch_block,
    output logic [ TIME_BITS-1:0] root_lcache_prefetch_deadline
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned LIST        = WIN_EXPIRE;
  localparam int unsigned LIST_BITS   = $clog2(LIST);
  localparam int unsigned TREE_STAGES = ($clog2(D) + 1) / 2;
  localparam int unsigned SPAN_BITS   = LEAD_BITS + 1;
  localparam int unsigned PRODUCT     = 2 * SPAN_BITS;
  // verilog_format: on

  typedef enum logic [1:0] {
    WALK_PROBE,
    WALK_CHECK,
    WALK_DESCEND
  } walk_state_e;

  walk_state_e                 walk_state_q;
  logic                        hold_q;
  logic                        seen_q;
  logic        [TIME_BITS-1:0] walk_deadline_q;
  logic                        result_valid_q;
  logic                        result_near_q;
  logic        [TIME_BITS-1:0] result_deadline_q;
  logic                        descent_start;
  logic                        descent_idle;
  logic                        walk_end;

  // The walk stops as soon as a group takes the levels and begins again at
  // level 1 once the enumeration has ended. The hold is taken a cycle late,
  // because it holds the root's decision, so a read may still go out in the
  // decision cycle, whose answer is then ignored.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b1;
      seen_q <= 1'b0;
    end else begin
      hold_q <= walk_hold;
      if (group_start) begin
        seen_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Probe of level 1
  // --------------------------------------------------------------------------

  logic       probe_valid;
  logic       probe_issue;
  logic [1:0] probe_sent_q;

  assign probe_valid = walk_state_q == WALK_PROBE && !hold_q;
  assign probe_issue = probe_valid && level_root_rd_ready[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_sent_q <= '0;
    end else begin
      probe_sent_q <= {probe_sent_q[0], probe_issue && !walk_hold};
    end
  end

  // subtract of now, with the entries of the current group left out
  logic [D-1:0]                key_valid_q;
  logic [D-1:0][TIME_BITS-1:0] key_q;
  logic [D-1:0][TIME_BITS-1:0] key_deadline_q;
  logic                        key_stage_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_stage_q <= 1'b0;
    end else begin
      key_stage_q <= probe_sent_q[1] && !hold_q;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_sent_q[1]) begin
      for (int i = 0; i < D; i++) begin
        key_valid_q[i] <= level_root_rd_data[0][i].valid
                          && !(seen_q && level_root_rd_data[0][i].deadline == group_deadline);
        key_q[i] <= key_of(level_root_rd_data[0][i].deadline, now);
        key_deadline_q[i] <= level_root_rd_data[0][i].deadline;
      end
    end
  end

  // earliest of the rest
  logic [TREE_STAGES-1:0] tree_stage_q;
  logic                   tree_valid;
  logic [  TIME_BITS-1:0] tree_deadline;
  logic                   tree_index;
  logic [     D_BITS-1:0] tree_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_stage_q <= '0;
    end else if (hold_q) begin
      tree_stage_q <= '0;
    end else begin
      tree_stage_q <= TREE_STAGES'({tree_stage_q, key_stage_q});
    end
  end

  utm_level_tree #(
      .LEAVES    (D),
      .INDEX_BITS(1)
  ) u_tree (
      .clk            (clk),
      .in_load        ({TREE_STAGES{1'b1}}),
      .in_entry_valid (key_valid_q),
      .in_key         (key_q),
      .in_deadline    (key_deadline_q),
      .in_index       ('0),
      .out_entry_valid(tree_valid),
      .out_deadline   (tree_deadline),
      .out_index      (tree_index),
      .out_pos        (tree_pos)
  );

  // --------------------------------------------------------------------------
  // Lead check
  // --------------------------------------------------------------------------

  // The tick at which now reaches a deadline k ticks ahead begins in
  // k x N - count cycles. Beyond 2^SPAN_BITS ticks or cycles per tick no
  // deadline past the next tick lies within a 16-bit lead, so the multiply
  // is cut to SPAN_BITS on each side. Now and the count are sampled in one
  // cycle, so a tick between the stages cannot skew them.
  logic                 lead_stage_q;
  logic                 lead_found_q;
  logic [TIME_BITS-1:0] lead_deadline_q;
  logic [TIME_BITS-1:0] lead_key_q;
  logic [TIME_BITS-1:0] lead_count_q;
  logic [TIME_BITS-1:0] lead_period_q;
  logic [LEAD_BITS-1:0] lead_cycles_q;
  logic [  PRODUCT-1:0] lead_bound_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_stage_q <= 1'b0;
    end else begin
      lead_stage_q <= tree_stage_q[TREE_STAGES-1] && !hold_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tree_stage_q[TREE_STAGES-1]) begin
      lead_found_q    <= tree_valid;
      lead_deadline_q <= tree_deadline;
      lead_key_q      <= key_of(tree_deadline, now);
      lead_count_q    <= prescale_count;
      lead_period_q   <= prescaler;
      lead_cycles_q   <= prefetch_lead;
      lead_bound_q    <= PRODUCT'(prefetch_lead) + PRODUCT'(prescale_count[SPAN_BITS-1:0]);
    end
  end

  // partial products and the cycles to the next tick
  localparam int unsigned PART_BITS = SPAN_BITS / 2;

  logic                 part_stage_q;
  logic                 part_found_q;
  logic [TIME_BITS-1:0] part_deadline_q;
  logic                 part_due_q;
  logic                 part_next_q;
  logic                 part_short_q;
  logic                 part_held_q;
  logic [  PRODUCT-1:0] part_low_q;
  logic [  PRODUCT-1:0] part_high_q;
  logic [TIME_BITS-1:0] part_first_q;
  logic [TIME_BITS-1:0] part_count_q;
  logic [LEAD_BITS-1:0] part_cycles_q;
  logic [  PRODUCT-1:0] part_bound_q;
  logic [SPAN_BITS-1:0] span_key;
  logic [SPAN_BITS-1:0] span_period;

  assign span_key    = lead_key_q[SPAN_BITS-1:0];
  assign span_period = lead_period_q[SPAN_BITS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_stage_q <= 1'b0;
    end else begin
      part_stage_q <= lead_stage_q && !hold_q;
    end
  end

  // The multiply is split in two halves of the prescaler, because a whole
  // 17 x 17 product with its carry chain does not fit one cycle.
  always_ff @(posedge clk) begin
    if (lead_stage_q) begin
      part_found_q <= lead_found_q;
      part_deadline_q <= lead_deadline_q;
      part_due_q <= $signed(lead_key_q) <= 0;
      part_next_q <= lead_key_q == TIME_BITS'(1);
      part_short_q    <= lead_key_q[TIME_BITS-1:SPAN_BITS] == '0
                         && lead_period_q[TIME_BITS-1:SPAN_BITS] == '0;
      part_held_q <= lead_period_q == '0;
      part_low_q <= PRODUCT'(span_key) * PRODUCT'(span_period[PART_BITS-1:0]);
      part_high_q <= PRODUCT'(span_key) * PRODUCT'(span_period[SPAN_BITS-1:PART_BITS]);
      part_first_q <= lead_period_q - lead_count_q;
      part_count_q <= lead_count_q;
      part_cycles_q <= lead_cycles_q;
      part_bound_q <= lead_bound_q;
    end
  end

  // compare with the lead
  //
  // The cycles to the tick of T' are the product less the count, and they
  // lie within the lead when the product lies between the count and the lead
  // plus the count, so the sum of the halves meets two compares side by side.
  logic [PRODUCT-1:0] part_product;
  logic               part_within;

  assign part_product = part_low_q + (part_high_q << PART_BITS);
  assign part_within  = part_short_q && part_product >= PRODUCT'(part_count_q)
                        && part_product <= part_bound_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= part_stage_q && !hold_q;
    end
  end

  always_ff @(posedge clk) begin
    if (part_stage_q) begin
      result_near_q <= part_found_q && (part_due_q || !part_held_q && (part_within
                       || part_next_q && part_first_q <= TIME_BITS'(part_cycles_q)));
      result_deadline_q <= part_deadline_q;
    end
  end

  // --------------------------------------------------------------------------
  // Walk control
  // --------------------------------------------------------------------------

  assign descent_start = walk_state_q == WALK_CHECK && result_valid_q && result_near_q && !hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_PROBE;
    end else if (hold_q) begin
      walk_state_q <= WALK_PROBE;
    end else begin
      unique case (walk_state_q)
        WALK_PROBE: begin
          if (probe_issue) begin
            walk_state_q <= WALK_CHECK;
          end
        end

        WALK_CHECK: begin
          if (descent_start) begin
            walk_state_q <= WALK_DESCEND;
          end else if (result_valid_q) begin
            walk_state_q <= WALK_PROBE;
          end
        end

        WALK_DESCEND: begin
          if (walk_end) begin
            walk_state_q <= WALK_PROBE;
          end
        end

        // The fourth encoding is never entered, so coverage leaves the
        // default out. It sends the walk back to its probe.
        /* verilator coverage_off */
        default: walk_state_q <= WALK_PROBE;
        /* verilator coverage_on */
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_deadline_q <= '0;
    end else if (descent_start) begin
      walk_deadline_q <= result_deadline_q;
    end
  end

  // --------------------------------------------------------------------------
  // Descent
  // --------------------------------------------------------------------------

  // Entries of the current group's deadline are followed as well, because
  // the group's hiding and pop updates reach level 1 a heap latency after
  // the group is listed, and a block of T' can lie beneath them.
  logic                                  descent_run;
  logic                                  pick_valid;
  logic [BLOCK_BITS-1:0]                 pick_block;
  logic [    LEVELS-2:0]                 descent_rd_valid;
  logic [    LEVELS-2:0][BLOCK_BITS-1:0] descent_rd_row;

  assign descent_run = walk_state_q == WALK_DESCEND && !hold_q;

  utm_root_descent u_descent (
      .clk                (clk),
      .rst_n              (rst_n),
      .start              (descent_start),
      .clear              (descent_start || hold_q || walk_end),
      .run                (descent_run),
      .list_deadline      (walk_deadline_q),
      .follow_valid       (seen_q),
      .follow_deadline    (group_deadline),
      .write_valid        (write_valid),
      .write_block        (write_block),
      .pick_valid         (pick_valid),
      .pick_block         (pick_block),
      .pick_ready         (1'b1),
      .idle               (descent_idle),
      .desc_level_rd_valid(descent_rd_valid),
      .desc_level_rd_row  (descent_rd_row),
      .level_desc_rd_ready(level_root_rd_ready),
      .level_desc_rd_data (level_root_rd_data)
  );

  for (genvar l = 0; l < LEVELS - 1; l++) begin : g_rd
    if (l == 0) begin : g_probe
      assign root_level_rd_valid[l] = descent_rd_valid[l] || probe_valid;
      assign root_level_rd_row[l]   = '0;
    end else begin : g_lower
      assign root_level_rd_valid[l] = descent_rd_valid[l];
      assign root_level_rd_row[l]   = descent_rd_row[l];
    end
  end

  // level 1 has the one row 0
  logic unused_row;
  assign unused_row = ^descent_rd_row[0];

  // --------------------------------------------------------------------------
  // Listed blocks of T'
  // --------------------------------------------------------------------------

  // Each block is listed once for its deadline, and at most LIST blocks are
  // listed for one deadline. The walk ends when a further block finds the
  // list full, and the list starts again when the walk takes a new T'.
  logic                                  cand_valid_q;
  logic [BLOCK_BITS-1:0]                 cand_block_q;
  logic                                  cand_listed;
  logic                                  cand_add;
  logic [      LIST-1:0]                 list_valid_q;
  logic [      LIST-1:0]                 list_sent_q;
  logic [      LIST-1:0][BLOCK_BITS-1:0] list_block_q;
  logic [ TIME_BITS-1:0]                 list_deadline_q;
  logic                                  list_restart;
  logic [ LIST_BITS-1:0]                 list_free;
  logic [ LIST_BITS-1:0]                 list_pick;
  logic                                  list_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= pick_valid && descent_run && !walk_end;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      cand_block_q <= pick_block;
    end
  end

  always_comb begin
    cand_listed = 1'b0;
    for (int j = 0; j < LIST; j++) begin
      cand_listed |= list_valid_q[j] && list_block_q[j] == cand_block_q;
    end
  end

  assign list_full = &list_valid_q;
  assign cand_add = cand_valid_q && descent_run && !cand_listed && !list_full;
  assign walk_end     = descent_run && (cand_valid_q && !cand_listed && list_full
                                        || descent_idle && !cand_valid_q);
  assign list_restart = descent_start && result_deadline_q != list_deadline_q;

  utm_first_set #(
      .WIDTH(LIST)
  ) u_list_free (
      .bits (~list_valid_q),
      .index(list_free)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q    <= '0;
      list_deadline_q <= '0;
    end else if (list_restart) begin
      list_valid_q    <= '0;
      list_deadline_q <= result_deadline_q;
    end else if (cand_add) begin
      list_valid_q[list_free] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_add) begin
      list_block_q[list_free] <= cand_block_q;
    end
  end

  // --------------------------------------------------------------------------
  // Prefetch requests
  // --------------------------------------------------------------------------

  // A request waits for the leaf cache while the walk goes on, and the
  // blocks behind it wait in the list.
  logic                  prefetch_valid_q;
  logic [BLOCK_BITS-1:0] prefetch_block_q;
  logic [ TIME_BITS-1:0] prefetch_deadline_q;
  logic [      LIST-1:0] list_unsent;
  logic                  prefetch_load;

  assign list_unsent   = list_valid_q & ~list_sent_q;
  assign prefetch_load = (!prefetch_valid_q || lcache_root_prefetch_ready) && list_unsent != '0;

  utm_first_set #(
      .WIDTH(LIST)
  ) u_list_pick (
      .bits (list_unsent),
      .index(list_pick)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_sent_q <= '0;
    end else if (list_restart) begin
      list_sent_q <= '0;
    end else begin
      for (int j = 0; j < LIST; j++) begin
        if (cand_add && LIST_BITS'(j) == list_free) begin
          list_sent_q[j] <= 1'b0;
        end else if (prefetch_load && LIST_BITS'(j) == list_pick) begin
          list_sent_q[j] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_valid_q <= 1'b0;
    end else if (prefetch_load) begin
      prefetch_valid_q <= 1'b1;
    end else if (lcache_root_prefetch_ready) begin
      prefetch_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_load) begin
      prefetch_block_q    <= list_block_q[list_pick];
      prefetch_deadline_q <= list_deadline_q;
    end
  end

  assign root_lcache_prefetch_valid    = prefetch_valid_q;
  assign root_lcache_prefetch_block    = prefetch_block_q;
  assign root_lcache_prefetch_deadline = prefetch_deadline_q;

  // the tree's winner is read by its deadline alone
  logic unused_tree;
  assign unused_tree = ^{tree_index, tree_pos};

endmodule
