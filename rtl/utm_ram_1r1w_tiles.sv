// ============================================================================
// utm_ram_1r1w_tiles.sv
// One-read one-write array tiled on register file macros
// ============================================================================

module utm_ram_1r1w_tiles
  import utm_ram_pkg::*;
#(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 1024,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 rd_en,
    input  logic [ADDR_BITS-1:0] rd_addr,
    output logic [    WIDTH-1:0] rd_data,
    input  logic                 wr_en,
    input  logic [ADDR_BITS-1:0] wr_addr,
    input  logic [    WIDTH-1:0] wr_data
);

  // --------------------------------------------------------------------------
  // Tiling
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned KIND         = ram_1r1w_kind(WIDTH, DEPTH);
  localparam int unsigned MACRO_WIDTH  = ram_1r1w_width(KIND);
  localparam int unsigned MACRO_DEPTH  = ram_1r1w_depth(KIND);
  localparam int unsigned MACRO_ABITS  = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS      = ceil_div(WIDTH, MACRO_WIDTH);
  localparam int unsigned BANKS        = ceil_div(DEPTH, MACRO_DEPTH);
  localparam int unsigned BANK_BITS    = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int unsigned BANK_SLOTS   = (BANKS > 1) ? 1 << BANK_BITS : 1;
  // verilog_format: on

  logic [ MACRO_ABITS-1:0]                   rd_macro_addr;
  logic [ MACRO_ABITS-1:0]                   wr_macro_addr;
  logic [   BANK_BITS-1:0]                   rd_bank;
  logic [   BANK_BITS-1:0]                   wr_bank;
  logic [PADDED_WIDTH-1:0]                   wr_data_padded;
  logic [  BANK_SLOTS-1:0][PADDED_WIDTH-1:0] bank_rd_data;

  if (BANKS > 1) begin : g_banked
    assign rd_macro_addr = rd_addr[MACRO_ABITS-1:0];
    assign wr_macro_addr = wr_addr[MACRO_ABITS-1:0];
    assign rd_bank       = rd_addr[ADDR_BITS-1:MACRO_ABITS];
    assign wr_bank       = wr_addr[ADDR_BITS-1:MACRO_ABITS];
  end else begin : g_single
    assign rd_macro_addr = MACRO_ABITS'(rd_addr);
    assign wr_macro_addr = MACRO_ABITS'(wr_addr);
    assign rd_bank       = '0;
    assign wr_bank       = '0;
  end

  assign wr_data_padded = PADDED_WIDTH'(wr_data);

  // --------------------------------------------------------------------------
  // Macros
  // --------------------------------------------------------------------------

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      utm_ram_1r1w_macro #(
          .KIND(KIND)
      ) u_tile (
          .clk    (clk),
          .rd_en  (rd_en && rd_bank == BANK_BITS'(b)),
          .rd_addr(rd_macro_addr),
          .rd_data(bank_rd_data[b][c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wr_en  (wr_en && wr_bank == BANK_BITS'(b)),
          .wr_addr(wr_macro_addr),
          .wr_data(wr_data_padded[c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // --------------------------------------------------------------------------
  // Read bank select
  // --------------------------------------------------------------------------

  // Pad columns beyond WIDTH are written with zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_WIDTH-1:0] rd_data_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  if (BANKS > 1) begin : g_bank_select
    logic [BANK_BITS-1:0] rd_bank_q;

    // Bank slots past the last bank are never selected by a legal address
    for (genvar b = BANKS; b < BANK_SLOTS; b++) begin : g_spare
      assign bank_rd_data[b] = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_bank_q <= rd_bank;
      end
    end

    assign rd_data_padded = bank_rd_data[rd_bank_q];
  end else begin : g_one_bank
    assign rd_data_padded = bank_rd_data[0];
  end

  assign rd_data = rd_data_padded[WIDTH-1:0];

endmodule
