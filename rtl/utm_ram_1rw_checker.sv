// ============================================================================
// utm_ram_1rw_checker.sv
// Port assertions of the one-port RAM wrapper
// ============================================================================

// Simulation only
`ifndef SYNTHESIS
module utm_ram_1rw_checker #(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 64,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
    input logic                 clk,
    input logic                 en,
    input logic                 we,
    input logic [ADDR_BITS-1:0] addr,
    input logic [    WIDTH-1:0] wdata,
    input logic [    WIDTH-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Checker state
  // --------------------------------------------------------------------------

  // The RAM has no reset, so its user may leave the enable X until its own
  // reset. Checks start once the enable has been driven.
  logic             driven;
  logic [DEPTH-1:0] written;

  initial begin
    driven  = 1'b0;
    written = '0;
  end

  always @(posedge clk) begin
    if (!$isunknown(en)) begin
      driven <= 1'b1;
    end
    if (en === 1'b1 && we === 1'b1 && !$isunknown(addr) && 32'(addr) < DEPTH) begin
      written[addr] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  a_en_known :
  assert property (@(posedge clk) driven |-> !$isunknown(en))
  else $error("enable is X");

  a_access_known :
  assert property (@(posedge clk) driven && en |-> !$isunknown({we, addr}))
  else $error("write enable or address is X during an access");

  a_addr_range :
  assert property (@(posedge clk) driven && en |-> 32'(addr) < DEPTH)
  else $error("address %0d beyond depth %0d", addr, DEPTH);

  a_read_known :
  assert property (@(posedge clk) driven && en && !we && written[addr] |=> !$isunknown(rdata))
  else $error("read data is X after a read of a written row");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------

  c_write :
  cover property (@(posedge clk) driven && en && we);
  c_read :
  cover property (@(posedge clk) driven && en && !we && written[addr]);
  c_write_then_read :
  cover property (@(posedge clk) driven && en && we ##1 en && !we && addr == $past(addr));

  // wdata is only stored
  logic unused_wdata;
  assign unused_wdata = ^wdata;

endmodule

bind utm_ram_1rw utm_ram_1rw_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_checker (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);

`endif
