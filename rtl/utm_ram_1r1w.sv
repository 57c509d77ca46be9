// ============================================================================
// utm_ram_1r1w.sv
// One-read one-write RAM wrapper
// ============================================================================

module utm_ram_1r1w
  import utm_ram_pkg::*;
#(
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned DEPTH     = 64,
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

  if (WIDTH < 1 || DEPTH < 2) begin : g_bad_size
    $error("utm_ram_1r1w needs WIDTH >= 1 and DEPTH >= 2");
  end

`ifdef UTM_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif

  logic [WIDTH-1:0] array_rd_data;

  // --------------------------------------------------------------------------
  // Array
  // --------------------------------------------------------------------------

  if (MACROS && WIDTH * DEPTH > REG_BITS_MAX) begin : g_macros
    utm_ram_1r1w_tiles #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiles (
        .clk    (clk),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(array_rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );
  end else begin : g_registers
    logic [WIDTH-1:0] mem       [DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data_q <= mem[rd_addr];
      end
    end

    assign array_rd_data = rd_data_q;
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

`ifdef SYNTHESIS
  assign rd_data = array_rd_data;
`else
  // Read data is defined only in the cycle after a read, and not at all when
  // the same cycle wrote the address read. The simulation model shows X then.
  logic read_q;
  logic collision_q;

  always_ff @(posedge clk) begin
    read_q      <= rd_en;
    collision_q <= rd_en && wr_en && rd_addr == wr_addr;
  end

  assign rd_data = (read_q && !collision_q) ? array_rd_data : 'x;
`endif

endmodule
