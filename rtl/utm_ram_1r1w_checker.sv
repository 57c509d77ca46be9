// ============================================================================
// utm_ram_1r1w_checker.sv
// Port assertions of the one-read one-write RAM wrapper
// ============================================================================

// Simulation only
`ifndef SYNTHESIS
module utm_ram_1r1w_checker #(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 64,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
    input logic                 clk,
    input logic                 rd_en,
    input logic [ADDR_BITS-1:0] rd_addr,
    input logic [    WIDTH-1:0] rd_data,
    input logic                 wr_en,
    input logic [ADDR_BITS-1:0] wr_addr,
    input logic [    WIDTH-1:0] wr_data
);

  // --------------------------------------------------------------------------
  // Checker state
  // --------------------------------------------------------------------------

  // The RAM has no reset, so its user may leave the enables X until its own
  // reset. Checks start once both enables have been driven.
  logic             driven;
  logic [DEPTH-1:0] written;
  logic             collision;

  initial begin
    driven  = 1'b0;
    written = '0;
  end

  always @(posedge clk) begin
    if (!$isunknown({rd_en, wr_en})) begin
      driven <= 1'b1;
    end
    if (wr_en === 1'b1 && !$isunknown(wr_addr) && 32'(wr_addr) < DEPTH) begin
      written[wr_addr] <= 1'b1;
    end
  end

  assign collision = rd_en && wr_en && rd_addr == wr_addr;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_en_known :
  assert property (@(posedge clk) driven |-> !$isunknown({rd_en, wr_en}))
  else $error("read or write enable is X");

  a_rd_addr_known :
  assert property (@(posedge clk) driven && rd_en |-> !$isunknown(rd_addr))
  else $error("read address is X during a read");

  a_wr_addr_known :
  assert property (@(posedge clk) driven && wr_en |-> !$isunknown(wr_addr))
  else $error("write address is X during a write");

  a_rd_addr_range :
  assert property (@(posedge clk) driven && rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("read address %0d beyond depth %0d", rd_addr, DEPTH);

  a_wr_addr_range :
  assert property (@(posedge clk) driven && wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("write address %0d beyond depth %0d", wr_addr, DEPTH);

  a_read_known :
  assert property (@(posedge clk) driven && rd_en && !collision && written[rd_addr] |=> !$isunknown(
      rd_data
  ))
  else $error("read data is X after a read of a written row");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_read_and_write :
  cover property (@(posedge clk) driven && rd_en && wr_en && !collision);
  c_collision :
  cover property (@(posedge clk) driven && collision);
  c_write_then_read :
  cover property (@(posedge clk) driven && wr_en ##1 rd_en && rd_addr == $past(wr_addr));

  // wr_data is only stored
  logic unused_wr_data;
  assign unused_wr_data = ^wr_data;

endmodule

bind utm_ram_1r1w utm_ram_1r1w_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data)
);

`endif
