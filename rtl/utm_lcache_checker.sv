// ============================================================================
// utm_lcache_checker.sv
// Leaf cache assertions
// ============================================================================

module utm_lcache_checker
  import utm_pkg::*;
  import utm_lcache_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [TIME_BITS-1:0] now,

    // ports
    input logic                           order_lcache_op_valid,
    input logic                           lcache_order_op_ready,
    input leaf_op_t                       order_lcache_op,
    input logic                           lcache_order_result_valid,
    input leaf_result_t                   lcache_order_result,
    input logic                           lcache_level_upd_valid,
    input update_t                        lcache_level_upd,
    input logic                           lcache_evq_event_valid,
    input logic                           evq_lcache_event_ready,
    input event_t                         lcache_evq_event,
    input logic                           evq_lcache_room,
    input logic                           root_lcache_prefetch_valid,
    input logic                           lcache_root_prefetch_ready,
    input logic          [BLOCK_BITS-1:0] root_lcache_prefetch_block,
    input logic                           root_lcache_group_valid,
    input logic          [ TIME_BITS-1:0] root_lcache_group_deadline,
    input logic                           lcache_axim_ar_valid,
    input logic                           axim_lcache_ar_ready,
    input axi_addr_t                      lcache_axim_ar,
    input logic                           axim_lcache_r_valid,
    input axi_rbeat_t                     axim_lcache_r,
    input logic                           lcache_axim_aw_valid,
    input logic                           axim_lcache_aw_ready,
    input axi_addr_t                      lcache_axim_aw,
    input logic                           lcache_axim_w_valid,
    input logic                           axim_lcache_w_ready,
    input axi_wbeat_t                     lcache_axim_w,
    input logic                           axim_lcache_b_valid,
    input axi_bresp_t                     axim_lcache_b,
    input logic                           lcache_alloc_count_valid,
    input count_delta_t                   lcache_alloc_count,
    input logic                           lcache_alloc_line_valid,
    input line_notice_t                   lcache_alloc_line,
    input logic                           lcache_alloc_fence_valid,
    input fence_notice_t                  lcache_alloc_fence,
    input logic                           lcache_csr_err_valid,
    input err_report_t                    lcache_csr_err,

    // internals
    input logic                                           s0_valid,
    input logic                                           s0_is_install,
    input logic                                           s0_is_prefetch,
    input logic                                           s0_fenced,
    input logic                                           s0_exec,
    input leaf_op_t                                       s0_op,
    input logic        [   LINE_BITS-1:0]                 s0_victim_line,
    input logic                                           s3_valid,
    input logic        [  CACHE_WAYS-1:0]                 way_hit,
    input logic                                           tags_hit,
    input logic                                           mshr_match,
    input logic                                           mshr_free,
    input logic        [CACHE_BLOCKS-1:0][  PIN_BITS-1:0] line_pins,
    input logic        [CACHE_BLOCKS-1:0]                 line_protect,
    input logic        [CACHE_BLOCKS-1:0]                 line_valid,
    input logic        [CACHE_BLOCKS-1:0][BLOCK_BITS-1:0] line_block,
    input logic        [       MSHRS-1:0][           2:0] mshr_state,
    input logic        [       MSHRS-1:0][BLOCK_BITS-1:0] mshr_block,
    input logic        [       MSHRS-1:0][ BEAT_BITS-1:0] mshr_beats,
    input logic        [       MSHRS-1:0][ TIME_BITS-1:0] mshr_listed,
    input logic        [       MSHRS-1:0]                 hold_join,
    input logic        [       MSHRS-1:0]                 hold_give,
    input logic        [       MSHRS-1:0]                 hold_expire,
    input logic        [       MSHRS-1:0]                 give_mark,
    input logic                                           give_join,
    input int unsigned                                    mshr_shared_count,
    input logic        [EXPIRE_WAITS-1:0]                 expire_wait_valid,
    input logic        [EXPIRE_WAITS-1:0][BLOCK_BITS-1:0] expire_wait_block,
    input logic                                           mshr_open,
    input logic                                           mshr_wait_move,
    input logic        [   MSHR_BITS-1:0]                 mshr_free_index,
    input logic        [       MSHRS-1:0]                 mshr_expire_fill,
    input logic                                           ar_load,
    input logic        [       MSHRS-1:0]                 ar_pick,
    input logic                                           expire_wait_push,
    input logic                                           beat_pending,
    input logic        [   MSHR_BITS-1:0]                 beat_pending_index,
    input logic        [  WB_ENTRIES-1:0][           2:0] wb_state,
    input logic        [  WB_ENTRIES-1:0][BLOCK_BITS-1:0] wb_block,
    input logic                                           start_write,
    input logic                                           start_write_full,
    input logic                                           entry_check,
    input leaf_entry_t                                    entry,
    input logic                                           fill_read,
    input logic        [   MSHR_BITS-1:0]                 fill_index,
    input logic                                           reduce_valid,
    input logic                                           fence_bit,
    input logic                                           stage_clear,
    input logic                                           lost_take,
    input logic        [     WB_BITS-1:0]                 lost_index,
    input logic        [             3:0]                 start_credit,
    input logic        [             3:0]                 lost_queue_count,
    input logic                                           lost_push,
    input logic                                           lost_pop,
    input logic                                           events_load,
    input logic                                           wb_row_write,
    input logic                                           wb_lost_read,
    input logic        [           D-1:0]                 events_pending,
    input logic                                           s0_is_op,
    input op_result_e                                     s0_result,
    input logic                                           stage_install,
    input logic        [  BLOCK_BITS-1:0]                 stage_block,
    input logic        [    PIN_BITS-1:0]                 stage_parked,
    input logic                                           retry_record,
    input logic        [             3:0]                 retry_free,
    input logic                                           s3_expire,
    input logic                                           s3_reduce_valid,
    input logic                                           s3_force_upd
);

  localparam int unsigned RESULT_LATENCY = 5;
  localparam logic [2:0] MS_FREE = 3'd0;
  localparam logic [2:0] MS_ISSUE = 3'd2;
  localparam logic [2:0] WB_LOAD = 3'd1;
  localparam logic [2:0] MS_READ = 3'd3;
  localparam logic [2:0] MS_HELD = 3'd6;
  localparam logic [2:0] WB_RESP = 3'd4;
  localparam logic [2:0] WB_ERROR = 3'd5;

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
  // Handshakes
  // --------------------------------------------------------------------------

  a_ar_stable :
  assert property (
    lcache_axim_ar_valid && !axim_lcache_ar_ready
    |=> lcache_axim_ar_valid && $stable(
      lcache_axim_ar
  ))
  else $error("read address changed while waiting");

  a_aw_stable :
  assert property (
    lcache_axim_aw_valid && !axim_lcache_aw_ready
    |=> lcache_axim_aw_valid && $stable(
      lcache_axim_aw
  ))
  else $error("write address changed while waiting");

  a_w_stable :
  assert property (lcache_axim_w_valid && !axim_lcache_w_ready |=> lcache_axim_w_valid && $stable(
      lcache_axim_w
  ))
  else $error("write data changed while waiting");

  a_event_stable :
  assert property (
    lcache_evq_event_valid && !evq_lcache_event_ready
    |=> lcache_evq_event_valid && $stable(
      lcache_evq_event
  ))
  else $error("event changed while waiting");

  a_no_x :
  assert property (!$isunknown(
      {
        lcache_axim_ar_valid,
        lcache_axim_aw_valid,
        lcache_axim_w_valid,
        lcache_evq_event_valid,
        lcache_order_result_valid,
        lcache_level_upd_valid,
        lcache_order_op_ready,
        lcache_root_prefetch_ready
      }
  ))
  else $error("control output is unknown");

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------

  a_result_follows_op :
  assert property (
    order_lcache_op_valid && lcache_order_op_ready
    |-> ##RESULT_LATENCY lcache_order_result_valid
        && lcache_order_result.win == $past(
      order_lcache_op.win, RESULT_LATENCY
  ))
  else $error("an issued operation got no result in order");

  a_result_has_op :
  assert property (lcache_order_result_valid |-> $past(
      order_lcache_op_valid && lcache_order_op_ready, RESULT_LATENCY
  ))
  else $error("a result without an issued operation");

  a_expire_room :
  assert property (
    order_lcache_op_valid && lcache_order_op_ready && order_lcache_op.kind == OP_EXPIRE
    |-> evq_lcache_room
  )
  else $error("an EXPIRE was taken without event room");

  a_upd_known :
  assert property (lcache_level_upd_valid |-> !$isunknown(lcache_level_upd))
  else $error("update message is unknown");

  // --------------------------------------------------------------------------
  // Pipeline and lines
  // --------------------------------------------------------------------------

  a_cadence :
  assert property (!(s0_valid && s3_valid))
  else $error("s0 and s3 share a cycle, so the row port is contended");

  a_one_way :
  assert property (s0_valid |-> $onehot0(way_hit))
  else $error("a block is held in two ways");

  a_victim_free :
  assert property (
    s0_is_install |-> line_pins[s0_victim_line] == '0 && !line_protect[s0_victim_line]
  )
  else $error("an install evicts a pinned or protected line");

  a_prefetch_taken :
  assert property (s0_is_prefetch |-> tags_hit || mshr_match || mshr_free)
  else $error("an accepted prefetch found nothing to take it");

  // A prefetch taken in cycle t is in s0 at t + 1, and its miss register is
  // seen open at t + 2
  logic                       prefetch_taken;
  logic                       prefetch_resident;
  logic                       prefetch_filling;
  logic                       prefetch_opened;
  logic [1:0][BLOCK_BITS-1:0] prefetch_block_q;

  assign prefetch_taken = root_lcache_prefetch_valid && lcache_root_prefetch_ready;

  always_ff @(posedge clk) begin
    prefetch_block_q <= {prefetch_block_q[0], root_lcache_prefetch_block};
  end

  always_comb begin
    prefetch_resident = 1'b0;
    for (int line = 0; line < CACHE_BLOCKS; line++) begin
      if (line_valid[line] && line_block[line] == root_lcache_prefetch_block) begin
        prefetch_resident = 1'b1;
      end
    end
    prefetch_filling = 1'b0;
    prefetch_opened  = 1'b0;
    for (int index = 0; index < MSHRS; index++) begin
      if (mshr_state[index] != MS_FREE && mshr_block[index] == root_lcache_prefetch_block) begin
        prefetch_filling = 1'b1;
      end
      if (mshr_state[index] != MS_FREE && mshr_block[index] == prefetch_block_q[1]) begin
        prefetch_opened = 1'b1;
      end
    end
  end

  // A prefetch of a fenced block is dropped in s0
  logic prefetch_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_expected_q <= 1'b0;
    end else begin
      prefetch_expected_q <= prefetch_taken && !prefetch_resident && !prefetch_filling;
    end
  end

  a_prefetch_opens :
  assert property (prefetch_expected_q && !(s0_is_prefetch && s0_fenced) |=> prefetch_opened)
  else $error("a prefetch of a block neither resident nor being filled opened no miss register");

  // Only a fence clear ordered between a START's slot take and its write can
  // free the slot, and the START is then delivered as LOST
  c_start_freed :
  cover property (entry_check && entry.state != ENT_RESERVED);

  for (genvar set = 0; set < CACHE_SETS; set++) begin : g_set
    a_protect_limit :
    assert property ($countones(line_protect[set*CACHE_WAYS+:CACHE_WAYS]) <= PROTECT_MAX)
    else $error("more than two protected ways in a set");
  end

  // --------------------------------------------------------------------------
  // Miss registers and writeback buffer
  // --------------------------------------------------------------------------

  a_shared_limit :
  assert property (mshr_shared_count <= SHARED_MSHRS)
  else $error("commands hold more than their share of miss registers");

  // EXPIREs waiting for a register
  logic expire_waiting;
  logic wait_doubled;

  assign expire_waiting = |expire_wait_valid;

  always_comb begin
    wait_doubled = 1'b0;
    for (int index = 0; index < MSHRS; index++) begin
      for (int slot = 0; slot < EXPIRE_WAITS; slot++) begin
        if (expire_wait_valid[slot] && mshr_state[index] != MS_FREE
            && mshr_block[index] == expire_wait_block[slot]) begin
          wait_doubled = 1'b1;
        end
      end
    end
    for (int slot = 0; slot < EXPIRE_WAITS; slot++) begin
      for (int other = slot + 1; other < EXPIRE_WAITS; other++) begin
        if (expire_wait_valid[slot] && expire_wait_valid[other]
            && expire_wait_block[slot] == expire_wait_block[other]) begin
          wait_doubled = 1'b1;
        end
      end
    end
  end

  a_wait_first :
  assert property (expire_waiting |-> !mshr_open)
  else $error("a miss opened a register while an EXPIRE waited for one");

  a_wait_unique :
  assert property (!wait_doubled)
  else $error("a waiting EXPIRE's block has a second register or waiting entry");

  a_wait_push :
  assert property (expire_wait_push |-> s0_is_op && s0_op.kind == OP_EXPIRE && s0_result == RES_PARKED)
  else $error("a waiting entry made for other than a parked EXPIRE");

  c_expire_wait :
  cover property (expire_wait_push);

  c_expire_wait_merge :
  cover property (expire_waiting && s0_is_op && s0_result == RES_PARKED && s0_op.kind != OP_EXPIRE);

  // Held prefetch fills
  a_group_deadline_stable :
  assert property (root_lcache_group_valid && $past(
      root_lcache_group_valid
  ) |-> $stable(
      root_lcache_group_deadline
  ))
  else $error("the decided group changed its deadline while outstanding");

  for (genvar index = 0; index < MSHRS; index++) begin : g_hold
    logic decided;

    assign decided = root_lcache_group_valid && mshr_listed[index] == root_lcache_group_deadline;

    a_hold_end_once :
    assert property ($onehot0({hold_join[index], hold_give[index], hold_expire[index]}))
    else $error("a hold ended two ways at once");

    a_hold_end_known :
    assert property (mshr_state[index] == MS_HELD && !hold_join[index] && !hold_give[index]
                     && !hold_expire[index] |=> mshr_state[index] == MS_HELD)
    else $error("a hold ended by other than a join, a give-up or its epoch");

    a_decided_kept :
    assert property (hold_give[index] || give_mark[index] |-> !decided)
    else $error("a fill of the decided group gave up its register");

    c_hold_give :
    cover property (hold_give[index]);

    c_give_mark :
    cover property (give_mark[index]);
  end

  // A give-up met by a join in its cycle, which the join wins
  c_give_join :
  cover property (give_join);

  // Reads of one ID return in order, so an ID is not reused while out
  logic [MSHRS-1:0] read_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_out_q <= '0;
    end else begin
      for (int index = 0; index < MSHRS; index++) begin
        if (lcache_axim_ar_valid && axim_lcache_ar_ready
            && MSHR_BITS'(lcache_axim_ar.id) == MSHR_BITS'(index)) begin
          read_out_q[index] <= 1'b1;
        end else if (axim_lcache_r_valid && axim_lcache_r.last
                     && MSHR_BITS'(axim_lcache_r.id) == MSHR_BITS'(index)) begin
          read_out_q[index] <= 1'b0;
        end
      end
    end
  end

  a_read_id_free :
  assert property (lcache_axim_ar_valid && axim_lcache_ar_ready
                   |-> !read_out_q[MSHR_BITS'(lcache_axim_ar.id)])
  else $error("a read ID was reused while its read was out");

  // Read order. Each register is stamped at its open, and a read loaded
  // while another waits to issue is an EXPIRE fill if that one is, and was
  // opened before it if both are of one class.
  logic [31:0] open_count_q;
  logic [31:0] open_stamp_q      [MSHRS];
  logic        read_order_ok;
  logic        read_passed_older;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count_q <= '0;
      open_stamp_q <= '{default: '0};
    end else if (mshr_open || mshr_wait_move) begin
      open_count_q <= open_count_q + 1'b1;
      open_stamp_q[mshr_free_index] <= open_count_q;
    end
  end

  always_comb begin
    read_order_ok = $onehot(ar_pick);
    read_passed_older = 1'b0;
    for (int index = 0; index < MSHRS; index++) begin
      if (ar_pick[index] && mshr_state[index] != MS_ISSUE) begin
        read_order_ok = 1'b0;
      end
      for (int other = 0; other < MSHRS; other++) begin
        if (ar_pick[index] && other != index && mshr_state[other] == MS_ISSUE) begin
          if (mshr_expire_fill[other] && !mshr_expire_fill[index]) begin
            read_order_ok = 1'b0;
          end
          if (mshr_expire_fill[other] == mshr_expire_fill[index]
              && open_stamp_q[other] < open_stamp_q[index]) begin
            read_order_ok = 1'b0;
          end
          if (mshr_expire_fill[index] && !mshr_expire_fill[other]
              && open_stamp_q[other] < open_stamp_q[index]) begin
            read_passed_older = 1'b1;
          end
        end
      end
    end
  end

  a_read_order :
  assert property (ar_load |-> read_order_ok)
  else $error("a read was loaded ahead of an older miss or of an EXPIRE fill");

  c_read_expire_first :
  cover property (ar_load && read_passed_older);

  a_beat_expected :
  assert property (axim_lcache_r_valid |-> mshr_state[MSHR_BITS'(axim_lcache_r.id)] == MS_READ)
  else $error("read data for a miss register that is not reading");

  // The count lags the input by the registered beat of the same burst
  logic [BEAT_BITS-1:0] beats_seen;

  assign beats_seen = mshr_beats[MSHR_BITS'(axim_lcache_r.id)]
                      + BEAT_BITS'(beat_pending && beat_pending_index == MSHR_BITS'(axim_lcache_r.id));

  a_beat_last :
  assert property (
    axim_lcache_r_valid |-> axim_lcache_r.last == (beats_seen == BEAT_BITS'(BLOCK_BEATS - 1))
  )
  else $error("read burst length differs from the request");

  a_fill_row_quiet :
  assert property (!(fill_read && beat_pending && beat_pending_index == fill_index))
  else $error("a read beat wrote the fill row being installed");

  a_reduce_spacing :
  assert property (reduce_valid |=> !reduce_valid)
  else $error("two block minima in a row, so the stored minimum is read stale");

  // A fill is read only after the write response of every writeback of its
  // block, LOST START entries included (O4)
  logic ar_block_writing;

  always_comb begin
    ar_block_writing = 1'b0;
    for (int index = 0; index < WB_ENTRIES; index++) begin
      if (wb_state[index] inside {[WB_LOAD : WB_RESP]}
          && wb_block[index] == mshr_block[MSHR_BITS'(lcache_axim_ar.id)]) begin
        ar_block_writing = 1'b1;
      end
    end
  end

  a_fill_after_writes :
  assert property (lcache_axim_ar_valid |-> !ar_block_writing)
  else $error("a fill was read while a writeback of its block awaited its response");

  a_bresp_expected :
  assert property (axim_lcache_b_valid |-> wb_state[WB_BITS'(axim_lcache_b.id)] == WB_RESP)
  else $error("write response for an entry that sent nothing");

  // --------------------------------------------------------------------------
  // Fences and lost timers
  // --------------------------------------------------------------------------

  a_fence_reported :
  assert property (lcache_alloc_fence_valid && lcache_alloc_fence.fenced |-> lcache_csr_err_valid)
  else $error("a block was fenced without an error report");

  a_error_fences :
  assert property (
    lcache_csr_err_valid |-> lcache_alloc_fence_valid && lcache_alloc_fence.fenced
        && lcache_alloc_fence.free_count == '0
  )
  else $error("an error report without its fence notice");

  a_error_kind :
  assert property (
    lcache_csr_err_valid |-> lcache_csr_err.kind inside {ERR_FILL, ERR_WRITEBACK}
        && !lcache_csr_err.owner_known
  )
  else $error("leaf cache error report of a wrong kind or with an owner");

  a_fenced_done :
  assert property (
    lcache_order_result_valid && lcache_order_result.status == ST_FENCED
    |-> lcache_order_result.result == RES_DONE && lcache_order_result.freed == '0
  )
  else $error("a FENCED result that is not a completion, or that freed entries");

  a_fenced_untouched :
  assert property (s0_exec && fence_bit |-> s0_op.kind == OP_FENCE_CLEAR)
  else $error("an operation other than a fence clear executed on a fenced block");

  a_fenced_not_installed :
  assert property (s0_is_install && fence_bit |-> stage_clear)
  else $error("a fenced block was installed for anything but its fence clear");

  a_lost_take :
  assert property (lost_take |-> wb_state[lost_index] == WB_ERROR)
  else $error("LOST events taken from a writeback entry that did not fail");

  a_start_credit :
  assert property (start_credit <= 4'(LOST_DEPTH) && lost_queue_count <= 4'(LOST_DEPTH))
  else $error("lost START queue overrun");

  a_lost_queue_room :
  assert property (lost_push && !lost_pop |-> lost_queue_count < 4'(LOST_DEPTH))
  else $error("a lost START was pushed into a full queue");

  a_wb_port :
  assert property (!(wb_row_write && wb_lost_read))
  else $error("a victim row and a failed writeback's row share the buffer port");

  a_events_idle :
  assert property (events_load |-> events_pending == '0)
  else $error("a block of events was loaded over another");

  // --------------------------------------------------------------------------
  // Allocator notices
  // --------------------------------------------------------------------------

  // The allocator's change queue takes one change a cycle, so it holds at
  // most one while count and fence notices keep to one every other cycle.
  a_notice_single :
  assert property (!(lcache_alloc_count_valid && lcache_alloc_fence_valid))
  else $error("a count notice and a fence notice in one cycle");

  a_notice_rate :
  assert property (lcache_alloc_count_valid || lcache_alloc_fence_valid
                   |=> !lcache_alloc_count_valid && !lcache_alloc_fence_valid)
  else $error("count or fence notices in two cycles in a row");

  // The allocator takes a line that its notices show resident with FREE
  // entries as a block with FREE entries in its count tree. Every count
  // change therefore comes with the line's notice and its new count, and no
  // line holds a block that is fenced.
  logic [CACHE_BLOCKS-1:0]                 shown_valid_q;
  logic [CACHE_BLOCKS-1:0][BLOCK_BITS-1:0] shown_block_q;
  logic [CACHE_BLOCKS-1:0][      D_BITS:0] shown_count_q;
  logic [        D_BITS:0]                 count_after;
  logic                                    fence_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_valid_q <= '0;
    end else if (lcache_alloc_line_valid) begin
      shown_valid_q[lcache_alloc_line.line] <= lcache_alloc_line.resident;
    end
  end

  always_ff @(posedge clk) begin
    if (lcache_alloc_line_valid) begin
      shown_block_q[lcache_alloc_line.line] <= lcache_alloc_line.block;
      shown_count_q[lcache_alloc_line.line] <= lcache_alloc_line.free_count;
    end
  end

  always_comb begin
    count_after = lcache_alloc_count.dec
                  ? shown_count_q[lcache_alloc_line.line] - lcache_alloc_count.amount
                  : shown_count_q[lcache_alloc_line.line] + lcache_alloc_count.amount;
    fence_line = 1'b0;
    for (int line = 0; line < CACHE_BLOCKS; line++) begin
      if (line_valid[line] && line_block[line] == lcache_alloc_fence.block) fence_line = 1'b1;
    end
  end

  a_count_line :
  assert property (
    lcache_alloc_count_valid |-> lcache_alloc_line_valid && lcache_alloc_line.resident
        && lcache_alloc_line.block == lcache_alloc_count.block
  )
  else $error("a count notice without the notice of its line");

  a_count_shown :
  assert property (
    lcache_alloc_count_valid && shown_valid_q[lcache_alloc_line.line]
        && shown_block_q[lcache_alloc_line.line] == lcache_alloc_count.block
    |-> lcache_alloc_line.free_count == count_after
  )
  else $error("a line notice whose FREE count differs from the last one by more than its change");

  a_fence_no_line :
  assert property (lcache_alloc_fence_valid && lcache_alloc_fence.fenced |-> !fence_line)
  else $error("block fenced while a line holds it");

  // --------------------------------------------------------------------------
  // Retry records and hidden entries
  // --------------------------------------------------------------------------

  a_retry_record :
  assert property (retry_record |-> retry_free != '0)
  else $error("a retry found no free record, so a younger operation may overtake it");

  // Parked EXPIREs of each block, counted from the verdict that hides the
  // block until the replay that runs it. A replay that parks again is both,
  // and leaves the count as it was.
  logic [PIN_BITS-1:0] hidden_q[BLOCKS];
  logic                hide;
  logic                unhide;

  assign hide   = s0_is_op && s0_op.kind == OP_EXPIRE && s0_result == RES_PARKED;
  assign unhide = s0_is_op && s0_op.kind == OP_EXPIRE && s0_op.replay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hidden_q <= '{default: '0};
    end else if (hide && !unhide) begin
      hidden_q[s0_op.block] <= hidden_q[s0_op.block] + 1'b1;
    end else if (unhide && !hide) begin
      hidden_q[s0_op.block] <= hidden_q[s0_op.block] - 1'b1;
    end
  end

  a_unhide :
  assert property (unhide |-> hidden_q[s0_op.block] != '0)
  else $error("a replayed EXPIRE found no hide of its block");

  a_hidden_parked :
  assert property (stage_install |-> hidden_q[stage_block] <= stage_parked)
  else $error("a hidden block was filled with fewer operations parked than EXPIREs hidden");

  a_expire_upd :
  assert property (s3_expire |-> s3_reduce_valid && s3_force_upd)
  else $error("an executed EXPIRE sent no update of its block minimum");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_hide :
  cover property (hide);
  c_hide_two :
  cover property (hide && hidden_q[s0_op.block] != '0);

  c_fence :
  cover property (lcache_alloc_fence_valid && lcache_alloc_fence.fenced);
  c_unfence :
  cover property (lcache_alloc_fence_valid && !lcache_alloc_fence.fenced);
  c_fence_writeback :
  cover property (lcache_csr_err_valid && lcache_csr_err.kind == ERR_WRITEBACK);
  c_lost_start :
  cover property (lost_push);
  c_lost_start_write :
  cover property (start_write);
  c_lost_start_write_full :
  cover property (start_write_full);

  c_exec :
  cover property (s0_exec);
  c_install :
  cover property (s0_is_install);
  c_prefetch :
  cover property (s0_is_prefetch);
  c_prefetch_open :
  cover property (prefetch_taken && !prefetch_resident && !prefetch_filling);
  c_event_stall :
  cover property (lcache_evq_event_valid && !evq_lcache_event_ready);
  c_read_error :
  cover property (axim_lcache_r_valid && axim_lcache_r.resp != RESP_OKAY);
  c_write_error :
  cover property (axim_lcache_b_valid && axim_lcache_b.resp != RESP_OKAY);

  // Fields read only by other checks
  logic unused_ports;

  assign unused_ports = ^{lcache_evq_event, s0_op, axim_lcache_r.data, lcache_axim_ar.addr, now,
                          order_lcache_op, lcache_order_result, entry, lcache_csr_err.addr};

endmodule

bind utm_lcache utm_lcache_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .now(now),
    .order_lcache_op_valid(order_lcache_op_valid),
    .lcache_order_op_ready(lcache_order_op_ready),
    .order_lcache_op(order_lcache_op),
    .lcache_order_result_valid(lcache_order_result_valid),
    .lcache_order_result(lcache_order_result),
    .lcache_level_upd_valid(lcache_level_upd_valid),
    .lcache_level_upd(lcache_level_upd),
    .lcache_evq_event_valid(lcache_evq_event_valid),
    .evq_lcache_event_ready(evq_lcache_event_ready),
    .lcache_evq_event(lcache_evq_event),
    .evq_lcache_room(evq_lcache_room),
    .root_lcache_prefetch_valid(root_lcache_prefetch_valid),
    .lcache_root_prefetch_ready(lcache_root_prefetch_ready),
    .root_lcache_prefetch_block(root_lcache_prefetch_block),
    .root_lcache_group_valid(root_lcache_group_valid),
    .root_lcache_group_deadline(root_lcache_group_deadline),
    .lcache_axim_ar_valid(lcache_axim_ar_valid),
    .axim_lcache_ar_ready(axim_lcache_ar_ready),
    .lcache_axim_ar(lcache_axim_ar),
    .axim_lcache_r_valid(axim_lcache_r_valid),
    .axim_lcache_r(axim_lcache_r),
    .lcache_axim_aw_valid(lcache_axim_aw_valid),
    .axim_lcache_aw_ready(axim_lcache_aw_ready),
    .lcache_axim_aw(lcache_axim_aw),
    .lcache_axim_w_valid(lcache_axim_w_valid),
    .axim_lcache_w_ready(axim_lcache_w_ready),
    .lcache_axim_w(lcache_axim_w),
    .axim_lcache_b_valid(axim_lcache_b_valid),
    .axim_lcache_b(axim_lcache_b),
    .lcache_alloc_count_valid(lcache_alloc_count_valid),
    .lcache_alloc_count(lcache_alloc_count),
    .lcache_alloc_line_valid(lcache_alloc_line_valid),
    .lcache_alloc_line(lcache_alloc_line),
    .lcache_alloc_fence_valid(lcache_alloc_fence_valid),
    .lcache_alloc_fence(lcache_alloc_fence),
    .lcache_csr_err_valid(lcache_csr_err_valid),
    .lcache_csr_err(lcache_csr_err),
    .s0_valid(s0_valid_q),
    .s0_is_install(s0_is_install),
    .s0_is_prefetch(s0_is_prefetch),
    .s0_fenced(s0_fenced),
    .s0_exec(s0_exec),
    .s0_op(s0_op_q),
    .s0_victim_line(s0_victim_line_q),
    .s3_valid(u_exec.s3_valid_q),
    .way_hit(u_tags.s0_way_hit),
    .tags_hit(tags_s0_hit),
    .mshr_match(mshr_s0_match),
    .mshr_free(mshr_free_valid),
    .line_pins(u_tags.line_pins_q),
    .line_protect(u_tags.line_protect_q),
    .line_valid(u_tags.line_valid_q),
    .line_block(u_tags.line_block_q),
    .mshr_state(u_mshr.state_q),
    .mshr_listed(u_mshr.listed_q),
    .hold_join(u_mshr.hold_join),
    .hold_give(u_mshr.hold_give),
    .hold_expire(u_mshr.hold_expire),
    .give_mark(u_mshr.give_mark),
    .give_join(u_mshr.give_join),
    .mshr_block(u_mshr.block_q),
    .mshr_beats(u_mshr.beats_q),
    .mshr_shared_count(u_mshr.shared_count),
    .expire_wait_valid(u_mshr.wait_valid_q),
    .expire_wait_block(u_mshr.wait_block_q),
    .mshr_open(s0_open_op || s0_open_prefetch),
    .mshr_wait_move(u_mshr.wait_move),
    .mshr_free_index(u_mshr.free_index),
    .mshr_expire_fill(u_mshr.expire_fill_q),
    .ar_load(u_mshr.ar_load),
    .ar_pick(u_mshr.ar_pick),
    .expire_wait_push(s0_expire_wait),
    .beat_pending(u_mshr.beat_valid_q),
    .beat_pending_index(u_mshr.beat_index_q),
    .wb_state(u_wb.state_q),
    .wb_block(u_wb.block_q),
    .start_write(s0_item.start_write && s0_valid_q),
    .start_write_full(s0_lost_full),
    .entry_check(u_exec.s1_valid_q && u_exec.s1_q.exec && u_exec.s1_q.op.kind == utm_pkg::OP_START),
    .entry(u_exec.entry_s1),
    .fill_read(exec_fill_read),
    .fill_index(exec_fill_index),
    .reduce_valid(reduce_valid),
    .fence_bit(fence_s0_bit),
    .stage_clear(mshr_stage_clear),
    .lost_take(lost_go),
    .lost_index(wb_lost_index),
    .start_credit(4'(start_credit_q)),
    .lost_queue_count(4'(u_events.queue_count_q)),
    .lost_push(exec_single_push),
    .lost_pop(events_single_pop),
    .events_load(exec_event_load),
    .wb_row_write(exec_wb_write),
    .wb_lost_read(exec_lost_read),
    .events_pending(u_events.pending_q),
    .s0_is_op(s0_is_op),
    .s0_result(s0_result),
    .stage_install(side_go && mshr_stage_valid),
    .stage_block(mshr_stage_block),
    .stage_parked(mshr_stage_parked),
    .retry_record(u_retry.s0_retry),
    .retry_free(4'(u_retry.free)),
    .s3_expire(u_exec.s3_expire),
    .s3_reduce_valid(u_exec.reduce_valid),
    .s3_force_upd(u_exec.reduce_side.force_upd)
);
