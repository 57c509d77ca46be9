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

    // --------------------------------------------------------------------------
    // Read in the cycle an item is taken into s0
    // --------------------------------------------------------------------------

    input logic                  rd_en,
    input logic [BLOCK_BITS-1:0] rd_block,

    // --------------------------------------------------------------------------
    // Bit of the s0 block, and its change in s0
    // --------------------------------------------------------------------------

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
  // Array
  // --------------------------------------------------------------------------

  // A change is written back in s0 from the word that the same item read.
  // Items enter s0 every other cycle, so no other write falls between the
  // read and the write, and a read never meets a write of the same cycle.
  logic [WORD_WIDTH-1:0] rd_word;
  logic [WORD_WIDTH-1:0] wr_word;
  logic [ WORD_BITS-1:0] s0_bit;
  logic [INDEX_BITS-1:0] s0_index;
  logic                  read_q;

  assign s0_bit   = s0_block[WORD_BITS-1:0];
  assign s0_index = INDEX_BITS'(s0_block >> WORD_BITS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= rd_en;
    end
  end

  assign s0_fenced = read_q && rd_word[s0_bit];

  always_comb begin
    wr_word         = rd_word;
    wr_word[s0_bit] = s0_set;
  end

  utm_ram_1r1w #(
      .WIDTH(WORD_WIDTH),
      .DEPTH(WORDS)
  ) u_fence_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(INDEX_BITS'(rd_block >> WORD_BITS)),
      .rd_data(rd_word),
      .wr_en  (walk_active_q || (read_q && (s0_set || s0_clear))),
      .wr_addr(walk_active_q ? walk_index_q : s0_index),
      .wr_data(walk_active_q ? '0 : wr_word)
  );

endmodule
