// ============================================================================
// utm_root_descent.sv
// Equality descent over the on-chip levels
// ============================================================================

module utm_root_descent
  import utm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // control
    input logic start,
    input logic clear,
    input logic run,

    // entries followed at every level and listed at the last one
    input logic [TIME_BITS-1:0] list_deadline,

    // entries followed above the last level only
    input logic                 follow_valid,
    input logic [TIME_BITS-1:0] follow_deadline,

    // writes of last-level entries
    input logic                  write_valid,
    input logic [BLOCK_BITS-1:0] write_block,

    // blocks found at the last level
    output logic                  pick_valid,
    output logic [BLOCK_BITS-1:0] pick_block,
    input  logic                  pick_ready,
    output logic                  idle,

    // row reads
    output logic [LEVELS-2:0]                 desc_level_rd_valid,
    output logic [LEVELS-2:0][BLOCK_BITS-1:0] desc_level_rd_row,
    input  logic [LEVELS-2:0]                 level_desc_rd_ready,
    input  min_t [LEVELS-2:0][         D-1:0] level_desc_rd_data
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned ONCHIP     = LEVELS - 1;
  localparam int unsigned QUEUE      = 16;
  localparam int unsigned QUEUE_BITS = $clog2(QUEUE);
  localparam int unsigned SCAN       = 4;
  localparam int unsigned SCAN_BITS  = $clog2(SCAN);
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Writes of the last level
  // --------------------------------------------------------------------------

  // A last-level entry written after its row was read may no longer hold the
  // deadline, so it is not passed on.
  logic [BLOCK_BITS-1:0] write_row;
  logic                  write_valid_q;
  logic [BLOCK_BITS-1:0] write_block_q;

  // The block is widened first, because at LEVELS = 2 a block is exactly
  // D_BITS wide and lint rejects a shift by the full width.
  assign write_row = BLOCK_BITS'({D_BITS'(0), write_block} >> D_BITS);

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

  // --------------------------------------------------------------------------
  // Per level: row queue, reads, answers, scan
  // --------------------------------------------------------------------------

  logic [ONCHIP-1:0]                 queue_push;
  logic [ONCHIP-1:0][BLOCK_BITS-1:0] queue_push_row;
  logic [ONCHIP-1:0]                 queue_full;
  logic [ONCHIP-1:0]                 level_idle;

  // level 1 is loaded with its one row at the start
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
      end else if (clear) begin
        queue_head_q  <= '0;
        queue_tail_q  <= QUEUE_BITS'(l == 0 && start);
        queue_count_q <= (QUEUE_BITS + 1)'(l == 0 && start);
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
      if (start) begin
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
    // read enable in the same cycle.
    assign desc_level_rd_valid[l] = run && queue_count_q != '0
                                    && scan_used < (SCAN_BITS + 1)'(SCAN);
    assign desc_level_rd_row[l] = queue_row_q[queue_head_q];
    assign issue = desc_level_rd_valid[l] && level_desc_rd_ready[l];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_q <= '0;
      end else begin
        sent_q <= {sent_q[0], issue};
      end
    end

    always_ff @(posedge clk) begin
      sent_row_q <= {sent_row_q[0], desc_level_rd_row[l]};
    end

    // entries of the deadlines, hidden ones skipped
    for (genvar i = 0; i < D; i++) begin : g_match
      logic listed;
      logic written;
      logic followed;

      assign listed = level_desc_rd_data[l][i].deadline == list_deadline;

      if (l == ONCHIP - 1) begin : g_last
        logic [BLOCK_BITS-1:0] node;

        assign node = BLOCK_BITS'({sent_row_q[1], D_BITS'(i)});
        assign written = (write_valid && write_block == node)
                         || (write_valid_q && write_block_q == node);
        assign followed = listed;
      end else begin : g_upper
        assign written = 1'b0;
        assign followed = listed
                          || (follow_valid && level_desc_rd_data[l][i].deadline == follow_deadline);
      end

      assign answer_match[i] = level_desc_rd_data[l][i].valid && followed && !written;
    end

    assign answer = sent_q[1] && run && answer_match != '0;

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
      assign head_out   = head_busy && head_mask != '0 && pick_ready;
      assign pick_valid = head_out;
      assign pick_block = head_node;
    end else begin : g_to_queue
      assign head_out            = head_busy && head_mask != '0 && !queue_full[l+1];
      assign queue_push[l+1]     = head_out && !clear;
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
      end else if (clear) begin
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
  end

  assign idle = &level_idle;

  // with one on-chip level every entry is a last-level entry
  if (ONCHIP == 1) begin : g_no_upper
    logic unused_follow;
    assign unused_follow = ^{follow_valid, follow_deadline};
  end

endmodule
