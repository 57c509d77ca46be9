// ============================================================================
// utm_lcache_wb.sv
// Writeback buffer and block write bursts
// ============================================================================

module utm_lcache_wb
  import utm_pkg::*;
  import utm_lcache_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [ADDR_BITS-1:0] leaf_base,

    // --------------------------------------------------------------------------
    // Lookup and allocation in s0
    // --------------------------------------------------------------------------

    input  logic [BLOCK_BITS-1:0] s0_block,
    output logic [WB_ENTRIES-1:0] s0_match_mask,
    output logic                  s0_match_error,
    output logic                  free_valid,
    output logic [   WB_BITS-1:0] free_index,

    input logic                  s0_alloc,
    input logic [BLOCK_BITS-1:0] s0_alloc_block,
    input logic [         D-1:0] s0_alloc_dirty,

    // --------------------------------------------------------------------------
    // Row from s2, a victim or the entry of a LOST START
    // --------------------------------------------------------------------------

    input logic                s2_write,
    input logic [ WB_BITS-1:0] s2_index,
    input logic [ROW_BITS-1:0] s2_row,

    // --------------------------------------------------------------------------
    // Release to waiting misses
    // --------------------------------------------------------------------------

    output logic                  release_valid,
    output logic [   WB_BITS-1:0] release_index,
    output logic                  release_error,
    output logic [BLOCK_BITS-1:0] release_block,

    // --------------------------------------------------------------------------
    // Entries whose write failed, delivered as LOST events
    // --------------------------------------------------------------------------

    output logic                  lost_valid,
    output logic [   WB_BITS-1:0] lost_index,
    output logic [BLOCK_BITS-1:0] lost_block,
    input  logic                  lost_take,
    input  logic                  s1_lost_read,
    input  logic [   WB_BITS-1:0] s1_lost_index,
    output logic [  ROW_BITS-1:0] s2_lost_row,

    // --------------------------------------------------------------------------
    // Memory writes
    // --------------------------------------------------------------------------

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
    WB_FREE  = 3'd0,
    WB_LOAD  = 3'd1,
    WB_READY = 3'd2,
    WB_SEND  = 3'd3,
    WB_RESP  = 3'd4,
    WB_ERROR = 3'd5,
    WB_LOST  = 3'd6
  } wb_state_e;

  localparam int unsigned STRB_BITS = FILL_BITS / 8;

  // --------------------------------------------------------------------------
  // Table
  // --------------------------------------------------------------------------

  wb_state_e [WB_ENTRIES-1:0]                 state_q;
  logic      [WB_ENTRIES-1:0][BLOCK_BITS-1:0] block_q;
  logic      [WB_ENTRIES-1:0][         D-1:0] dirty_q;
  logic      [WB_ENTRIES-1:0]                 busy;
  logic      [WB_ENTRIES-1:0]                 match;
  logic      [WB_ENTRIES-1:0]                 failed;
  logic      [WB_ENTRIES-1:0]                 ready;
  logic      [WB_ENTRIES-1:0]                 waiting_lost;
  logic      [   WB_BITS-1:0]                 send_pick;

  // An entry released in this cycle no longer matches, because a miss that
  // waited on it would never see its release. A failed entry matches until
  // its LOST events have been taken, and its block counts as fenced.
  always_comb begin
    for (int index = 0; index < WB_ENTRIES; index++) begin
      busy[index] = state_q[index] != WB_FREE;
      failed[index] = state_q[index] inside {WB_ERROR, WB_LOST}
                      || (release_valid && release_error && release_index == WB_BITS'(index));
      match[index] = busy[index] && block_q[index] == s0_block
                     && !(release_valid && !release_error && release_index == WB_BITS'(index));
      ready[index] = state_q[index] == WB_READY;
      waiting_lost[index] = state_q[index] == WB_ERROR;
    end
  end

  utm_first_set #(
      .WIDTH(WB_ENTRIES)
  ) u_free (
      .bits (~busy),
      .index(free_index)
  );

  utm_first_set #(
      .WIDTH(WB_ENTRIES)
  ) u_lost (
      .bits (waiting_lost),
      .index(lost_index)
  );

  utm_first_set #(
      .WIDTH(WB_ENTRIES)
  ) u_send (
      .bits (ready),
      .index(send_pick)
  );

  assign s0_match_mask  = match;
  assign s0_match_error = |(match & failed);
  assign free_valid     = !(&busy);

  assign release_valid  = axim_lcache_b_valid;
  assign release_index  = WB_BITS'(axim_lcache_b.id);
  assign release_error  = axim_lcache_b.resp inside {RESP_SLVERR, RESP_DECERR};
  assign release_block  = block_q[release_index];

  assign lost_valid     = |waiting_lost;
  assign lost_block     = block_q[lost_index];

  // --------------------------------------------------------------------------
  // Sender
  // --------------------------------------------------------------------------

  logic                 send_active_q;
  logic [  WB_BITS-1:0] send_index_q;
  logic                 send_start;
  logic [BEAT_BITS-1:0] read_beat_q;
  logic                 read_all_q;
  logic                 read_issue;
  logic                 read_valid_q;
  logic [BEAT_BITS-1:0] read_valid_beat_q;
  logic [ ROW_BITS-1:0] wb_rdata;

  // Beat queue of two, so a beat is read while the one before it waits
  localparam int unsigned QUEUE_DEPTH = 2;

  axi_wbeat_t [QUEUE_DEPTH-1:0] queue_q;
  logic       [            1:0] queue_count_q;
  logic                         queue_push;
  logic                         queue_pop;
  axi_wbeat_t                   queue_in;

  assign send_start = !send_active_q && (|ready);
  assign read_issue = send_active_q && !read_all_q && !s2_write && !s1_lost_read
                      && (32'(queue_count_q) + 32'(read_valid_q) < QUEUE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_active_q     <= 1'b0;
      send_index_q      <= '0;
      read_beat_q       <= '0;
      read_all_q        <= 1'b0;
      read_valid_q      <= 1'b0;
      read_valid_beat_q <= '0;
    end else begin
      read_valid_q <= read_issue;
      if (read_issue) begin
        read_valid_beat_q <= read_beat_q;
        read_beat_q       <= read_beat_q + 1'b1;
        if (read_beat_q == BEAT_BITS'(BLOCK_BEATS - 1)) begin
          read_all_q <= 1'b1;
        end
      end
      if (send_start) begin
        send_active_q <= 1'b1;
        send_index_q  <= send_pick;
        read_beat_q   <= '0;
        read_all_q    <= 1'b0;
      end else if (queue_pop && lcache_axim_w.last) begin
        send_active_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Address
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lcache_axim_aw_valid <= 1'b0;
      lcache_axim_aw       <= '0;
    end else if (send_start) begin
      lcache_axim_aw_valid <= 1'b1;
      lcache_axim_aw.id    <= AXI_ID_BITS'(send_pick);
      lcache_axim_aw.addr  <= block_addr(leaf_base, block_q[send_pick]);
      lcache_axim_aw.len   <= BURST_LEN;
      lcache_axim_aw.size  <= BURST_SIZE;
    end else if (axim_lcache_aw_ready) begin
      lcache_axim_aw_valid <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Data beats
  // --------------------------------------------------------------------------

  logic [FILL_BITS-1:0] beat_data;
  logic [STRB_BITS-1:0] beat_strb;
  logic [        D-1:0] send_dirty;

  assign send_dirty = dirty_q[send_index_q];

  always_comb begin
    beat_data = wb_rdata[read_valid_beat_q*FILL_BITS+:FILL_BITS];
    for (int byte_index = 0; byte_index < STRB_BITS; byte_index++) begin
      beat_strb[byte_index] = send_dirty[(32'(read_valid_beat_q)*STRB_BITS+byte_index)/8];
    end
  end

  if (NARROW) begin : g_narrow_beat
    logic upper;
    assign upper         = block_q[send_index_q][0];
    assign queue_in.data = upper ? {beat_data, {FILL_BITS{1'b0}}} : AXI_DATA_BITS'(beat_data);
    assign queue_in.strb = upper ? {beat_strb, {STRB_BITS{1'b0}}} : AXI_STRB_BITS'(beat_strb);
  end else begin : g_full_beat
    assign queue_in.data = beat_data;
    assign queue_in.strb = beat_strb;
  end

  assign queue_in.last = read_valid_beat_q == BEAT_BITS'(BLOCK_BEATS - 1);

  // Beats wait for their address, so data never overtakes it
  logic aw_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_done_q <= 1'b0;
    end else if (send_start) begin
      aw_done_q <= 1'b0;
    end else if (lcache_axim_aw_valid && axim_lcache_aw_ready) begin
      aw_done_q <= 1'b1;
    end
  end

  assign queue_push          = read_valid_q;
  assign lcache_axim_w_valid = queue_count_q != '0 && aw_done_q;
  assign lcache_axim_w       = queue_q[0];
  assign queue_pop           = lcache_axim_w_valid && axim_lcache_w_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q + 2'(queue_push) - 2'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      queue_q[0] <= queue_q[1];
    end
    if (queue_push) begin
      if (queue_count_q == 2'd0 || (queue_count_q == 2'd1 && queue_pop)) begin
        queue_q[0] <= queue_in;
      end else begin
        queue_q[1] <= queue_in;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Buffer
  // --------------------------------------------------------------------------

  utm_ram_1rw #(
      .WIDTH(ROW_BITS),
      .DEPTH(WB_ENTRIES)
  ) u_wb_ram (
      .clk  (clk),
      .en   (s2_write || read_issue || s1_lost_read),
      .we   (s2_write),
      .addr (s2_write ? s2_index : s1_lost_read ? s1_lost_index : send_index_q),
      .wdata(s2_row),
      .rdata(wb_rdata)
  );

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  assign s2_lost_row = wb_rdata;

  // A failed write keeps its entry until the row has been read for its LOST
  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '{default: WB_FREE};
      block_q <= '0;
      dirty_q <= '0;
    end else begin
      // A free entry's block and mask mean nothing until it is taken, so
      // they are written without the allocation decision
      if (free_valid) begin
        block_q[free_index] <= s0_alloc_block;
        dirty_q[free_index] <= s0_alloc_dirty;
      end
      if (s0_alloc) begin
        state_q[free_index] <= WB_LOAD;
      end
      if (s2_write) begin
        state_q[s2_index] <= WB_READY;
      end
      if (send_start) begin
        state_q[send_pick] <= WB_SEND;
      end
      if (queue_pop && lcache_axim_w.last) begin
        state_q[send_index_q] <= WB_RESP;
      end
      if (release_valid) begin
        state_q[release_index] <= release_error ? WB_ERROR : WB_FREE;
      end
      if (lost_take) begin
        state_q[lost_index] <= WB_LOST;
      end
      if (s1_lost_read) begin
        state_q[s1_lost_index] <= WB_FREE;
      end
    end
  end

endmodule
