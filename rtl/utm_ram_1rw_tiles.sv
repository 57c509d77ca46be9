// ============================================================================
// utm_ram_1rw_tiles.sv
// One-port array tiled on one-port macros
// ============================================================================

module utm_ram_1rw_tiles
  import utm_ram_pkg::*;
#(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 1024,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [ADDR_BITS-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Tiling
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned KIND         = ram_1rw_kind(WIDTH, DEPTH);
  localparam int unsigned MACRO_WIDTH  = ram_1rw_width(KIND);
  localparam int unsigned MACRO_DEPTH  = ram_1rw_depth(KIND);
  localparam int unsigned MACRO_ABITS  = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS      = ceil_div(WIDTH, MACRO_WIDTH);
  localparam int unsigned BANKS        = ceil_div(DEPTH, MACRO_DEPTH);
  localparam int unsigned BANK_BITS    = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int unsigned BANK_SLOTS   = (BANKS > 1) ? 1 << BANK_BITS : 1;
  // verilog_format: on

  logic [ MACRO_ABITS-1:0]                   macro_addr;
  logic [   BANK_BITS-1:0]                   bank;
  logic [PADDED_WIDTH-1:0]                   wdata_padded;
  logic [  BANK_SLOTS-1:0][PADDED_WIDTH-1:0] bank_rdata;

  // A shallow array uses the low rows of one bank
  if (BANKS > 1) begin : g_banked
    assign macro_addr = addr[MACRO_ABITS-1:0];
    assign bank       = addr[ADDR_BITS-1:MACRO_ABITS];
  end else begin : g_single
    assign macro_addr = MACRO_ABITS'(addr);
    assign bank       = '0;
  end

  assign wdata_padded = PADDED_WIDTH'(wdata);

  // --------------------------------------------------------------------------
  // Macros
  // --------------------------------------------------------------------------

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar c = 0; c < COLUMNS; c++) begin : g_column
      utm_ram_1rw_macro #(
          .KIND(KIND)
      ) u_tile (
          .clk  (clk),
          .en   (en && bank == BANK_BITS'(b)),
          .we   (we),
          .addr (macro_addr),
          .wdata(wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rdata(bank_rdata[b][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // --------------------------------------------------------------------------
  // Read bank select
  // --------------------------------------------------------------------------

  // Pad columns beyond WIDTH are written with zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_WIDTH-1:0] rdata_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  if (BANKS > 1) begin : g_bank_select
    logic [BANK_BITS-1:0] bank_q;

    // Bank slots past the last bank are never selected by a legal address
    for (genvar b = BANKS; b < BANK_SLOTS; b++) begin : g_spare
      assign bank_rdata[b] = '0;
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        bank_q <= bank;
      end
    end

    assign rdata_padded = bank_rdata[bank_q];
  end else begin : g_one_bank
    assign rdata_padded = bank_rdata[0];
  end

  assign rdata = rdata_padded[WIDTH-1:0];

endmodule
