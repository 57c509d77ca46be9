// ============================================================================
// utm_ram_1rw.sv
// One-port RAM wrapper
// ============================================================================

module utm_ram_1rw
  import utm_ram_pkg::*;
#(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 64,
    localparam int unsigned ADDR_BITS = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 en,
    input  logic                 we,
    input  logic [ADDR_BITS-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  if (WIDTH < 1 || DEPTH < 2) begin : g_bad_size
    $error("utm_ram_1rw needs WIDTH >= 1 and DEPTH >= 2");
  end

`ifdef UTM_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif

  logic [WIDTH-1:0] array_rdata;

  // --------------------------------------------------------------------------
  // Array
  // --------------------------------------------------------------------------

  if (MACROS && WIDTH * DEPTH > REG_BITS_MAX) begin : g_macros
    utm_ram_1rw_tiles #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiles (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(array_rdata)
    );
  end else begin : g_registers
    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata_q <= mem[addr];
      end
    end

    assign array_rdata = rdata_q;
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

`ifdef SYNTHESIS
  assign rdata = array_rdata;
`else
  // Read data is defined only in the cycle after a read. The simulation model
  // shows X in every other cycle so that a user who relies on a held value
  // fails its tests.
  logic read_q;

  always_ff @(posedge clk) begin
    read_q <= en && !we;
  end

  assign rdata = read_q ? array_rdata : 'x;
`endif

endmodule
