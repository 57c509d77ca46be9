// ============================================================================
// utm_sweep.sv
// Owner flush and rebuild walks over the leaf blocks
// ============================================================================

module utm_sweep
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // registers
    input  logic                                       csr_sweep_start_valid,
    // the registers accept exactly one of flush and rebuild, so flush decides
    /* verilator lint_off UNUSEDSIGNAL */
    input  sweep_ctrl_t                                csr_sweep_start,
    /* verilator lint_on UNUSEDSIGNAL */
    output sweep_status_t                              sweep_csr_status,
    input  logic          [OWNERS-1:0]                 ingress_sweep_busy,
    input  logic          [OWNERS-1:0][COUNT_BITS-1:0] ingress_csr_count,

    // allocator rows
    output logic                     sweep_alloc_rd_valid,
    input  logic                     alloc_sweep_rd_ready,
    output logic [ROW_BITS_LEAF-1:0] sweep_alloc_rd_row,
    input  logic                     alloc_sweep_rd_valid,
    input  logic [            D-1:0] alloc_sweep_rd_used,

    // window
    output logic        sweep_order_op_valid,
    input  logic        order_sweep_op_ready,
    output sweep_op_t   sweep_order_op,
    input  logic        order_sweep_done_valid,
    // a fenced block frees nothing, so its flag is read by the checker alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  sweep_done_t order_sweep_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // quota
    output logic           sweep_ingress_release_valid,
    output quota_release_t sweep_ingress_release,

    // event queue drain
    output logic                  sweep_evq_flush_valid,
    input  logic                  evq_sweep_flush_ready,
    output logic [OWNER_BITS-1:0] sweep_evq_flush,
    input  logic                  evq_sweep_flush_done
);

  localparam int unsigned ROWS = BLOCKS / D;
  localparam int unsigned ROW_DEPTH = 4;
  localparam int unsigned DEPTH_BITS = $clog2(ROW_DEPTH);
  localparam int unsigned CREDIT_BITS = DEPTH_BITS + 1;
  localparam int unsigned FLIGHT_BITS = $clog2(WIN_SWEEP + 1);

  typedef enum logic [2:0] {
    SW_IDLE       = 3'd0,
    SW_QUIET      = 3'd1,
    SW_WALK       = 3'd2,
    SW_DRAIN_ASK  = 3'd3,
    SW_DRAIN_WAIT = 3'd4,
    SW_SETTLE     = 3'd5,
    SW_SAMPLE     = 3'd6
  } sweep_state_e;

  // --------------------------------------------------------------------------
  // Walk control
  // --------------------------------------------------------------------------

  sweep_state_e                  state_q;
  sweep_state_e                  state_next;
  logic                          start_accept;
  logic                          flush_q;
  logic         [OWNER_BITS-1:0] owner_q;
  logic                          owner_busy;
  logic                          walk_empty;

  // A start while busy is refused by the registers, so one here is dropped
  assign start_accept = csr_sweep_start_valid && state_q == SW_IDLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= '0;
      flush_q <= 1'b0;
    end else if (start_accept) begin
      owner_q <= csr_sweep_start.owner;
      flush_q <= csr_sweep_start.flush;
    end
  end

  always_comb begin
    owner_busy = 1'b0;
    for (int owner = 0; owner < OWNERS; owner++) begin
      if (owner_q == OWNER_BITS'(owner)) begin
        owner_busy = ingress_sweep_busy[owner];
      end
    end
  end

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      SW_IDLE: begin
        if (start_accept) begin
          state_next = csr_sweep_start.flush ? SW_QUIET : SW_WALK;
        end
      end
      SW_QUIET: begin
        if (!owner_busy) begin
          state_next = SW_WALK;
        end
      end
      SW_WALK: begin
        if (walk_empty) begin
          state_next = flush_q ? SW_DRAIN_ASK : SW_IDLE;
        end
      end
      SW_DRAIN_ASK: begin
        if (evq_sweep_flush_ready) begin
          state_next = evq_sweep_flush_done ? SW_SETTLE : SW_DRAIN_WAIT;
        end
      end
      SW_DRAIN_WAIT: begin
        if (evq_sweep_flush_done) begin
          state_next = SW_SETTLE;
        end
      end
      SW_SETTLE: state_next = SW_SAMPLE;
      SW_SAMPLE: state_next = SW_IDLE;
      default:   state_next = SW_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SW_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // --------------------------------------------------------------------------
  // Row reads
  // --------------------------------------------------------------------------

  logic [ROW_BITS_LEAF-1:0] read_row_q;
  logic                     read_more_q;
  logic [ROW_BITS_LEAF-1:0] answer_row_q;
  logic [  CREDIT_BITS-1:0] read_pending_q;
  logic [  CREDIT_BITS-1:0] queue_count_q;
  logic                     read_fire;
  logic                     queue_push;
  logic                     queue_pop;

  // A read goes out only while its answer has a queue entry, because answers
  // cannot be held off. Rows with no used block never take an entry.
  assign sweep_alloc_rd_valid = state_q == SW_WALK && read_more_q &&
                                read_pending_q + queue_count_q < CREDIT_BITS'(ROW_DEPTH);
  assign sweep_alloc_rd_row = read_row_q;
  assign read_fire = sweep_alloc_rd_valid && alloc_sweep_rd_ready;
  assign queue_push = alloc_sweep_rd_valid && alloc_sweep_rd_used != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row_q  <= '0;
      read_more_q <= 1'b0;
    end else if (start_accept) begin
      read_row_q  <= '0;
      read_more_q <= 1'b1;
    end else if (read_fire) begin
      read_row_q  <= read_row_q + 1'b1;
      read_more_q <= read_row_q != ROW_BITS_LEAF'(ROWS - 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_row_q <= '0;
    end else if (start_accept) begin
      answer_row_q <= '0;
    end else if (alloc_sweep_rd_valid) begin
      answer_row_q <= answer_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q <= '0;
    end else if (read_fire != alloc_sweep_rd_valid) begin
      read_pending_q <= read_fire ? read_pending_q + 1'b1 : read_pending_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Row queue
  // --------------------------------------------------------------------------

  logic [ ROW_DEPTH-1:0][            D-1:0] queue_used_q;
  logic [ ROW_DEPTH-1:0][ROW_BITS_LEAF-1:0] queue_row_q;
  logic [DEPTH_BITS-1:0]                    queue_write_q;
  logic [DEPTH_BITS-1:0]                    queue_read_q;

  for (genvar entry = 0; entry < ROW_DEPTH; entry++) begin : g_queue
    always_ff @(posedge clk) begin
      if (queue_push && queue_write_q == DEPTH_BITS'(entry)) begin
        queue_used_q[entry] <= alloc_sweep_rd_used;
        queue_row_q[entry]  <= answer_row_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write_q <= '0;
    end else if (queue_push) begin
      queue_write_q <= queue_write_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q <= '0;
    end else if (queue_pop) begin
      queue_read_q <= queue_read_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (queue_push != queue_pop) begin
      queue_count_q <= queue_push ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Block pick
  // --------------------------------------------------------------------------

  logic [            D-1:0] row_used_q;
  logic [ROW_BITS_LEAF-1:0] row_q;
  logic [       D_BITS-1:0] pick_index;
  logic [            D-1:0] row_rest;
  logic                     row_have;
  logic                     row_last;
  logic                     pick;

  // lowest used block of the row
  utm_first_set #(
      .WIDTH(D)
  ) u_pick (
      .bits (row_used_q),
      .index(pick_index)
  );

  assign row_rest  = row_used_q & (row_used_q - 1'b1);
  assign row_have  = row_used_q != '0;
  assign row_last  = row_rest == '0;

  // the next row is taken when this one has no block left to pick
  assign queue_pop = queue_count_q != '0 && (!row_have || pick && row_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_used_q <= '0;
    end else if (queue_pop) begin
      row_used_q <= queue_used_q[queue_read_q];
    end else if (pick) begin
      row_used_q <= row_rest;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      row_q <= queue_row_q[queue_read_q];
    end
  end

  // --------------------------------------------------------------------------
  // Operation issue
  // --------------------------------------------------------------------------

  logic                            op_valid_q;
  logic [          BLOCK_BITS-1:0] op_block_q;
  logic [          BLOCK_BITS-1:0] pick_block;
  logic [         FLIGHT_BITS-1:0] reserved_q;
  logic                            op_free;
  logic                            op_room;

  // At LEVELS = 2 there is one row and its single row bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROW_BITS_LEAF+D_BITS-1:0] pick_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pick_wide  = {row_q, pick_index};
  assign pick_block = pick_wide[BLOCK_BITS-1:0];

  // An operation counts against the window limit from the cycle it is loaded
  // for issue until its done returns. A done in this cycle frees room at once.
  assign op_free = !op_valid_q || order_sweep_op_ready;
  assign op_room = reserved_q < FLIGHT_BITS'(WIN_SWEEP) || order_sweep_done_valid;
  assign pick    = row_have && op_free && op_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q <= 1'b0;
    end else if (op_free) begin
      op_valid_q <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      op_block_q <= pick_block;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (pick != order_sweep_done_valid) begin
      reserved_q <= pick ? reserved_q + 1'b1 : reserved_q - 1'b1;
    end
  end

  assign sweep_order_op_valid = op_valid_q;
  assign sweep_order_op = '{
          kind: flush_q ? OP_SWEEP : OP_REBUILD,
          block: op_block_q,
          owner: owner_q
      };

  assign walk_empty = !read_more_q && read_pending_q == '0 && queue_count_q == '0 &&
                      !row_have && reserved_q == '0;

  // --------------------------------------------------------------------------
  // Quota release
  // --------------------------------------------------------------------------

  logic                  release_valid_q;
  logic [COUNT_BITS-1:0] release_amount_q;
  logic                  release_take;

  assign release_take = order_sweep_done_valid && flush_q && order_sweep_done.freed != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= release_take;
    end
  end

  always_ff @(posedge clk) begin
    if (release_take) begin
      release_amount_q <= COUNT_BITS'(order_sweep_done.freed);
    end
  end

  assign sweep_ingress_release_valid = release_valid_q;
  assign sweep_ingress_release       = '{owner: owner_q, amount: release_amount_q};

  // --------------------------------------------------------------------------
  // Drain and status
  // --------------------------------------------------------------------------

  logic [ COUNT_BITS-1:0] owner_count;
  logic [FENCED_BITS-1:0] owner_fenced;
  logic [FENCED_BITS-1:0] fenced_q;

  assign sweep_evq_flush_valid = state_q == SW_DRAIN_ASK;
  assign sweep_evq_flush       = owner_q;

  always_comb begin
    owner_count = '0;
    for (int owner = 0; owner < OWNERS; owner++) begin
      if (owner_q == OWNER_BITS'(owner)) begin
        owner_count = ingress_csr_count[owner];
      end
    end
  end

  if (COUNT_BITS > FENCED_BITS) begin : g_saturate
    assign owner_fenced = owner_count >= COUNT_BITS'({FENCED_BITS{1'b1}}) ?
                          '1 : FENCED_BITS'(owner_count);
  end else begin : g_extend
    assign owner_fenced = FENCED_BITS'(owner_count);
  end

  // The count is read two cycles after the drain ends, once the release of
  // the unconsumed events has reached the count register of ingress.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fenced_q <= '0;
    end else if (state_q == SW_SAMPLE) begin
      fenced_q <= owner_fenced;
    end
  end

  assign sweep_csr_status = '{busy: state_q != SW_IDLE, fenced: fenced_q};

endmodule
