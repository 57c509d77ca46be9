// ============================================================================
// utm_lcache.sv
// Leaf cache
// ============================================================================

module utm_lcache
  import utm_pkg::*;
  import utm_lcache_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [TIME_BITS-1:0] now,
    input  global_cfg_t                 cfg,
    output logic                        init_done,

    // --------------------------------------------------------------------------
    // Window
    // --------------------------------------------------------------------------

    input  logic         order_lcache_op_valid,
    output logic         lcache_order_op_ready,
    input  leaf_op_t     order_lcache_op,
    output logic         lcache_order_result_valid,
    output leaf_result_t lcache_order_result,
    output logic         lcache_order_fill_valid,
    output fill_notice_t lcache_order_fill,

    // --------------------------------------------------------------------------
    // Last level
    // --------------------------------------------------------------------------

    output logic    lcache_level_upd_valid,
    output update_t lcache_level_upd,

    // --------------------------------------------------------------------------
    // Allocator
    // --------------------------------------------------------------------------

    output logic          lcache_alloc_harvest_valid,
    output harvest_rsp_t  lcache_alloc_harvest,
    output logic          lcache_alloc_count_valid,
    output count_delta_t  lcache_alloc_count,
    output logic          lcache_alloc_line_valid,
    output line_notice_t  lcache_alloc_line,
    output logic          lcache_alloc_fence_valid,
    output fence_notice_t lcache_alloc_fence,

    // --------------------------------------------------------------------------
    // Error reports
    // --------------------------------------------------------------------------

    output logic        lcache_csr_err_valid,
    output err_report_t lcache_csr_err,

    // --------------------------------------------------------------------------
    // Events
    // --------------------------------------------------------------------------

    output logic   lcache_evq_event_valid,
    input  logic   evq_lcache_event_ready,
    output event_t lcache_evq_event,
    input  logic   evq_lcache_room,

    // --------------------------------------------------------------------------
    // Prefetch
    // --------------------------------------------------------------------------

    input  logic                  root_lcache_prefetch_valid,
    output logic                  lcache_root_prefetch_ready,
    input  logic [BLOCK_BITS-1:0] root_lcache_prefetch_block,
    input  logic [ TIME_BITS-1:0] root_lcache_prefetch_deadline,
    input  logic                  root_lcache_group_valid,
    input  logic [ TIME_BITS-1:0] root_lcache_group_deadline,

    // --------------------------------------------------------------------------
    // Fence clear entering the window, observed only
    // --------------------------------------------------------------------------

    input logic         csr_order_fence_valid,
    input logic         order_csr_fence_ready,
    input fence_clear_t csr_order_fence,

    // --------------------------------------------------------------------------
    // Memory master
    // --------------------------------------------------------------------------

    output logic       lcache_axim_ar_valid,
    input  logic       axim_lcache_ar_ready,
    output axi_addr_t  lcache_axim_ar,
    input  logic       axim_lcache_r_valid,
    input  axi_rbeat_t axim_lcache_r,
    output logic       lcache_axim_aw_valid,
    input  logic       axim_lcache_aw_ready,
    output axi_addr_t  lcache_axim_aw,
    output logic       lcache_axim_w_valid,
    input  logic       axim_lcache_w_ready,
    output axi_wbeat_t lcache_axim_w,
    input  logic       axim_lcache_b_valid,
    input  axi_bresp_t axim_lcache_b
);

  typedef enum logic [2:0] {
    S0_OP       = 3'd0,
    S0_PREFETCH = 3'd1,
    S0_INSTALL  = 3'd2,
    S0_DROP     = 3'd3,
    S0_LOST     = 3'd4
  } s0_kind_e;

  // --------------------------------------------------------------------------
  // Nets between parts
  // --------------------------------------------------------------------------

  // tags
  logic                                         tags_s0_hit;
  logic         [ LINE_BITS-1:0]                tags_s0_line;
  logic                                         tags_s0_pinned;
  logic         [         D-1:0]                tags_s0_dirty_mask;
  logic                                         tags_victim_found;
  logic         [ LINE_BITS-1:0]                tags_victim_line;
  logic                                         tags_victim_valid;
  logic         [BLOCK_BITS-1:0]                tags_victim_block;
  logic                                         tags_victim_dirty;
  logic                                         tags_victim_protect_room;
  logic                                         tags_epoch_end;

  // miss registers
  logic                                         mshr_s0_match;
  logic                                         mshr_free_valid;
  logic                                         mshr_shared_full;
  logic                                         mshr_expire_waiting;
  logic                                         mshr_expire_wait_room;
  logic                                         mshr_stage_valid;
  logic         [ MSHR_BITS-1:0]                mshr_stage_index;
  logic         [BLOCK_BITS-1:0]                mshr_stage_block;
  logic         [  PIN_BITS-1:0]                mshr_stage_parked;
  logic                                         mshr_stage_prefetch;
  logic                                         mshr_stage_error;
  logic                                         mshr_stage_drop;
  logic                                         mshr_stage_clear;
  logic                                         mshr_stage_spare;
  logic         [  ROW_BITS-1:0]                mshr_fill_row;

  // writeback
  logic         [WB_ENTRIES-1:0]                wb_s0_match_mask;
  logic                                         wb_s0_match_error;
  logic                                         wb_free_valid;
  logic         [   WB_BITS-1:0]                wb_free_index;
  logic                                         wb_release_valid;
  logic         [   WB_BITS-1:0]                wb_release_index;
  logic                                         wb_release_error;
  logic         [BLOCK_BITS-1:0]                wb_release_block;
  logic                                         mshr_error_valid;
  logic         [BLOCK_BITS-1:0]                mshr_error_block;
  logic                                         wb_lost_valid;
  logic         [   WB_BITS-1:0]                wb_lost_index;
  logic         [BLOCK_BITS-1:0]                wb_lost_block;
  logic         [  ROW_BITS-1:0]                wb_lost_row;

  // fences
  logic                                         fence_init_done;
  logic                                         fence_op_read;
  logic                                         fence_s0_bit;

  // operation stages
  logic                                         exec_fill_read;
  logic         [ MSHR_BITS-1:0]                exec_fill_index;
  logic                                         exec_wb_write;
  logic         [   WB_BITS-1:0]                exec_wb_write_index;
  logic         [  ROW_BITS-1:0]                exec_wb_write_row;
  logic                                         exec_lost_read;
  logic         [   WB_BITS-1:0]                exec_lost_index;
  logic         [           1:0]                exec_busy_valid;
  logic         [           1:0][LINE_BITS-1:0] exec_busy_line;
  logic                                         exec_events_none;
  logic                                         exec_start_leave;
  logic                                         exec_single_push;
  lost_start_t                                  exec_single;
  logic                                         events_single_pop;
  logic                                         exec_dirty_valid;
  logic         [ LINE_BITS-1:0]                exec_dirty_line;
  logic         [         D-1:0]                exec_dirty_set;
  logic                                         exec_reduce_valid;
  logic         [         D-1:0]                exec_reduce_armed;
  logic         [         D-1:0][TIME_BITS-1:0] exec_reduce_deadline;
  reduce_side_t                                 exec_reduce_side;
  logic                                         exec_event_load;
  logic         [         D-1:0]                exec_event_mask;
  leaf_entry_t  [         D-1:0]                exec_event_row;
  logic         [BLOCK_BITS-1:0]                exec_event_block;
  logic                                         exec_event_lost;

  // reduction and events
  logic                                         reduce_valid;
  min_t                                         reduce_min;
  reduce_side_t                                 reduce_side;
  logic                                         reduce_due;
  logic                                         events_done;
  logic                                         protect_release;
  logic         [ LINE_BITS-1:0]                protect_release_line;
  logic         [BLOCK_BITS-1:0]                protect_release_block;

  // The cache reads only the leaf base of the global registers
  logic                                         unused_cfg;

  assign unused_cfg = ^{cfg.enable, cfg.prescaler, cfg.wrr_weight, cfg.prefetch_lead};

  // --------------------------------------------------------------------------
  // Initialization
  // --------------------------------------------------------------------------

  // Tags are invalid out of reset, and the fence bits are cleared by a walk
  assign init_done  = fence_init_done;

  // --------------------------------------------------------------------------
  // Slot arbitration
  // --------------------------------------------------------------------------

  // An item enters s0 every other cycle. Its row read in s0 and the row write
  // of the item ahead of it in s3 then take alternate cycles on the one port.
  logic phase_q;
  logic slot;
  logic stage_bad;
  logic install_go;
  logic drop_go;
  logic lost_go;
  logic side_go;
  logic op_acceptable;
  logic op_go;
  logic op_reserves;
  logic prefetch_can;
  logic prefetch_turn_q;
  logic prefetch_go;
  logic events_busy_q;
  logic events_ok;
  logic s0_reserve_free;
  logic start_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  // A staged fill that failed, or whose block was fenced by a failed write,
  // leaves without a victim. A failed writeback and a prefetch wait while a
  // fill is staged, so the fence bits are read from a block chosen without
  // the victim search.
  assign slot = phase_q && init_done;
  assign stage_bad = mshr_stage_error || mshr_stage_drop || (mshr_stage_spare && !tags_victim_found);
  assign install_go = slot && mshr_stage_valid && !stage_bad && tags_victim_found
                      && (!tags_victim_dirty || wb_free_valid);
  assign drop_go = slot && mshr_stage_valid && stage_bad;
  assign events_ok = evq_lcache_room && !events_busy_q;
  assign lost_go = slot && !mshr_stage_valid && wb_lost_valid && events_ok;
  assign side_go = install_go || drop_go || lost_go;

  // An operation is taken only in the slot after its fence bits were read
  assign op_reserves = order_lcache_op.kind inside {OP_EXPIRE, OP_FENCE_CLEAR};
  assign op_acceptable = fence_op_read && (!op_reserves || events_ok)
                         && (order_lcache_op.kind != OP_START || start_room);
  assign prefetch_can  = root_lcache_prefetch_valid && mshr_free_valid && !mshr_stage_valid
                         && !mshr_expire_waiting;

  assign lcache_order_op_ready      = slot && !side_go && op_acceptable
                                      && !(prefetch_turn_q && prefetch_can);
  assign op_go = lcache_order_op_ready && order_lcache_op_valid;
  assign lcache_root_prefetch_ready = slot && !side_go && mshr_free_valid && !mshr_stage_valid
                                      && !op_go && !mshr_expire_waiting;
  assign prefetch_go = lcache_root_prefetch_ready && root_lcache_prefetch_valid;

  // Commands and prefetches take turns when both wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_turn_q <= 1'b0;
    end else if (op_go) begin
      prefetch_turn_q <= 1'b1;
    end else if (prefetch_go) begin
      prefetch_turn_q <= 1'b0;
    end
  end

  // The block emitter serves one EXPIRE, fence clear or failed writeback at a
  // time, from acceptance until its last event has left, so the room that evq
  // announced covers all of its events. One that does not run in s0 emits
  // nothing and frees the emitter there, so the joins of a held group follow
  // each other a slot apart instead of waiting for s3 in turn.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_busy_q <= 1'b0;
    end else if ((op_go && op_reserves) || lost_go) begin
      events_busy_q <= 1'b1;
    end else if (s0_reserve_free || exec_events_none || events_done) begin
      events_busy_q <= 1'b0;
    end
  end

  // Every START in the pipeline holds a place in the lost-START queue, which
  // it gives up when it leaves s3 without meeting a fence. A START that meets
  // one therefore always finds room and is never retried.
  localparam int unsigned CREDIT_BITS = $clog2(LOST_DEPTH + 1);

  logic [CREDIT_BITS-1:0] start_credit_q;
  logic                   start_take;

  assign start_take = op_go && order_lcache_op.kind == OP_START;
  assign start_room = start_credit_q < CREDIT_BITS'(LOST_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_credit_q <= '0;
    end else begin
      start_credit_q <= start_credit_q + CREDIT_BITS'(start_take)
                        - CREDIT_BITS'(exec_start_leave) - CREDIT_BITS'(events_single_pop);
    end
  end

  // An EXPIRE on offer, typically waiting for event room, keeps its line.
  // The block is registered, so the victim choice compares it with every
  // line without the offer's decode in front.
  logic                  keep_valid_q;
  logic [BLOCK_BITS-1:0] keep_block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_valid_q <= 1'b0;
      keep_block_q <= '0;
    end else begin
      keep_valid_q <= order_lcache_op_valid && order_lcache_op.kind == OP_EXPIRE;
      keep_block_q <= order_lcache_op.block;
    end
  end

  // Harvest search start
  logic [15:0] lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= 16'hace1;
    end else begin
      lfsr_q <= {lfsr_q[14:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  // --------------------------------------------------------------------------
  // s0 register
  // --------------------------------------------------------------------------

  logic                      s0_load;
  logic                      s0_valid_q;
  s0_kind_e                  s0_kind_q;
  leaf_op_t                  s0_op_q;
  logic     [    D_BITS-1:0] s0_rotate_q;
  logic     [ LINE_BITS-1:0] s0_victim_line_q;
  logic                      s0_victim_valid_q;
  logic     [BLOCK_BITS-1:0] s0_victim_block_q;
  logic                      s0_victim_dirty_q;
  logic                      s0_protect_room_q;
  logic     [   WB_BITS-1:0] s0_lost_index_q;
  leaf_op_t                  side_op;
  s0_kind_e                  side_kind;

  assign s0_load = side_go || op_go || prefetch_go;

  always_comb begin
    side_op = '0;
    if (mshr_stage_valid) begin
      side_op.block = mshr_stage_block;
      side_kind     = stage_bad ? S0_DROP : S0_INSTALL;
    end else if (lost_go) begin
      side_op.block = wb_lost_block;
      side_kind     = S0_LOST;
    end else begin
      side_op.block    = root_lcache_prefetch_block;
      side_op.deadline = root_lcache_prefetch_deadline;
      side_kind        = S0_PREFETCH;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= s0_load;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_load) begin
      s0_kind_q         <= op_go ? S0_OP : side_kind;
      s0_op_q           <= op_go ? order_lcache_op : side_op;
      s0_rotate_q       <= lfsr_q[D_BITS-1:0];
      s0_victim_line_q  <= tags_victim_line;
      s0_victim_valid_q <= tags_victim_valid;
      s0_victim_block_q <= tags_victim_block;
      s0_victim_dirty_q <= tags_victim_dirty;
      s0_protect_room_q <= tags_victim_protect_room;
      s0_lost_index_q   <= wb_lost_index;
    end
  end

  // --------------------------------------------------------------------------
  // Fence bits
  // --------------------------------------------------------------------------

  logic s0_fence_set;
  logic s0_fence_clear;

  utm_lcache_fence u_fence (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (fence_init_done),
      .slot      (phase_q),
      .op_valid  (order_lcache_op_valid),
      .op_block  (order_lcache_op.block),
      .op_read   (fence_op_read),
      .side_read (mshr_stage_valid || wb_lost_valid || root_lcache_prefetch_valid),
      .side_block(side_op.block),
      .s0_is_op  (s0_kind_q == S0_OP),
      .s0_block  (s0_op_q.block),
      .s0_fenced (fence_s0_bit),
      .s0_set    (s0_fence_set),
      .s0_clear  (s0_fence_clear)
  );

  // --------------------------------------------------------------------------
  // Fence state at fence clear entry
  // --------------------------------------------------------------------------

  // A fence clear acts on every fence whose error response reached the
  // memory port no later than the clear's write response, and on no later
  // one, which must survive because software has not yet zeroed the block.
  // The fence bit itself is set several cycles after its error arrives, so
  // the record judges the error responses as they arrive. Both reach this
  // point two cycles after the port, and the write response leaves the
  // registers one cycle after the handshake, so errors of the first
  // CLEAR_GRACE cycles after the handshake still count as earlier. At most
  // one fence clear is in the window, so one record is enough.
  localparam logic [1:0] CLEAR_GRACE = 2'd3;

  logic                  clear_entry;
  logic                  clear_seen_q;
  logic [BLOCK_BITS-1:0] clear_block_q;
  logic                  clear_void_q;
  logic [           1:0] clear_grace_q;
  logic                  clear_error_late;
  logic                  clear_void_s0;
  logic                  wb_error_valid_q;
  logic [BLOCK_BITS-1:0] wb_error_block_q;

  assign clear_entry = csr_order_fence_valid && order_csr_fence_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_error_valid_q <= 1'b0;
    end else begin
      wb_error_valid_q <= wb_release_valid && wb_release_error;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_release_valid) begin
      wb_error_block_q <= wb_release_block;
    end
  end

  assign clear_error_late = clear_seen_q && clear_grace_q == '0
                            && ((mshr_error_valid && mshr_error_block == clear_block_q)
                                || (wb_error_valid_q && wb_error_block_q == clear_block_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_seen_q  <= 1'b0;
      clear_block_q <= '0;
      clear_void_q  <= 1'b0;
      clear_grace_q <= '0;
    end else if (clear_entry) begin
      clear_seen_q  <= 1'b1;
      clear_block_q <= csr_order_fence.block;
      clear_void_q  <= 1'b0;
      clear_grace_q <= CLEAR_GRACE;
    end else begin
      if (clear_grace_q != '0) begin
        clear_grace_q <= clear_grace_q - 1'b1;
      end
      if (clear_error_late) begin
        clear_void_q <= 1'b1;
      end
    end
  end

  assign clear_void_s0 = clear_void_q && clear_block_q == s0_op_q.block;

  // --------------------------------------------------------------------------
  // s0 decision
  // --------------------------------------------------------------------------

  logic                        s0_is_op;
  logic                        s0_is_prefetch;
  logic                        s0_is_install;
  logic                        s0_is_drop;
  logic                        s0_is_lost;
  logic                        s0_fenced;
  logic                        s0_is_clear;
  logic                        s0_no_effect;
  logic                        s0_fenced_op;
  logic                        s0_lost_write;
  logic                        s0_lost_full;
  logic                        s0_fenced_done;
  logic                        s0_clear_again;
  logic                        s0_clear_wait;
  logic                        s0_behind;
  logic                        s0_blocked;
  logic                        s0_exec;
  logic                        s0_miss;
  logic                        s0_merge;
  logic                        s0_open_op;
  logic                        s0_expire_wait;
  logic                        s0_open_prefetch;
  logic                        s0_command_wait;
  logic                        s0_victim_read;
  logic                        s0_wb_alloc;
  op_result_e                  s0_result;
  pipe_item_t                  s0_item;

  logic                        clear_failed_q;
  logic       [BLOCK_BITS-1:0] clear_failed_block_q;
  logic                        clear_failed_s0;

  assign s0_is_op       = s0_valid_q && s0_kind_q == S0_OP;
  assign s0_is_prefetch = s0_valid_q && s0_kind_q == S0_PREFETCH;
  assign s0_is_install  = s0_valid_q && s0_kind_q == S0_INSTALL;
  assign s0_is_drop     = s0_valid_q && s0_kind_q == S0_DROP;
  assign s0_is_lost     = s0_valid_q && s0_kind_q == S0_LOST;

  // A block is fenced by its bit, or by a failed writeback whose LOST events
  // have not yet been taken and which sets the bit when they are
  assign s0_fenced      = fence_s0_bit || wb_s0_match_error;
  assign s0_is_clear    = s0_op_q.kind == OP_FENCE_CLEAR;

  // Retry records
  logic s0_shadow;
  logic s0_live;
  logic s0_row_op;

  utm_lcache_retry u_retry (
      .clk      (clk),
      .rst_n    (rst_n),
      .s0_op    (s0_is_op),
      .s0_block (s0_op_q.block),
      .s0_win   (s0_op_q.win),
      .s0_replay(s0_op_q.replay),
      .s0_retry (s0_is_op && s0_result == RES_RETRY && !s0_shadow),
      .s0_shadow(s0_shadow)
  );

  assign s0_live = s0_is_op && !s0_shadow;

  // An operation of a fenced block, and a fence clear that finds nothing to
  // clear, completes at once and touches no data. Behind an older operation
  // of its block that still waits on a miss register or on the replays of
  // its line, it parks or retries like any other instead, so it cannot pass
  // that operation. A fence clear refills its block regardless of the fence,
  // except on a replay whose own refill failed. It waits, replay or not,
  // while a failed writeback of its block still holds LOST events.
  assign s0_behind      = s0_live && !s0_op_q.replay
                          && (mshr_s0_match || (tags_s0_hit && tags_s0_pinned));
  assign s0_no_effect = s0_live && s0_is_clear && (!s0_fenced || clear_void_s0) && !s0_behind;
  assign s0_fenced_op = s0_live && s0_fenced && !s0_is_clear && !s0_behind;
  assign s0_fenced_done = s0_fenced_op && !s0_lost_full;
  assign s0_clear_again = s0_live && s0_is_clear && s0_fenced && !tags_s0_hit && s0_op_q.replay
                          && clear_failed_s0 && !clear_void_s0;
  assign s0_clear_wait  = s0_live && s0_is_clear && wb_s0_match_error && !s0_no_effect
                          && !s0_clear_again;

  // A START that meets a fence has already answered with its generation, so
  // it writes its entry (RESERVED, that generation) to memory through a
  // writeback entry. The refill of the fence clear waits for that write and
  // frees the slot with the new generation. With the buffer full the START
  // is retried, and it waits only for write responses.
  assign s0_lost_write = s0_fenced_op && s0_op_q.kind == OP_START;
  assign s0_lost_full = s0_lost_write && !wb_free_valid;

  // Operations that need the block's row
  assign s0_row_op = s0_live && !s0_no_effect && !s0_fenced_op && !s0_clear_again && !s0_clear_wait;

  assign s0_blocked = tags_s0_pinned && !s0_op_q.replay;
  assign s0_exec = s0_row_op && tags_s0_hit && !s0_blocked;
  assign s0_miss = s0_row_op && !tags_s0_hit;
  assign s0_merge = s0_miss && mshr_s0_match;
  assign s0_reserve_free = s0_is_op && s0_op_q.kind inside {OP_EXPIRE, OP_FENCE_CLEAR} && !s0_exec;
  // While an EXPIRE waits for a register, the next one that frees is its,
  // so no miss opens one meanwhile and a further EXPIRE miss waits too
  assign s0_open_op       = s0_miss && !mshr_s0_match && mshr_free_valid && !mshr_expire_waiting
                            && (s0_op_q.kind == OP_EXPIRE || !mshr_shared_full);
  assign s0_expire_wait   = s0_miss && !mshr_s0_match && s0_op_q.kind == OP_EXPIRE
                            && (!mshr_free_valid || mshr_expire_waiting) && mshr_expire_wait_room;
  // An operation other than an EXPIRE that finds no register free while
  // commands hold fewer than their share makes one hold give up
  assign s0_command_wait  = s0_miss && !mshr_s0_match && s0_op_q.kind != OP_EXPIRE
                            && !mshr_free_valid && !mshr_expire_waiting && !mshr_shared_full;
  assign s0_open_prefetch = s0_is_prefetch && !s0_fenced && !tags_s0_hit && !mshr_s0_match
                            && mshr_free_valid && !mshr_expire_waiting;
  assign s0_victim_read = s0_is_install && s0_victim_dirty_q;
  assign s0_wb_alloc = s0_victim_read || (s0_lost_write && !s0_lost_full);

  always_comb begin
    if (s0_no_effect || s0_fenced_done || s0_clear_again || s0_exec) begin
      s0_result = RES_DONE;
    end else if (s0_merge || s0_open_op || s0_expire_wait) begin
      s0_result = RES_PARKED;
    end else begin
      s0_result = RES_RETRY;
    end
  end

  // A failed fill or writeback sets the fence, and a fence clear that found
  // its row resets it
  assign s0_fence_set   = (s0_is_drop && mshr_stage_error) || s0_is_lost;
  assign s0_fence_clear = s0_exec && s0_is_clear;

  // A fence clear parked on a fill that another operation opened, and that
  // failed, refills the block itself on its replay. Only a failure of its
  // own refill ends it with the fence in place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_failed_q       <= 1'b0;
      clear_failed_block_q <= '0;
    end else if (s0_is_drop && mshr_stage_error && mshr_stage_clear) begin
      clear_failed_q       <= 1'b1;
      clear_failed_block_q <= s0_op_q.block;
    end else if (s0_open_op && s0_is_clear) begin
      clear_failed_q <= 1'b0;
    end
  end

  assign clear_failed_s0 = clear_failed_q && clear_failed_block_q == s0_op_q.block;

  always_comb begin
    s0_item = '0;
    s0_item.exec = s0_exec;
    s0_item.install = s0_is_install;
    s0_item.drop = s0_is_drop;
    s0_item.lost = s0_is_lost;
    s0_item.fenced = s0_fenced_done || s0_clear_again;
    s0_item.fence = s0_fence_set;
    s0_item.clear_fill = s0_is_install && mshr_stage_clear;
    s0_item.reserve = s0_is_lost || (s0_exec && s0_op_q.kind inside {OP_EXPIRE, OP_FENCE_CLEAR});
    s0_item.victim_read = s0_victim_read;
    s0_item.start_write = s0_lost_write && !s0_lost_full;
    s0_item.wb = s0_is_lost ? s0_lost_index_q : wb_free_index;
    s0_item.mshr = mshr_stage_index;
    s0_item.evict = s0_is_install && s0_victim_valid_q;
    s0_item.evict_block = s0_victim_block_q;
    s0_item.notice = mshr_stage_parked != '0;
    s0_item.line = s0_is_install ? s0_victim_line_q : tags_s0_line;
    s0_item.rotate = s0_rotate_q;
    s0_item.result = s0_is_op;
    s0_item.result_code = s0_result;
    s0_item.op = s0_op_q;
  end

  // --------------------------------------------------------------------------
  // Line registers
  // --------------------------------------------------------------------------

  utm_lcache_tags u_tags (
      .clk                (clk),
      .rst_n              (rst_n),
      .s0_block           (s0_op_q.block),
      .s0_hit             (tags_s0_hit),
      .s0_line            (tags_s0_line),
      .s0_pinned          (tags_s0_pinned),
      .stage_block        (mshr_stage_block),
      .busy_valid         (exec_busy_valid),
      .busy_line          (exec_busy_line),
      .keep_valid         (keep_valid_q),
      .keep_block         (keep_block_q),
      .victim_found       (tags_victim_found),
      .victim_line        (tags_victim_line),
      .victim_valid       (tags_victim_valid),
      .victim_block       (tags_victim_block),
      .victim_dirty       (tags_victim_dirty),
      .victim_protect_room(tags_victim_protect_room),
      .s0_update_line     (s0_item.line),
      .s0_install_line    (s0_victim_line_q),
      .s0_touch           (s0_exec),
      .s0_pin_release     (s0_is_op && s0_op_q.replay && tags_s0_hit && tags_s0_pinned),
      .s0_prefetch_hit    (s0_is_prefetch && tags_s0_hit && !s0_fenced),
      .s0_install         (s0_is_install),
      .s0_install_block   (s0_op_q.block),
      .s0_install_pins    (mshr_stage_parked),
      .s0_install_protect (mshr_stage_prefetch && s0_protect_room_q),
      .s0_dirty_mask      (tags_s0_dirty_mask),
      .s3_dirty_valid     (exec_dirty_valid),
      .s3_line            (exec_dirty_line),
      .s3_dirty_set       (exec_dirty_set),
      .release_valid      (protect_release),
      .release_line       (protect_release_line),
      .release_block      (protect_release_block),
      .epoch_end          (tags_epoch_end)
  );

  // --------------------------------------------------------------------------
  // Miss registers
  // --------------------------------------------------------------------------

  utm_lcache_mshr u_mshr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .leaf_base           (cfg.leaf_base),
      .now                 (now),
      .s0_block            (s0_op_q.block),
      .s0_match            (mshr_s0_match),
      .free_valid          (mshr_free_valid),
      .shared_full         (mshr_shared_full),
      .expire_waiting      (mshr_expire_waiting),
      .expire_wait_room    (mshr_expire_wait_room),
      .s0_open             (s0_open_op || s0_open_prefetch),
      .s0_open_shared      (s0_open_op && s0_op_q.kind != OP_EXPIRE),
      .s0_open_parked      (s0_open_op),
      .s0_open_prefetch    (s0_open_prefetch),
      .s0_open_clear       (s0_open_op && s0_is_clear),
      .s0_open_wait        (wb_s0_match_mask),
      .s0_expire_wait      (s0_expire_wait),
      .s0_merge            (s0_merge),
      .s0_expire           (s0_is_op && s0_op_q.kind == OP_EXPIRE),
      .s0_prefetch_mark    (s0_is_prefetch && !s0_fenced && !tags_s0_hit && mshr_s0_match),
      .s0_listed_deadline  (s0_op_q.deadline),
      .s0_command_wait     (s0_command_wait),
      .s0_install          (s0_is_install || s0_is_drop),
      .epoch_end           (tags_epoch_end),
      .group_valid         (root_lcache_group_valid),
      .group_deadline      (root_lcache_group_deadline),
      .wb_release_valid    (wb_release_valid),
      .wb_release_index    (wb_release_index),
      .wb_release_error    (wb_release_error),
      .stage_valid         (mshr_stage_valid),
      .stage_index         (mshr_stage_index),
      .stage_block         (mshr_stage_block),
      .stage_parked        (mshr_stage_parked),
      .stage_prefetch      (mshr_stage_prefetch),
      .stage_error         (mshr_stage_error),
      .stage_drop          (mshr_stage_drop),
      .stage_clear         (mshr_stage_clear),
      .stage_spare         (mshr_stage_spare),
      .s1_fill_read        (exec_fill_read),
      .s1_fill_index       (exec_fill_index),
      .s2_fill_row         (mshr_fill_row),
      .error_valid         (mshr_error_valid),
      .error_block         (mshr_error_block),
      .lcache_axim_ar_valid(lcache_axim_ar_valid),
      .axim_lcache_ar_ready(axim_lcache_ar_ready),
      .lcache_axim_ar      (lcache_axim_ar),
      .axim_lcache_r_valid (axim_lcache_r_valid),
      .axim_lcache_r       (axim_lcache_r)
  );

  // --------------------------------------------------------------------------
  // Writeback buffer
  // --------------------------------------------------------------------------

  utm_lcache_wb u_wb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .leaf_base           (cfg.leaf_base),
      .s0_block            (s0_op_q.block),
      .s0_match_mask       (wb_s0_match_mask),
      .s0_match_error      (wb_s0_match_error),
      .free_valid          (wb_free_valid),
      .free_index          (wb_free_index),
      .s0_alloc            (s0_wb_alloc),
      .s0_alloc_block      (s0_is_install ? s0_victim_block_q : s0_op_q.block),
      .s0_alloc_dirty      (s0_is_install ? tags_s0_dirty_mask : D'(1) << s0_op_q.offset),
      .s2_write            (exec_wb_write),
      .s2_index            (exec_wb_write_index),
      .s2_row              (exec_wb_write_row),
      .release_valid       (wb_release_valid),
      .release_index       (wb_release_index),
      .release_error       (wb_release_error),
      .release_block       (wb_release_block),
      .lost_valid          (wb_lost_valid),
      .lost_index          (wb_lost_index),
      .lost_block          (wb_lost_block),
      .lost_take           (lost_go),
      .s1_lost_read        (exec_lost_read),
      .s1_lost_index       (exec_lost_index),
      .s2_lost_row         (wb_lost_row),
      .lcache_axim_aw_valid(lcache_axim_aw_valid),
      .axim_lcache_aw_ready(axim_lcache_aw_ready),
      .lcache_axim_aw      (lcache_axim_aw),
      .lcache_axim_w_valid (lcache_axim_w_valid),
      .axim_lcache_w_ready (axim_lcache_w_ready),
      .lcache_axim_w       (lcache_axim_w),
      .axim_lcache_b_valid (axim_lcache_b_valid),
      .axim_lcache_b       (axim_lcache_b)
  );

  // --------------------------------------------------------------------------
  // Operation stages
  // --------------------------------------------------------------------------

  utm_lcache_exec u_exec (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .leaf_base                 (cfg.leaf_base),
      .s0_valid                  (s0_valid_q && !s0_is_prefetch),
      .s0_item                   (s0_item),
      .s1_fill_read              (exec_fill_read),
      .s1_fill_index             (exec_fill_index),
      .s2_fill_row               (mshr_fill_row),
      .wb_write                  (exec_wb_write),
      .wb_write_index            (exec_wb_write_index),
      .wb_write_row              (exec_wb_write_row),
      .s1_lost_read              (exec_lost_read),
      .s1_lost_index             (exec_lost_index),
      .s2_lost_row               (wb_lost_row),
      .busy_valid                (exec_busy_valid),
      .busy_line                 (exec_busy_line),
      .events_none               (exec_events_none),
      .start_leave               (exec_start_leave),
      .single_push               (exec_single_push),
      .single                    (exec_single),
      .dirty_valid               (exec_dirty_valid),
      .dirty_line                (exec_dirty_line),
      .dirty_set                 (exec_dirty_set),
      .reduce_valid              (exec_reduce_valid),
      .reduce_armed              (exec_reduce_armed),
      .reduce_deadline           (exec_reduce_deadline),
      .reduce_side               (exec_reduce_side),
      .event_load                (exec_event_load),
      .event_mask                (exec_event_mask),
      .event_row                 (exec_event_row),
      .event_block               (exec_event_block),
      .event_lost                (exec_event_lost),
      .lcache_order_result_valid (lcache_order_result_valid),
      .lcache_order_result       (lcache_order_result),
      .lcache_order_fill_valid   (lcache_order_fill_valid),
      .lcache_order_fill         (lcache_order_fill),
      .lcache_alloc_harvest_valid(lcache_alloc_harvest_valid),
      .lcache_alloc_harvest      (lcache_alloc_harvest),
      .lcache_alloc_count_valid  (lcache_alloc_count_valid),
      .lcache_alloc_count        (lcache_alloc_count),
      .lcache_alloc_line_valid   (lcache_alloc_line_valid),
      .lcache_alloc_line         (lcache_alloc_line),
      .lcache_alloc_fence_valid  (lcache_alloc_fence_valid),
      .lcache_alloc_fence        (lcache_alloc_fence),
      .lcache_csr_err_valid      (lcache_csr_err_valid),
      .lcache_csr_err            (lcache_csr_err)
  );

  // --------------------------------------------------------------------------
  // Block minimum
  // --------------------------------------------------------------------------

  utm_lcache_reduce u_reduce (
      .clk        (clk),
      .rst_n      (rst_n),
      .now        (now),
      .in_valid   (exec_reduce_valid),
      .in_armed   (exec_reduce_armed),
      .in_deadline(exec_reduce_deadline),
      .in_side    (exec_reduce_side),
      .out_valid  (reduce_valid),
      .out_min    (reduce_min),
      .out_side   (reduce_side),
      .out_due    (reduce_due)
  );

  utm_lcache_update u_update (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reduce_valid          (reduce_valid),
      .reduce_min            (reduce_min),
      .reduce_side           (reduce_side),
      .reduce_due            (reduce_due),
      .release_valid         (protect_release),
      .release_line          (protect_release_line),
      .release_block         (protect_release_block),
      .lcache_level_upd_valid(lcache_level_upd_valid),
      .lcache_level_upd      (lcache_level_upd)
  );

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  utm_lcache_events u_events (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .now                   (now),
      .load                  (exec_event_load),
      .load_mask             (exec_event_mask),
      .load_row              (exec_event_row),
      .load_block            (exec_event_block),
      .load_lost             (exec_event_lost),
      .done                  (events_done),
      .single_push           (exec_single_push),
      .single                (exec_single),
      .single_pop            (events_single_pop),
      .lcache_evq_event_valid(lcache_evq_event_valid),
      .evq_lcache_event_ready(evq_lcache_event_ready),
      .lcache_evq_event      (lcache_evq_event)
  );

endmodule
