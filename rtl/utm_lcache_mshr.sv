// ============================================================================
// utm_lcache_mshr.sv
// Miss registers, fill buffers and read requests
// ============================================================================

module utm_lcache_mshr
  import utm_pkg::*;
  import utm_lcache_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [ADDR_BITS-1:0] leaf_base,
    input logic [TIME_BITS-1:0] now,

    // --------------------------------------------------------------------------
    // Lookup and changes in s0
    // --------------------------------------------------------------------------

    input  logic [BLOCK_BITS-1:0] s0_block,
    output logic                  s0_match,
    output logic                  free_valid,
    output logic                  shared_full,
    output logic                  expire_waiting,
    output logic                  expire_wait_room,

    input logic                  s0_open,
    input logic                  s0_open_shared,
    input logic                  s0_open_parked,
    input logic                  s0_open_prefetch,
    input logic                  s0_open_clear,
    input logic [WB_ENTRIES-1:0] s0_open_wait,
    input logic                  s0_expire_wait,
    input logic                  s0_merge,
    input logic                  s0_expire,
    input logic                  s0_prefetch_mark,
    input logic [ TIME_BITS-1:0] s0_listed_deadline,
    input logic                  s0_command_wait,
    input logic                  s0_install,
    input logic                  epoch_end,
    input logic                  group_valid,
    input logic [ TIME_BITS-1:0] group_deadline,

    // --------------------------------------------------------------------------
    // Writeback release (O4)
    // --------------------------------------------------------------------------

    input logic               wb_release_valid,
    input logic [WB_BITS-1:0] wb_release_index,
    input logic               wb_release_error,

    // --------------------------------------------------------------------------
    // Next fill to install, and its row read in s1
    // --------------------------------------------------------------------------

    output logic                  stage_valid,
    output logic [ MSHR_BITS-1:0] stage_index,
    output logic [BLOCK_BITS-1:0] stage_block,
    output logic [  PIN_BITS-1:0] stage_parked,
    output logic                  stage_prefetch,
    output logic                  stage_error,
    output logic                  stage_drop,
    output logic                  stage_clear,
    output logic                  stage_spare,
    input  logic                  s1_fill_read,
    input  logic [ MSHR_BITS-1:0] s1_fill_index,
    output logic [  ROW_BITS-1:0] s2_fill_row,

    // --------------------------------------------------------------------------
    // Error beats as they arrive
    // --------------------------------------------------------------------------

    output logic                  error_valid,
    output logic [BLOCK_BITS-1:0] error_block,

    // --------------------------------------------------------------------------
    // Memory reads
    // --------------------------------------------------------------------------

    output logic       lcache_axim_ar_valid,
    input  logic       axim_lcache_ar_ready,
    output axi_addr_t  lcache_axim_ar,
    input  logic       axim_lcache_r_valid,
    input  axi_rbeat_t axim_lcache_r
);

  typedef enum logic [2:0] {
    MS_FREE   = 3'd0,
    MS_WAIT   = 3'd1,
    MS_ISSUE  = 3'd2,
    MS_READ   = 3'd3,
    MS_FILLED = 3'd4,
    MS_STAGED = 3'd5,
    MS_HELD   = 3'd6
  } mshr_state_e;

  // --------------------------------------------------------------------------
  // Table
  // --------------------------------------------------------------------------

  mshr_state_e [    MSHRS-1:0]                 state_q;
  logic        [    MSHRS-1:0][BLOCK_BITS-1:0] block_q;
  logic        [    MSHRS-1:0]                 shared_q;
  logic        [    MSHRS-1:0]                 prefetch_q;
  logic        [    MSHRS-1:0][  PIN_BITS-1:0] parked_q;
  logic        [    MSHRS-1:0][WB_ENTRIES-1:0] wait_q;
  logic        [    MSHRS-1:0][ BEAT_BITS-1:0] beats_q;
  logic        [    MSHRS-1:0]                 error_q;
  logic        [    MSHRS-1:0]                 drop_q;
  logic        [    MSHRS-1:0]                 clear_q;
  logic        [    MSHRS-1:0]                 expired_q;
  logic        [    MSHRS-1:0][  AGE_BITS-1:0] hold_age_q;
  logic        [    MSHRS-1:0][ TIME_BITS-1:0] listed_q;
  logic        [    MSHRS-1:0]                 given_q;
  logic        [    MSHRS-1:0]                 spare_q;
  logic        [    MSHRS-1:0]                 expire_fill_q;

  logic        [    MSHRS-1:0]                 busy;
  logic        [MSHR_BITS-1:0]                 s0_match_index;
  logic        [MSHR_BITS-1:0]                 free_index;
  logic        [    MSHRS-1:0]                 match;
  logic        [    MSHRS-1:0]                 issue;
  logic        [    MSHRS-1:0]                 filled;

  always_comb begin
    for (int index = 0; index < MSHRS; index++) begin
      busy[index]   = state_q[index] != MS_FREE;
      match[index]  = busy[index] && block_q[index] == s0_block;
      issue[index]  = state_q[index] == MS_ISSUE;
      filled[index] = state_q[index] == MS_FILLED;
    end
  end

  // --------------------------------------------------------------------------
  // Lookup
  // --------------------------------------------------------------------------

  int unsigned shared_count;

  always_comb begin
    shared_count = 0;
    for (int index = 0; index < MSHRS; index++) begin
      if (busy[index] && shared_q[index]) begin
        shared_count++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // EXPIREs waiting for a miss register
  // --------------------------------------------------------------------------

  // An EXPIRE that misses while no register is free, or while older ones
  // already wait, is parked here instead of being retried. A retried EXPIRE
  // could be held back indefinitely by older commands that the window keeps
  // reissuing, so the register it is owed must not depend on its reissue.
  // Operations of the block merge into the waiting entry as into a register.
  localparam int unsigned WAIT_BITS = $clog2(EXPIRE_WAITS);

  logic [EXPIRE_WAITS-1:0]                 wait_valid_q;
  logic [EXPIRE_WAITS-1:0][BLOCK_BITS-1:0] wait_block_q;
  logic [EXPIRE_WAITS-1:0][  PIN_BITS-1:0] wait_parked_q;
  logic [EXPIRE_WAITS-1:0][WB_ENTRIES-1:0] wait_mask_q;
  logic [EXPIRE_WAITS-1:0]                 wait_drop_q;

  logic [EXPIRE_WAITS-1:0]                 wait_match;
  logic [   WAIT_BITS-1:0]                 wait_push_index;
  logic [   WAIT_BITS-1:0]                 wait_move_index;
  logic                                    wait_move;
  logic [  WB_ENTRIES-1:0]                 wait_release;
  logic [  WB_ENTRIES-1:0]                 wait_move_mask;
  logic                                    wait_move_drop;
  logic [    PIN_BITS-1:0]                 wait_move_parked;

  always_comb begin
    for (int index = 0; index < EXPIRE_WAITS; index++) begin
      wait_match[index] = wait_valid_q[index] && wait_block_q[index] == s0_block;
    end
  end

  assign expire_waiting   = |wait_valid_q;
  assign expire_wait_room = !(&wait_valid_q);

  utm_first_set #(
      .WIDTH(EXPIRE_WAITS)
  ) u_wait_push (
      .bits (~wait_valid_q),
      .index(wait_push_index)
  );

  utm_first_set #(
      .WIDTH(EXPIRE_WAITS)
  ) u_wait_move (
      .bits (wait_valid_q),
      .index(wait_move_index)
  );

  // The lowest waiting entry takes the first register that is free. Nothing
  // else opens one while an entry waits, so the two never compete.
  assign wait_move = expire_waiting && free_valid;
  assign wait_release = wb_release_valid ? WB_ENTRIES'(1) << wb_release_index : '0;

  assign wait_move_mask = wait_mask_q[wait_move_index] & ~wait_release;
  assign wait_move_drop   = wait_drop_q[wait_move_index]
                            || (wb_release_error && |(wait_mask_q[wait_move_index] & wait_release));
  assign wait_move_parked = wait_parked_q[wait_move_index]
                            + PIN_BITS'(s0_merge && wait_match[wait_move_index]);

  // The next free entry takes the tag stage's block and mask in every cycle,
  // because the push decision comes late in the cycle. Only the valid bit
  // waits for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q  <= '0;
      wait_block_q  <= '0;
      wait_parked_q <= '0;
      wait_mask_q   <= '0;
      wait_drop_q   <= '0;
    end else begin
      for (int index = 0; index < EXPIRE_WAITS; index++) begin
        if (wait_valid_q[index]) begin
          wait_mask_q[index] <= wait_mask_q[index] & ~wait_release;
          if (wb_release_error && |(wait_mask_q[index] & wait_release)) begin
            wait_drop_q[index] <= 1'b1;
          end
          if (s0_merge && wait_match[index]) begin
            wait_parked_q[index] <= wait_parked_q[index] + 1'b1;
          end
        end else if (wait_push_index == WAIT_BITS'(index)) begin
          wait_block_q[index]  <= s0_block;
          wait_parked_q[index] <= PIN_BITS'(1);
          wait_mask_q[index]   <= s0_open_wait;
          wait_drop_q[index]   <= 1'b0;
        end
      end
      if (wait_move) begin
        wait_valid_q[wait_move_index] <= 1'b0;
      end
      if (s0_expire_wait) begin
        wait_valid_q[wait_push_index] <= 1'b1;
      end
    end
  end

  assign s0_match    = (|match) || (|wait_match);
  assign free_valid  = !(&busy);
  assign shared_full = shared_count >= SHARED_MSHRS;

  utm_first_set #(
      .WIDTH(MSHRS)
  ) u_match (
      .bits (match),
      .index(s0_match_index)
  );

  utm_first_set #(
      .WIDTH(MSHRS)
  ) u_free (
      .bits (~busy),
      .index(free_index)
  );

  // --------------------------------------------------------------------------
  // Read requests
  // --------------------------------------------------------------------------

  // EXPIRE fills go to the read port first, and within each class the miss
  // opened first goes first. A register that waited for a writeback (O4)
  // keeps the age of its open, and one that an EXPIRE joins becomes an
  // EXPIRE fill.
  //
  // Ages are a matrix of pair bits, one per two registers, so the pick is an
  // AND-OR over registered state with no compare and no priority chain. The
  // next free register is written youngest in every cycle, so the late open
  // decision never reaches the matrix. Free registers' bits mean nothing.
  localparam int unsigned PAIRS = MSHRS * (MSHRS - 1) / 2;

  function automatic int unsigned pair_index(int unsigned first, int unsigned second);
    int unsigned base;
    base = 0;
    for (int unsigned row = 0; row < first; row++) begin
      base += MSHRS - 1 - row;
    end
    return base + second - first - 1;
  endfunction

  logic [     PAIRS-1:0] before_q;
  logic [     MSHRS-1:0] issue_expire;
  logic [     MSHRS-1:0] ar_class;
  logic [     MSHRS-1:0] ar_pick;
  logic [ MSHR_BITS-1:0] ar_index;
  logic [BLOCK_BITS-1:0] ar_block;
  logic                  ar_load;

  // Opened before: bit (i, j) with i < j is set when i opened first
  function automatic logic opened_before(logic [PAIRS-1:0] ages, int unsigned first,
                                         int unsigned second);
    if (first < second) begin
      return ages[pair_index(first, second)];
    end
    return !ages[pair_index(second, first)];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      before_q <= '0;
    end else if (free_valid) begin
      for (int first = 0; first < MSHRS; first++) begin
        for (int second = first + 1; second < MSHRS; second++) begin
          if (free_index == MSHR_BITS'(second)) begin
            before_q[pair_index(first, second)] <= 1'b1;
          end else if (free_index == MSHR_BITS'(first)) begin
            before_q[pair_index(first, second)] <= 1'b0;
          end
        end
      end
    end
  end

  // Oldest of the class, as a one-hot pick
  always_comb begin
    issue_expire = issue & expire_fill_q;
    ar_class     = (|issue_expire) ? issue_expire : issue;
    ar_index     = '0;
    ar_block     = '0;
    for (int index = 0; index < MSHRS; index++) begin
      ar_pick[index] = ar_class[index];
      for (int other = 0; other < MSHRS; other++) begin
        if (other != index && ar_class[other] && opened_before(before_q, other, index)) begin
          ar_pick[index] = 1'b0;
        end
      end
      if (ar_pick[index]) begin
        ar_index |= MSHR_BITS'(index);
        ar_block |= block_q[index];
      end
    end
  end

  // The request register takes the pick whenever it is empty or handing
  // over, so the payload is stable while it waits for ready
  assign ar_load = (|issue) && (!lcache_axim_ar_valid || axim_lcache_ar_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lcache_axim_ar_valid <= 1'b0;
      lcache_axim_ar       <= '0;
    end else if (ar_load) begin
      lcache_axim_ar_valid <= 1'b1;
      lcache_axim_ar.id    <= AXI_ID_BITS'(ar_index);
      lcache_axim_ar.addr  <= block_addr(leaf_base, ar_block);
      lcache_axim_ar.len   <= BURST_LEN;
      lcache_axim_ar.size  <= BURST_SIZE;
    end else if (axim_lcache_ar_ready) begin
      lcache_axim_ar_valid <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  // The beat's ID is decoded before its register, so each miss register
  // updates from its own select bit. A binary index would fan out to every
  // entry's state and beat count behind a mux of the counts.
  logic                     beat_valid_q;
  logic [    MSHR_BITS-1:0] beat_index_q;
  logic [        MSHRS-1:0] beat_select_q;
  logic [AXI_DATA_BITS-1:0] beat_data_q;
  logic                     beat_error_q;
  logic                     beat_upper_q;
  logic [    FILL_BITS-1:0] beat_data;
  logic [        MSHRS-1:0] beat_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= axim_lcache_r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (axim_lcache_r_valid) begin
      beat_data_q   <= axim_lcache_r.data;
      beat_error_q  <= axim_lcache_r.resp inside {RESP_SLVERR, RESP_DECERR};
      beat_index_q  <= MSHR_BITS'(axim_lcache_r.id);
      beat_select_q <= MSHRS'(1) << MSHR_BITS'(axim_lcache_r.id);
      beat_upper_q  <= block_q[MSHR_BITS'(axim_lcache_r.id)][0];
    end
  end

  if (NARROW) begin : g_narrow_beat
    assign beat_data = beat_upper_q ? FILL_BITS'(beat_data_q >> FILL_BITS) : FILL_BITS'(beat_data_q);
  end else begin : g_full_beat
    logic unused_upper;
    assign beat_data    = beat_data_q;
    assign unused_upper = beat_upper_q;
  end

  // The beat count ends the burst, and the checker compares it with last
  logic unused_last;

  always_comb begin
    for (int index = 0; index < MSHRS; index++) begin
      beat_final[index] = beats_q[index] == BEAT_BITS'(BLOCK_BEATS - 1);
    end
  end

  assign unused_last = axim_lcache_r.last;

  // Only the first error beat of a burst is reported
  assign error_valid = beat_valid_q && beat_error_q && !error_q[beat_index_q];
  assign error_block = block_q[beat_index_q];

  // --------------------------------------------------------------------------
  // Next install
  // --------------------------------------------------------------------------

  // The lowest filled miss waits here for a victim way. A new one is chosen in
  // the cycle the previous one installs, so installs can follow every slot.
  logic                  stage_valid_q;
  logic [ MSHR_BITS-1:0] stage_index_q;
  logic [BLOCK_BITS-1:0] stage_block_q;
  logic                  stage_load;
  logic [ MSHR_BITS-1:0] stage_pick;

  utm_first_set #(
      .WIDTH(MSHRS)
  ) u_stage (
      .bits (filled),
      .index(stage_pick)
  );

  assign stage_load = (|filled) && (!stage_valid_q || s0_install);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_index_q <= '0;
      stage_block_q <= '0;
    end else begin
      if (stage_load) begin
        stage_valid_q <= 1'b1;
        stage_index_q <= stage_pick;
        stage_block_q <= block_q[stage_pick];
      end else if (s0_install) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  assign stage_valid = stage_valid_q;
  assign stage_index = stage_index_q;
  assign stage_block = stage_block_q;
  assign stage_parked = parked_q[stage_index_q];
  assign stage_prefetch = prefetch_q[stage_index_q];
  assign stage_error = error_q[stage_index_q];
  assign stage_clear = clear_q[stage_index_q];

  // A prefetch given up before its data arrived, a hold dropped by the epoch
  // rule and a hold given up are dropped for their own reasons only while
  // nothing has joined them. A join in s0 always lands a cycle ahead of the
  // install decision, so a joined fill installs and its EXPIRE is never
  // replayed into a second read.
  logic stage_unjoined;

  assign stage_unjoined = parked_q[stage_index_q] == '0;
  assign stage_drop = drop_q[stage_index_q] || (stage_unjoined && (expired_q[stage_index_q]
                      || (given_q[stage_index_q] && !spare_q[stage_index_q])));
  assign stage_spare = spare_q[stage_index_q] && stage_unjoined;

  // --------------------------------------------------------------------------
  // Held prefetch fills
  // --------------------------------------------------------------------------

  // A prefetch that nothing joined keeps its filled row in the miss register
  // instead of taking a way, until an operation of the block merges into it.
  // Any register may hold one. A hold ends exactly once: by a join, by a
  // give-up, or by the epoch rule once its listed deadline is an epoch past.
  logic [MSHRS-1:0] held;
  logic [MSHRS-1:0] hold_start;
  logic [MSHRS-1:0] hold_join;
  logic [MSHRS-1:0] hold_expire;
  logic [MSHRS-1:0] hold_give;
  logic [MSHRS-1:0] join_now;
  logic [MSHRS-1:0] mark_now;
  logic [MSHRS-1:0] read_final;
  logic [MSHRS-1:0] give_mark;
  logic [MSHRS-1:0] listed_write;

  always_comb begin
    for (int index = 0; index < MSHRS; index++) begin
      held[index] = state_q[index] == MS_HELD;
      join_now[index] = s0_merge && match[index] && s0_match_index == MSHR_BITS'(index);
      mark_now[index] = s0_prefetch_mark && match[index] && s0_match_index == MSHR_BITS'(index);
      read_final[index] = beat_valid_q && beat_select_q[index] && beat_final[index];
      listed_write[index] = (s0_open && s0_open_prefetch && free_index == MSHR_BITS'(index))
                            || mark_now[index];
    end
  end

  // Listed deadlines against now and against the decided group, a stage
  // ahead of every use. The due flag only ages holds for the epoch rule.
  //
  // The give-up key saturates one bit above the prefetch lead, because a full
  // key costs the pick two 32-bit compares a stage. The walk lists no
  // deadline further ahead than the lead and one tick, so listed deadlines
  // ahead of now keep their order. Deadlines already past all read as 0, and
  // their ties go to the lower index.
  localparam int unsigned RANK_BITS = LEAD_BITS + 1;

  logic [MSHRS-1:0][RANK_BITS-1:0] key_q;
  logic [MSHRS-1:0]                due_q;
  logic [MSHRS-1:0]                decided_q;
  logic [MSHRS-1:0]                fresh_q;
  logic                            group_valid_q;
  logic                            group_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_q         <= '0;
      due_q         <= '0;
      decided_q     <= '0;
      fresh_q       <= '0;
      group_valid_q <= 1'b0;
    end else begin
      for (int index = 0; index < MSHRS; index++) begin
        logic [TIME_BITS-1:0] key;
        key = key_of(listed_q[index], now);
        if (key[TIME_BITS-1]) begin
          key_q[index] <= '0;
        end else if (|key[TIME_BITS-2:RANK_BITS]) begin
          key_q[index] <= '1;
        end else begin
          key_q[index] <= key[RANK_BITS-1:0];
        end
        due_q[index]     <= key[TIME_BITS-1] || key <= TIME_BITS'(1);
        decided_q[index] <= group_valid && listed_q[index] == group_deadline;
      end
      fresh_q       <= listed_write;
      group_valid_q <= group_valid;
    end
  end

  // The root moves the group deadline only when a group starts, so the
  // registered match holds from the second cycle of a group. Nothing gives
  // up in the first.
  assign group_start = group_valid && !group_valid_q;

  // Candidates to give up: prefetches that nothing joined, not of the
  // decided group and not already given up
  logic [MSHRS-1:0] candidate;

  always_comb begin
    for (int index = 0; index < MSHRS; index++) begin
      candidate[index] = busy[index] && prefetch_q[index] && parked_q[index] == '0
                         && !given_q[index] && !decided_q[index] && !fresh_q[index]
                         && state_q[index] != MS_FILLED && state_q[index] != MS_STAGED
                         && !group_start;
    end
  end

  // Latest listed deadline first, lower index on a tie. The pick is made
  // over registered keys in two stages, so it can lag
  // the table by up to three cycles. A pick that is no longer a candidate
  // when it is used is skipped.
  typedef struct packed {
    logic                 valid;
    logic [RANK_BITS-1:0] key;
    logic [MSHR_BITS-1:0] index;
  } pick_t;

  function automatic pick_t later(pick_t low, pick_t high);
    if (!low.valid || (high.valid && low.key < high.key)) begin
      return high;
    end
    return low;
  endfunction

  pick_t [    MSHRS-1:0] pick_leaf;
  pick_t [  MSHRS/4-1:0] pick_mid;
  pick_t [  MSHRS/4-1:0] pick_mid_q;
  logic  [  MSHRS/4-1:0] pick_win;
  logic  [MSHR_BITS-1:0] pick_top_index;
  logic                  pick_valid_q;
  logic  [MSHR_BITS-1:0] pick_index_q;

  always_comb begin
    for (int index = 0; index < MSHRS; index++) begin
      pick_leaf[index] = '{valid: candidate[index], key: key_q[index], index: MSHR_BITS'(index)};
    end
    for (int index = 0; index < MSHRS / 4; index++) begin
      pick_mid[index] = later(
        later(
          pick_leaf[4*index], pick_leaf[4*index+1]
        ),
        later(
          pick_leaf[4*index+2], pick_leaf[4*index+3])
      );
    end
  end

  // The second stage compares every pair of the four at once, so no compare
  // waits on the mux of another. Each group's indices lie below the next
  // group's, so the lower group wins a tie.
  always_comb begin
    pick_win       = '0;
    pick_top_index = '0;
    for (int index = 0; index < MSHRS / 4; index++) begin
      pick_win[index] = pick_mid_q[index].valid;
      for (int other = 0; other < MSHRS / 4; other++) begin
        if (other < index) begin
          pick_win[index] &= !pick_mid_q[other].valid
                             || pick_mid_q[other].key < pick_mid_q[index].key;
        end else if (other > index) begin
          pick_win[index] &= !pick_mid_q[other].valid
                             || !(pick_mid_q[index].key < pick_mid_q[other].key);
        end
      end
      if (pick_win[index]) begin
        pick_top_index |= pick_mid_q[index].index;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_mid_q   <= '0;
      pick_valid_q <= 1'b0;
      pick_index_q <= '0;
    end else begin
      pick_mid_q   <= pick_mid;
      pick_valid_q <= |pick_win;
      pick_index_q <= pick_top_index;
    end
  end

  // One give-up for each waiting EXPIRE, and one for a command that found no
  // register while commands hold fewer than their share. Registers already
  // given up and not yet free count against both.
  localparam int unsigned GIVEN_BITS = $clog2(MSHRS + 1);

  logic [GIVEN_BITS-1:0] given_count;
  logic [GIVEN_BITS-1:0] wait_count;
  logic                  command_wait_q;
  logic                  give_need;
  logic                  give_need_q;
  logic                  give_ready;
  logic                  give_go;
  logic                  give_join;

  always_comb begin
    given_count = '0;
    for (int index = 0; index < MSHRS; index++) begin
      given_count = given_count + GIVEN_BITS'(given_q[index] && busy[index]);
    end
    wait_count = '0;
    for (int index = 0; index < EXPIRE_WAITS; index++) begin
      wait_count = wait_count + GIVEN_BITS'(wait_valid_q[index]);
    end
  end

  // The need is registered, which also moves each give-up to the cycle of
  // the next tag stage. A need met in this cycle is not carried over.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_wait_q <= 1'b0;
      give_need_q    <= 1'b0;
    end else begin
      command_wait_q <= s0_command_wait;
      give_need_q    <= give_need && !give_go;
    end
  end

  assign give_need = (expire_waiting && !free_valid && wait_count > given_count)
                     || (command_wait_q && !expire_waiting && !free_valid && given_count == '0);
  assign give_ready = give_need_q && !free_valid && pick_valid_q && candidate[pick_index_q];

  // A join in the cycle of the give-up wins, and the next candidate gives
  // up in a later cycle instead. A renewal by a prefetch is skipped alike.
  // The pick is matched against the tag stage ahead of the join and mark
  // decisions, which then gate it last.
  logic pick_match;

  assign pick_match = match[pick_index_q] && s0_match_index == pick_index_q;
  assign give_join = give_ready && pick_match && s0_merge;
  assign give_go = give_ready && !(pick_match && (s0_merge || s0_prefetch_mark));

  always_comb begin
    for (int index = 0; index < MSHRS; index++) begin
      hold_start[index] = read_final[index] && prefetch_q[index] && parked_q[index] == '0
                          && !error_q[index] && !beat_error_q && !given_q[index]
                          && !join_now[index];
      hold_join[index] = held[index] && parked_q[index] != '0;
      hold_give[index] = give_go && pick_index_q == MSHR_BITS'(index) && held[index];
      give_mark[index] = give_go && pick_index_q == MSHR_BITS'(index) && !held[index];
      hold_expire[index] = held[index] && due_q[index] && epoch_end
                           && hold_age_q[index] == AGE_GIVE && !join_now[index];
    end
  end

  // --------------------------------------------------------------------------
  // Fill buffers
  // --------------------------------------------------------------------------

  // One buffer per beat of a block, each with a row per miss register. Beats
  // take the write ports and installs read every buffer at once on the read
  // ports, so read data is never held back and an install reads its row in
  // one cycle. The row is read in the cycle after the install frees its miss
  // register, before any beat of a new miss can arrive.
  logic [BEAT_BITS-1:0] beat_number;

  always_comb begin
    beat_number = '0;
    for (int index = 0; index < MSHRS; index++) begin
      beat_number = beat_number | (beat_select_q[index] ? beats_q[index] : '0);
    end
  end

  for (genvar beat = 0; beat < BLOCK_BEATS; beat++) begin : g_fill_ram
    utm_ram_1r1w #(
        .WIDTH(FILL_BITS),
        .DEPTH(MSHRS)
    ) u_fill_ram (
        .clk    (clk),
        .rd_en  (s1_fill_read),
        .rd_addr(s1_fill_index),
        .rd_data(s2_fill_row[beat*FILL_BITS+:FILL_BITS]),
        .wr_en  (beat_valid_q && beat_number == BEAT_BITS'(beat)),
        .wr_addr(beat_index_q),
        .wr_data(beat_data)
    );
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  // Each transition is taken from one state only, so the late open and join
  // decisions select within their own state and not behind every other
  // write of the table.
  mshr_state_e [MSHRS-1:0] state_next;

  always_comb begin
    for (int index = 0; index < MSHRS; index++) begin
      state_next[index] = state_q[index];
      unique case (state_q[index])
        MS_FREE: begin
          if (wait_move && free_index == MSHR_BITS'(index)) begin
            state_next[index] = wait_move_drop ? MS_FILLED : MS_WAIT;
          end else if (s0_open && free_index == MSHR_BITS'(index)) begin
            state_next[index] = (s0_open_wait != '0) ? MS_WAIT : MS_ISSUE;
          end
        end
        // The read is issued a cycle after the last response, which keeps
        // the response off the compare of the whole wait mask
        MS_WAIT: begin
          if (wb_release_valid && wb_release_error && wait_q[index][wb_release_index]) begin
            state_next[index] = MS_FILLED;
          end else if (wait_q[index] == '0) begin
            state_next[index] = MS_ISSUE;
          end
        end
        MS_ISSUE: begin
          if (ar_load && ar_pick[index]) begin
            state_next[index] = MS_READ;
          end
        end
        MS_READ: begin
          if (read_final[index]) begin
            state_next[index] = hold_start[index] ? MS_HELD : MS_FILLED;
          end
        end
        MS_FILLED: begin
          if (stage_load && stage_pick == MSHR_BITS'(index)) begin
            state_next[index] = MS_STAGED;
          end
        end
        MS_STAGED: begin
          if (s0_install && stage_index_q == MSHR_BITS'(index)) begin
            state_next[index] = MS_FREE;
          end
        end
        MS_HELD: begin
          if (hold_join[index] || hold_expire[index] || hold_give[index]) begin
            state_next[index] = MS_FILLED;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '{default: MS_FREE};
    end else begin
      state_q <= state_next;
    end
  end

  // SLVERR or DECERR on any beat fences the block when the fill is staged. A
  // miss waits for every writeback of its block that was open when it opened,
  // because LOST STARTs can give a block several. The first that fails drops
  // the miss without a read, because that write fenced its block.
  //
  // A free register's fields mean nothing until it opens, so the next free
  // one takes the tag stage's fields in every cycle. Only its state waits
  // for the open decision, which is late in the cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q       <= '0;
      shared_q      <= '0;
      prefetch_q    <= '0;
      parked_q      <= '0;
      wait_q        <= '0;
      beats_q       <= '0;
      error_q       <= '0;
      drop_q        <= '0;
      clear_q       <= '0;
      expired_q     <= '0;
      hold_age_q    <= '0;
      listed_q      <= '0;
      given_q       <= '0;
      spare_q       <= '0;
      expire_fill_q <= '0;
    end else begin
      if (wait_move) begin
        block_q[free_index]       <= wait_block_q[wait_move_index];
        shared_q[free_index]      <= 1'b0;
        prefetch_q[free_index]    <= 1'b0;
        parked_q[free_index]      <= wait_move_parked;
        wait_q[free_index]        <= wait_move_mask;
        beats_q[free_index]       <= '0;
        error_q[free_index]       <= 1'b0;
        drop_q[free_index]        <= wait_move_drop;
        clear_q[free_index]       <= 1'b0;
        expired_q[free_index]     <= 1'b0;
        given_q[free_index]       <= 1'b0;
        spare_q[free_index]       <= 1'b0;
        expire_fill_q[free_index] <= 1'b1;
      end else if (free_valid) begin
        block_q[free_index]       <= s0_block;
        shared_q[free_index]      <= s0_open_shared;
        prefetch_q[free_index]    <= s0_open_prefetch;
        parked_q[free_index]      <= PIN_BITS'(s0_open_parked);
        wait_q[free_index]        <= s0_open_wait;
        beats_q[free_index]       <= '0;
        error_q[free_index]       <= 1'b0;
        drop_q[free_index]        <= 1'b0;
        clear_q[free_index]       <= s0_open_clear;
        expired_q[free_index]     <= 1'b0;
        given_q[free_index]       <= 1'b0;
        spare_q[free_index]       <= 1'b0;
        listed_q[free_index]      <= s0_listed_deadline;
        expire_fill_q[free_index] <= s0_expire;
      end
      if (s0_merge && |match) begin
        parked_q[s0_match_index] <= parked_q[s0_match_index] + 1'b1;
        if (s0_expire) begin
          expire_fill_q[s0_match_index] <= 1'b1;
        end
      end
      if (s0_prefetch_mark && |match) begin
        prefetch_q[s0_match_index] <= 1'b1;
        hold_age_q[s0_match_index] <= '0;
        listed_q[s0_match_index]   <= s0_listed_deadline;
      end
      for (int index = 0; index < MSHRS; index++) begin
        if (beat_valid_q && beat_select_q[index]) begin
          beats_q[index] <= beats_q[index] + 1'b1;
          if (beat_error_q) begin
            error_q[index] <= 1'b1;
          end
        end

        if (give_mark[index]) begin
          given_q[index] <= 1'b1;
        end

        // A hold given up installs without protection, or is dropped when
        // its set has no way for it
        if (hold_start[index]) begin
          hold_age_q[index] <= '0;
        end else if (hold_join[index] || hold_expire[index] || hold_give[index]) begin
          expired_q[index] <= hold_expire[index];
          if (hold_give[index]) begin
            prefetch_q[index] <= 1'b0;
            given_q[index]    <= 1'b1;
            spare_q[index]    <= 1'b1;
          end
        end else if (held[index] && due_q[index] && epoch_end) begin
          hold_age_q[index] <= hold_age_q[index] + 1'b1;
        end
      end
      if (wb_release_valid) begin
        for (int index = 0; index < MSHRS; index++) begin
          if (state_q[index] == MS_WAIT && wait_q[index][wb_release_index]) begin
            wait_q[index][wb_release_index] <= 1'b0;
            if (wb_release_error) begin
              drop_q[index] <= 1'b1;
            end
          end
        end
      end
    end
  end

endmodule
