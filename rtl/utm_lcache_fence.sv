// ============================================================================
// utm_lcache_fence.sv
// Fence bit of every leaf block
// ============================================================================

module utm_lcache_fence
  import utm_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic init_done,
    input  logic slot,

    // --------------------------------------------------------------------------
    // Reads: the offered operation's block in the cycle before a slot, and
    // the block of a side item in the slot that takes it
    // --------------------------------------------------------------------------

    input  logic                  op_valid,
    input  logic [BLOCK_BITS-1:0] op_block,
    output logic                  op_read,
    input  logic                  side_read,
    input  logic [BLOCK_BITS-1:0] side_block,

    // --------------------------------------------------------------------------
    // Bit of the s0 block, and its change in s0
    // --------------------------------------------------------------------------

    input  logic                  s0_is_op,
    input  logic [BLOCK_BITS-1:0] s0_block,
    output logic                  s0_fenced,
    input  logic                  s0_set,
    input  logic                  s0_clear
);

  // Words of 64 bits match the widest one-read one-write macro
  localparam int unsigned WORD_WIDTH = (BLOCKS >= 128) ? 64 : BLOCKS / 2;
  localparam int unsigned WORD_BITS = $clog2(WORD_WIDTH);
  localparam int unsigned WORDS = BLOCKS / WORD_WIDTH;
  localparam int unsigned INDEX_BITS = $clog2(WORDS);

  function automatic logic [INDEX_BITS-1:0] index_of(logic [BLOCK_BITS-1:0] block);
    return INDEX_BITS'(block >> WORD_BITS);
  endfunction

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------

  logic                  walk_active_q;
  logic [INDEX_BITS-1:0] walk_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b1;
      walk_index_q  <= '0;
      init_done     <= 1'b0;
    end else if (walk_active_q) begin
      walk_index_q <= walk_index_q + 1'b1;
      if (walk_index_q == INDEX_BITS'(WORDS - 1)) begin
        walk_active_q <= 1'b0;
        init_done     <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------

  // The offered operation is read in the cycle before the slot, so the read
  // address never waits for the slot's choice. The window holds its payload
  // until the handshake, so the word read belongs to the operation taken.
  logic                  op_turn;
  logic                  rd_en;
  logic [INDEX_BITS-1:0] rd_index;
  logic [WORD_WIDTH-1:0] rd_word;
  logic                  op_read_q;
  logic                  side_read_q;
  logic [WORD_WIDTH-1:0] op_word_q;

  assign op_turn  = init_done && !slot && op_valid;
  assign rd_en    = op_turn || (slot && side_read);
  assign rd_index = slot ? index_of(side_block) : index_of(op_block);
  assign op_read  = op_read_q;

  // --------------------------------------------------------------------------
  // Writes in s0
  // --------------------------------------------------------------------------

  // A change is written back in s0 from the word that the same item read. s0
  // falls in the cycle of an operation's read, so a write of the same word
  // is forwarded into the word kept for the operation.
  logic                  wr_en;
  logic [WORD_WIDTH-1:0] wr_word;
  logic [WORD_WIDTH-1:0] s0_word;
  logic [ WORD_BITS-1:0] s0_bit;
  logic                  collide_q;
  logic [WORD_WIDTH-1:0] wr_word_q;

  assign s0_bit  = s0_block[WORD_BITS-1:0];
  assign s0_word = s0_is_op ? op_word_q : rd_word;
  assign wr_en   = s0_set || s0_clear;

  always_comb begin
    wr_word         = s0_word;
    wr_word[s0_bit] = s0_set;
  end

  assign s0_fenced = s0_is_op ? op_word_q[s0_bit] : side_read_q && rd_word[s0_bit];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_read_q   <= 1'b0;
      side_read_q <= 1'b0;
      collide_q   <= 1'b0;
    end else begin
      side_read_q <= slot && side_read;
      if (!slot) begin
        op_read_q <= op_turn;
        collide_q <= op_turn && wr_en && index_of(op_block) == index_of(s0_block);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!slot) begin
      wr_word_q <= wr_word;
    end
    if (slot && op_read_q) begin
      op_word_q <= collide_q ? wr_word_q : rd_word;
    end
  end

  // --------------------------------------------------------------------------
  // Array
  // --------------------------------------------------------------------------

  utm_ram_1r1w #(
      .WIDTH(WORD_WIDTH),
      .DEPTH(WORDS)
  ) u_fence_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_index),
      .rd_data(rd_word),
      .wr_en  (walk_active_q || wr_en),
      .wr_addr(walk_active_q ? walk_index_q : index_of(s0_block)),
      .wr_data(walk_active_q ? '0 : wr_word)
  );

endmodule
