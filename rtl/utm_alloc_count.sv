// ============================================================================
// utm_alloc_count.sv
// One level of the free-count tree
// ============================================================================

module utm_alloc_count
  import utm_pkg::*;
#(
    parameter  int unsigned LEVEL     = 1,
    localparam int unsigned ROWS      = 1 << ((LEVEL - 1) * D_BITS),
    localparam int unsigned ROW_BITS  = (LEVEL > 1) ? (LEVEL - 1) * D_BITS : 1,
    localparam int unsigned NODE_BITS = (LEVELS - LEVEL) * D_BITS + 1
) (
    input logic clk,
    input logic rst_n,

    // initialization walk
    input logic                init_valid,
    input logic [ROW_BITS-1:0] init_row,

    // count change of one leaf block
    input logic         delta_valid,
    input count_delta_t delta,

    // descent read, taken only in a cycle without a count change
    input  logic                descent_valid,
    input  logic [ROW_BITS-1:0] descent_row,
    output logic                descent_valid_s1,
    output logic [       D-1:0] descent_nonzero_s1,

    // count change as written, for the checker
    output logic                  upd_valid_s1,
    output logic [BLOCK_BITS-1:0] upd_node_s1,
    output logic [ NODE_BITS-1:0] upd_before_s1,
    output logic [ NODE_BITS-1:0] upd_after_s1
);

  localparam int unsigned DEPTH = (ROWS > 1) ? ROWS : 2;
  localparam int unsigned SHIFT = (LEVELS - 1 - LEVEL) * D_BITS;

  typedef logic [D-1:0][NODE_BITS-1:0] row_t;

  localparam logic [NODE_BITS-1:0] FULL = NODE_BITS'(1) << ((LEVELS - LEVEL) * D_BITS);

  // --------------------------------------------------------------------------
  // Read
  // --------------------------------------------------------------------------

  logic [   BLOCK_BITS-1:0] node;
  logic [     ROW_BITS-1:0] delta_row;
  logic                     rd_en;
  logic [     ROW_BITS-1:0] rd_row;
  logic [$clog2(DEPTH)-1:0] rd_addr;
  row_t                     rd_data;

  assign node      = delta.block >> SHIFT;
  assign delta_row = (LEVEL > 1) ? ROW_BITS'(node >> D_BITS) : '0;
  assign rd_en     = delta_valid || descent_valid;
  assign rd_row    = delta_valid ? delta_row : descent_row;
  assign rd_addr   = $clog2(DEPTH)'(rd_row);

  logic                upd_valid_q;
  logic [ROW_BITS-1:0] row_q;
  logic [  D_BITS-1:0] column_q;
  logic                dec_q;
  logic [    D_BITS:0] amount_q;
  logic                descent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
      descent_q   <= 1'b0;
    end else begin
      upd_valid_q <= delta_valid;
      descent_q   <= descent_valid && !delta_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      row_q <= rd_row;
    end
    if (delta_valid) begin
      column_q <= node[D_BITS-1:0];
      dec_q    <= delta.dec;
      amount_q <= delta.amount;
    end
  end

  // --------------------------------------------------------------------------
  // Modify and write
  // --------------------------------------------------------------------------

  // The row written in the previous cycle was not yet visible to the read,
  // so it is forwarded.
  logic                 wr_en;
  logic [ ROW_BITS-1:0] wr_row;
  row_t                 wr_data;
  logic                 last_valid_q;
  logic [ ROW_BITS-1:0] last_row_q;
  row_t                 last_data_q;
  row_t                 row_s1;
  logic [NODE_BITS-1:0] count_s1;
  logic [NODE_BITS-1:0] count_new;

  assign row_s1    = (last_valid_q && last_row_q == row_q) ? last_data_q : rd_data;
  assign count_s1  = row_s1[column_q];
  assign count_new = dec_q ? count_s1 - NODE_BITS'(amount_q) : count_s1 + NODE_BITS'(amount_q);

  always_comb begin
    wr_en   = 1'b0;
    wr_row  = row_q;
    wr_data = row_s1;
    if (init_valid) begin
      wr_en   = 1'b1;
      wr_row  = init_row;
      wr_data = {D{FULL}};
    end else if (upd_valid_q) begin
      wr_en             = 1'b1;
      wr_data[column_q] = count_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      last_row_q  <= wr_row;
      last_data_q <= wr_data;
    end
  end

  utm_ram_1r1w #(
      .WIDTH(D * NODE_BITS),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  (wr_en),
      .wr_addr($clog2(DEPTH)'(wr_row)),
      .wr_data(wr_data)
  );

  // --------------------------------------------------------------------------
  // Descent and checker views
  // --------------------------------------------------------------------------

  assign descent_valid_s1 = descent_q;

  always_comb begin
    for (int c = 0; c < D; c++) begin
      descent_nonzero_s1[c] = row_s1[c] != '0;
    end
  end

  assign upd_valid_s1  = upd_valid_q;
  assign upd_node_s1   = BLOCK_BITS'({row_q, column_q});
  assign upd_before_s1 = count_s1;
  assign upd_after_s1  = count_new;

endmodule
