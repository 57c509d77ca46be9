// ============================================================================
// utm_root_walk.sv
// Prefetch walk over the on-chip levels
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

    // held while a group is enumerated
    input logic walk_hold,

    // pops raised by the root
    input logic                  pop_raise,
    input logic [BLOCK_BITS-1:0] raise_block,
    input logic [ TIME_BITS-1:0] raise_deadline,

    // row reads
    output logic [LEVELS-2:0]                 root_level_rd_valid,
    output logic [LEVELS-2:0][BLOCK_BITS-1:0] root_level_rd_row,
    input  logic [LEVELS-2:0]                 level_root_rd_valid,
    input  min_t [LEVELS-2:0][         D-1:0] level_root_rd_data,

    // prefetch
    output logic                  root_lcache_prefetch_valid,
    input  logic                  lcache_root_prefetch_ready,
    output logic [BLOCK_BITS-1:0] root_lcache_prefetch_block,
    output logic [ TIME_BITS-1:0] root_lcache_prefetch_deadline
);

  // --------------------------------------------------------------------------
  // Prefetch horizon
  // --------------------------------------------------------------------------

  // A block is prefetched when its deadline is reached within one tick plus
  // HORIZON_CYCLES. With HORIZON_CYCLES = q x N + r, that is a key of at most
  // 1 + q, or 2 + q once the next tick is no more than r cycles away. q and r
  // are found by repeated subtraction after every change of the prescaler.
  localparam int unsigned HORIZON_CYCLES = 256;
  localparam int unsigned HORIZON_BITS = $clog2(HORIZON_CYCLES) + 1;

  logic [   TIME_BITS-1:0] span_prescale_q;
  logic                    span_busy_q;
  logic [HORIZON_BITS-1:0] span_rest_q;
  logic [HORIZON_BITS-1:0] span_ticks_q;
  logic [   TIME_BITS-1:0] span_threshold_q;
  logic                    span_fits;
  logic                    span_start;
  logic                    tick_near_q;
  logic [  HORIZON_BITS:0] horizon_bound_q;

  assign span_start = prescaler != span_prescale_q;
  assign span_fits  = span_prescale_q != '0 && span_prescale_q < TIME_BITS'(HORIZON_CYCLES + 1)
                      && TIME_BITS'(span_rest_q) >= span_prescale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_prescale_q  <= '0;
      span_busy_q      <= 1'b0;
      span_rest_q      <= '0;
      span_ticks_q     <= '0;
      span_threshold_q <= '0;
    end else if (span_start) begin
      span_prescale_q <= prescaler;
      span_busy_q     <= 1'b1;
      span_rest_q     <= HORIZON_BITS'(HORIZON_CYCLES);
      span_ticks_q    <= '0;
    end else if (span_busy_q && span_fits) begin
      span_rest_q  <= span_rest_q - HORIZON_BITS'(span_prescale_q);
      span_ticks_q <= span_ticks_q + 1'b1;
    end else if (span_busy_q) begin
      span_busy_q      <= 1'b0;
      span_threshold_q <= span_prescale_q - TIME_BITS'(span_rest_q);
    end
  end

  // a held time base brings no deadline closer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_near_q     <= 1'b0;
      horizon_bound_q <= '0;
    end else begin
      tick_near_q <= prescale_count >= span_threshold_q;
      if (span_prescale_q == '0) begin
        horizon_bound_q <= '0;
      end else if (span_busy_q || span_start) begin
        horizon_bound_q <= (HORIZON_BITS + 1)'(1);
      end else begin
        horizon_bound_q <= (HORIZON_BITS + 1)'(1) + span_ticks_q + tick_near_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Walk control
  // --------------------------------------------------------------------------

  // The four earliest entries of level l lie under the four earliest of
  // level l - 1, so the walk reads level 1 and then at most four rows of
  // every lower level. Entries beyond the horizon are skipped, because their
  // subtrees are beyond it too. Keys are taken against now as it was when
  // the walk began, so that a tick in mid-walk cannot reorder them.
  localparam int unsigned PICKS = 4;
  localparam int unsigned ONCHIP = LEVELS - 1;
  localparam int unsigned LEVEL_BITS = (ONCHIP > 1) ? $clog2(ONCHIP) : 1;
  localparam int unsigned PICK_BITS = $clog2(PICKS);
  localparam int unsigned ACK_WAIT = 2;

  typedef enum logic [2:0] {
    WALK_START,
    WALK_REQUEST,
    WALK_WAIT,
    WALK_ANSWER,
    WALK_SCAN,
    WALK_PICKS,
    WALK_FILTER
  } walk_state_e;

  walk_state_e                  walk_state_q;
  logic        [ TIME_BITS-1:0] walk_now_q;
  logic        [ TIME_BITS-1:0] walk_horizon_q;
  logic        [LEVEL_BITS-1:0] walk_level_q;
  logic        [     PICKS-1:0] walk_rows_valid_q;
  logic        [BLOCK_BITS-1:0] walk_rows_q       [PICKS];
  logic        [ PICK_BITS-1:0] walk_row_index_q;
  logic        [BLOCK_BITS-1:0] walk_row_q;
  logic        [           1:0] walk_wait_q;
  logic                         walk_resume_q;
  logic                         walk_last_row;
  logic                         walk_last_level;
  logic                         walk_drained;

  // row answer
  min_t        [         D-1:0] answer_data;
  logic                         answer_ack;
  logic        [         D-1:0] answer_near;

  // scan and candidate
  logic        [         D-1:0] scan_mask_q;
  logic        [         D-1:0] scan_rest;
  logic        [    D_BITS-1:0] scan_pick;
  logic                         pick_valid_q;
  logic        [    D_BITS-1:0] pick_index_q;
  logic        [BLOCK_BITS-1:0] pick_row_q;
  logic        [ TIME_BITS-1:0] pick_deadline_q;
  logic                         cand_valid_q;
  logic        [ TIME_BITS-1:0] cand_key_q;
  logic        [BLOCK_BITS-1:0] cand_node_q;

  // four earliest entries of the level, earliest first
  logic        [     PICKS-1:0] list_valid_q;
  logic        [ TIME_BITS-1:0] list_key_q        [PICKS];
  logic        [BLOCK_BITS-1:0] list_node_q       [PICKS];
  logic                         list_clear;

  // prefetch issue
  logic        [     PICKS-1:0] send_mask_q;
  logic        [BLOCK_BITS-1:0] send_node_q       [PICKS];
  logic                         send_load;
  logic        [     PICKS-1:0] send_mask;
  logic        [ PICK_BITS-1:0] send_pick;
  logic                         prefetch_valid_q;
  logic        [BLOCK_BITS-1:0] prefetch_block_q;
  logic                         prefetch_done;

  assign walk_last_row   = walk_row_index_q == PICK_BITS'(PICKS - 1)
                           || !walk_rows_valid_q[walk_row_index_q + 1'b1];
  assign walk_last_level = walk_level_q == LEVEL_BITS'(ONCHIP - 1);
  assign walk_drained = !pick_valid_q && !cand_valid_q;
  assign answer_data = level_root_rd_data[walk_level_q];
  assign answer_ack = level_root_rd_valid[walk_level_q];
  assign prefetch_done = prefetch_valid_q && lcache_root_prefetch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q      <= WALK_START;
      walk_now_q        <= '0;
      walk_level_q      <= '0;
      walk_rows_valid_q <= '0;
      walk_row_index_q  <= '0;
      walk_row_q        <= '0;
      walk_wait_q       <= '0;
      walk_resume_q     <= 1'b0;
      scan_mask_q       <= '0;
      send_mask_q       <= '0;
      for (int i = 0; i < PICKS; i++) begin
        walk_rows_q[i] <= '0;
      end
    end else begin
      unique case (walk_state_q)

        // level 1 has the one row 0
        WALK_START: begin
          walk_now_q        <= now;
          walk_level_q      <= '0;
          walk_rows_valid_q <= PICKS'(1);
          walk_rows_q[0]    <= '0;
          walk_row_index_q  <= '0;
          if (!walk_hold) begin
            walk_state_q <= WALK_REQUEST;
          end
        end

        WALK_REQUEST: begin
          if (!walk_hold) begin
            walk_row_q   <= walk_rows_q[walk_row_index_q];
            walk_wait_q  <= '0;
            walk_state_q <= WALK_WAIT;
          end
        end

        WALK_WAIT: begin
          walk_wait_q <= walk_wait_q + 1'b1;
          if (walk_wait_q == 2'(ACK_WAIT - 1)) begin
            walk_state_q <= WALK_ANSWER;
          end
        end

        // a read the level did not serve is asked again
        // a row read again after a group keeps out the entries taken before
        WALK_ANSWER: begin
          if (answer_ack) begin
            scan_mask_q   <= walk_resume_q ? answer_near & scan_mask_q : answer_near;
            walk_resume_q <= 1'b0;
            walk_state_q  <= WALK_SCAN;
          end else begin
            walk_state_q <= WALK_REQUEST;
          end
        end

        WALK_SCAN: begin
          scan_mask_q <= scan_rest;
          if (scan_rest == '0) begin
            walk_state_q <= WALK_PICKS;
          end
        end

        WALK_PICKS: begin
          if (!walk_last_row) begin
            walk_row_index_q <= walk_row_index_q + 1'b1;
            walk_state_q     <= WALK_REQUEST;
          end else if (walk_drained) begin
            walk_row_index_q  <= '0;
            walk_rows_valid_q <= list_valid_q;
            for (int i = 0; i < PICKS; i++) begin
              walk_rows_q[i] <= list_node_q[i];
            end
            if (list_valid_q == '0) begin
              walk_state_q <= WALK_START;
            end else if (walk_last_level) begin
              walk_state_q <= WALK_FILTER;
            end else begin
              walk_level_q <= walk_level_q + 1'b1;
              walk_state_q <= WALK_REQUEST;
            end
          end
        end

        // the list is handed to the issue, and the next walk starts at once
        WALK_FILTER: begin
          send_mask_q  <= send_mask;
          walk_state_q <= WALK_START;
        end

        // The eighth encoding is never entered, so coverage leaves the
        // default out. It sends the walk back to its start.
        /* verilator coverage_off */
        default: walk_state_q <= WALK_START;
        /* verilator coverage_on */
      endcase

      if (send_load) begin
        send_mask_q[send_pick] <= 1'b0;
      end

      // A group takes the levels at once, because the scan reads the level's
      // answer register. The walk reads its row again after the group and
      // goes on from the entries not yet scanned. A resumed row whose answer
      // arrives as the next group starts stays resumed, because its mask
      // still holds only the entries not yet scanned.
      if (walk_hold && (walk_state_q == WALK_WAIT || walk_state_q == WALK_ANSWER)) begin
        walk_state_q  <= WALK_REQUEST;
        walk_resume_q <= walk_resume_q;
      end else if (walk_hold && walk_state_q == WALK_SCAN) begin
        walk_state_q  <= WALK_REQUEST;
        walk_resume_q <= 1'b1;
      end
    end
  end

  // The horizon follows now, so a walk that crosses a tick reads its later
  // rows against the new tick.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_horizon_q <= '0;
    end else begin
      walk_horizon_q <= now + TIME_BITS'(horizon_bound_q);
    end
  end

  // --------------------------------------------------------------------------
  // Row reads
  // --------------------------------------------------------------------------

  logic [LEVELS-2:0] rd_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= '0;
      if (walk_state_q == WALK_REQUEST && !walk_hold) begin
        rd_valid_q[walk_level_q] <= 1'b1;
      end
    end
  end

  for (genvar l = 0; l < ONCHIP; l++) begin : g_rd
    assign root_level_rd_valid[l] = rd_valid_q[l];
    assign root_level_rd_row[l]   = walk_row_q;
  end

  // The answer stays in the level's register until the next served read, so
  // the scan below reads its entries from there.
  // Every level's answer is compared with the horizon and the level is
  // picked after the compare, to keep the level mux out of the path. The
  // sign of deadline minus horizon is formed from a compare of the low bits,
  // because synthesis builds the subtract as a ripple chain.
  logic [ONCHIP-1:0][D-1:0] level_near;

  for (genvar l = 0; l < ONCHIP; l++) begin : g_level_near
    for (genvar i = 0; i < D; i++) begin : g_near
      logic [TIME_BITS-1:0] deadline;
      logic                 low_below;

      assign deadline = level_root_rd_data[l][i].deadline;
      assign low_below = below_bytewise(
          {1'b0, deadline[TIME_BITS-2:0]}, {1'b0, walk_horizon_q[TIME_BITS-2:0]}
      );
      assign level_near[l][i]  = level_root_rd_data[l][i].valid
          && (deadline == walk_horizon_q
              || (deadline[TIME_BITS-1] ^ walk_horizon_q[TIME_BITS-1] ^ low_below));
    end
  end

  assign answer_near = level_near[walk_level_q];

  // --------------------------------------------------------------------------
  // Scan and insert
  // --------------------------------------------------------------------------

  utm_first_set #(
      .WIDTH(D)
  ) u_scan (
      .bits (scan_mask_q),
      .index(scan_pick)
  );

  always_comb begin
    scan_rest = scan_mask_q;
    scan_rest[scan_pick] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      cand_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= walk_state_q == WALK_SCAN && scan_mask_q != '0;
      cand_valid_q <= pick_valid_q;
    end
  end

  // The entry is taken in the scan cycle so that the subtract of now starts
  // from a register. The answer does not change before the next request.
  always_ff @(posedge clk) begin
    if (walk_state_q == WALK_SCAN) begin
      pick_index_q    <= scan_pick;
      pick_row_q      <= walk_row_q;
      pick_deadline_q <= answer_data[scan_pick].deadline;
    end
  end

  // subtract of now
  always_ff @(posedge clk) begin
    if (pick_valid_q) begin
      cand_key_q  <= key_of(pick_deadline_q, walk_now_q);
      cand_node_q <= BLOCK_BITS'({pick_row_q, pick_index_q});
    end
  end

  // Insert behind every entry with an equal or earlier key
  logic [PICKS-1:0] cand_before;
  logic [PICKS-1:0] cand_place;

  for (genvar j = 0; j < PICKS; j++) begin : g_before
    assign cand_before[j] = !list_valid_q[j] || key_before(cand_key_q, list_key_q[j]);
  end

  always_comb begin
    cand_place = '0;
    for (int j = PICKS - 1; j >= 0; j--) begin
      if (cand_before[j]) begin
        cand_place    = '0;
        cand_place[j] = 1'b1;
      end
    end
  end

  // the list of the last level is kept for the filter and issue
  assign list_clear = walk_state_q == WALK_START
                      || (walk_state_q == WALK_PICKS && walk_last_row && walk_drained
                          && !walk_last_level);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q <= '0;
    end else if (list_clear) begin
      list_valid_q <= '0;
    end else if (cand_valid_q && cand_before != '0) begin
      list_valid_q <= {list_valid_q[PICKS-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid_q) begin
      for (int j = 0; j < PICKS; j++) begin
        if (cand_place[j]) begin
          list_key_q[j]  <= cand_key_q;
          list_node_q[j] <= cand_node_q;
        end else if (j > 0 && cand_before[j-1]) begin
          list_key_q[j]  <= list_key_q[j-1];
          list_node_q[j] <= list_node_q[j-1];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Filter and issue
  // --------------------------------------------------------------------------

  // The last level may still show a block at the deadline just popped, until
  // the EXPIRE's update passes it. Such an entry is dropped, because a new
  // timer of the block always lies later. Only the last WIN_EXPIRE pops are
  // remembered, so a block whose EXPIRE still waits for an MSHR behind more
  // pops can be prefetched, which merges into the EXPIRE's MSHR. A block sent
  // lately is not sent again until RESEND_CYCLES have passed or a pop has
  // been raised.
  localparam int unsigned POPPED = WIN_EXPIRE;
  localparam int unsigned SENT = 4;
  localparam int unsigned SENT_BITS = $clog2(SENT);
  localparam int unsigned RESEND_CYCLES = 255;
  localparam int unsigned AGE_BITS = $clog2(RESEND_CYCLES + 1);

  logic [    POPPED-1:0] popped_valid_q;
  logic [BLOCK_BITS-1:0] popped_block_q   [POPPED];
  logic [ TIME_BITS-1:0] popped_deadline_q[POPPED];
  logic [ TIME_BITS-1:0] popped_key_q     [POPPED];

  logic [  AGE_BITS-1:0] sent_age_q       [  SENT];
  logic [BLOCK_BITS-1:0] sent_block_q     [  SENT];
  logic [ SENT_BITS-1:0] sent_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_valid_q <= '0;
    end else if (pop_raise) begin
      popped_valid_q <= {popped_valid_q[POPPED-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (pop_raise) begin
      popped_block_q[0]    <= raise_block;
      popped_deadline_q[0] <= raise_deadline;
      for (int k = 1; k < POPPED; k++) begin
        popped_block_q[k]    <= popped_block_q[k-1];
        popped_deadline_q[k] <= popped_deadline_q[k-1];
      end
    end
  end

  // Deadline minus now by bytes, each byte formed for both borrows and
  // picked by a borrow from byte compares. Synthesis builds the plain
  // subtract as a ripple chain, which is too slow behind the wide fanout of
  // walk_now_q.
  function automatic logic [TIME_BITS-1:0] key_of_bytewise(logic [TIME_BITS-1:0] deadline,
                                                           logic [TIME_BITS-1:0] base);
    logic [TIME_BITS-1:0] key;
    logic [          7:0] diff;
    logic                 borrow;

    borrow = 1'b0;
    for (int c = 0; c < TIME_BITS / 8; c++) begin
      diff        = deadline[8*c+:8] - base[8*c+:8];
      key[8*c+:8] = borrow ? diff - 8'd1 : diff;
      borrow      = deadline[8*c+:8] < base[8*c+:8] || (deadline[8*c+:8] == base[8*c+:8] && borrow);
    end
    return key;
  endfunction

  // subtract of now
  always_ff @(posedge clk) begin
    for (int k = 0; k < POPPED; k++) begin
      popped_key_q[k] <= key_of_bytewise(popped_deadline_q[k], walk_now_q);
    end
  end

  logic [PICKS-1:0] list_popped;
  logic [PICKS-1:0] list_sent;

  always_comb begin
    list_popped = '0;
    list_sent   = '0;
    for (int j = 0; j < PICKS; j++) begin
      for (int k = 0; k < POPPED; k++) begin
        if (popped_valid_q[k] && popped_block_q[k] == list_node_q[j] && !key_before(
                popped_key_q[k], list_key_q[j]
            )) begin
          list_popped[j] = 1'b1;
        end
      end
      for (int k = 0; k < SENT; k++) begin
        if (sent_age_q[k] != '0 && sent_block_q[k] == list_node_q[j]) begin
          list_sent[j] = 1'b1;
        end
      end
      if (prefetch_valid_q && prefetch_block_q == list_node_q[j]) begin
        list_sent[j] = 1'b1;
      end
    end
  end

  assign send_mask = list_valid_q & ~list_popped & ~list_sent;

  utm_first_set #(
      .WIDTH(PICKS)
  ) u_send (
      .bits (send_mask_q),
      .index(send_pick)
  );

  // A request the leaf cache has not taken yet stays, and the blocks behind
  // it are replaced by those of the next walk.
  assign send_load = (!prefetch_valid_q || prefetch_done) && send_mask_q != '0
                     && walk_state_q != WALK_FILTER;

  always_ff @(posedge clk) begin
    if (walk_state_q == WALK_FILTER) begin
      for (int j = 0; j < PICKS; j++) begin
        send_node_q[j] <= list_node_q[j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_valid_q <= 1'b0;
    end else if (send_load) begin
      prefetch_valid_q <= 1'b1;
    end else if (prefetch_done) begin
      prefetch_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (send_load) begin
      prefetch_block_q <= send_node_q[send_pick];
    end
  end

  // Sent blocks age out, and every pop clears them all. The EXPIRE frees a
  // protected way, so a line that was installed without protection can be
  // protected by the next prefetch that hits it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_next_q <= '0;
      for (int k = 0; k < SENT; k++) begin
        sent_age_q[k]   <= '0;
        sent_block_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < SENT; k++) begin
        if (pop_raise) begin
          sent_age_q[k] <= '0;
        end else if (sent_age_q[k] != '0) begin
          sent_age_q[k] <= sent_age_q[k] - 1'b1;
        end
      end
      if (prefetch_done) begin
        sent_age_q[sent_next_q]   <= AGE_BITS'(RESEND_CYCLES);
        sent_block_q[sent_next_q] <= prefetch_block_q;
        sent_next_q               <= sent_next_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign root_lcache_prefetch_valid = prefetch_valid_q;
  assign root_lcache_prefetch_block = prefetch_block_q;
  assign root_lcache_prefetch_deadline = '0;

  // the answer is read through answer_near and the scan's pick only
  logic unused_answer;
  assign unused_answer = ^answer_data;

endmodule
