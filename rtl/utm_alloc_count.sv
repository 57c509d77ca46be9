// ============================================================================
// utm_alloc_count.sv
// One level of the free-count tree
// ============================================================================

module utm_alloc_count
  import utm_pkg::*;
#(
    parameter  int unsigned LEVEL      = 1,
    localparam int unsigned ROWS       = 1 << ((LEVEL - 1) * D_BITS),
    localparam int unsigned ROW_BITS   = (LEVEL > 1) ? (LEVEL - 1) * D_BITS : 1,
    localparam int unsigned NODE_BITS  = (LEVELS - LEVEL) * D_BITS + 1,
    localparam int unsigned DELTA_BITS = D_BITS + 2
) (
    input logic clk,
    input logic rst_n,

    // initialization walk
    input logic                init_valid,
    input logic [ROW_BITS-1:0] init_row,

    // count change of one leaf block: add, fence or unfence with a recount
    input logic                         change_valid,
    input logic        [BLOCK_BITS-1:0] change_block,
    input logic        [           1:0] change_kind,
    input logic signed [DELTA_BITS-1:0] change_value,

    // change as applied, passed to the levels above by the last level
    output logic                         applied_valid_s1,
    output logic        [BLOCK_BITS-1:0] applied_block_s1,
    output logic signed [DELTA_BITS-1:0] applied_value_s1,

    // row read, taken only in a cycle without a count change
    input  logic                probe_valid,
    input  logic [ROW_BITS-1:0] probe_row,
    output logic [       D-1:0] probe_nonzero_s1,
    output logic [       D-1:0] probe_used_s1,

    // count change as written, for the checker
    output logic                  upd_valid_s1,
    output logic [BLOCK_BITS-1:0] upd_node_s1,
    output logic [ NODE_BITS-1:0] upd_before_s1,
    output logic [ NODE_BITS-1:0] upd_after_s1
);

  localparam int unsigned DEPTH = (ROWS > 1) ? ROWS : 2;
  localparam int unsigned SHIFT = (LEVELS - 1 - LEVEL) * D_BITS;
  localparam bit LAST = LEVEL == LEVELS - 1;

  typedef logic [D-1:0][NODE_BITS-1:0] row_t;

  localparam logic [NODE_BITS-1:0] FULL = NODE_BITS'(1) << ((LEVELS - LEVEL) * D_BITS);

  // A fenced block holds this code in the last level, above any count, and
  // counts as zero in every level above it.
  localparam logic [NODE_BITS-1:0] FENCED = '1;

  localparam logic [1:0] CHANGE_FENCE = 2'd1;
  localparam logic [1:0] CHANGE_UNFENCE = 2'd2;

  // --------------------------------------------------------------------------
  // Read
  // --------------------------------------------------------------------------

  logic [   BLOCK_BITS-1:0] node;
  logic [     ROW_BITS-1:0] change_row;
  logic                     rd_en;
  logic [     ROW_BITS-1:0] rd_row;
  logic [$clog2(DEPTH)-1:0] rd_addr;
  row_t                     rd_data;

  assign node       = change_block >> SHIFT;
  assign change_row = (LEVEL > 1) ? ROW_BITS'(node >> D_BITS) : '0;
  assign rd_en      = change_valid || probe_valid;
  assign rd_row     = change_valid ? change_row : (LEVEL > 1) ? probe_row : '0;
  assign rd_addr    = $clog2(DEPTH)'(rd_row);

  logic                         upd_valid_q;
  logic        [  ROW_BITS-1:0] row_q;
  logic        [    D_BITS-1:0] column_q;
  logic        [           1:0] kind_q;
  logic signed [DELTA_BITS-1:0] value_q;
  logic        [BLOCK_BITS-1:0] block_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
    end else begin
      upd_valid_q <= change_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      row_q <= rd_row;
    end
    if (change_valid) begin
      column_q <= node[D_BITS-1:0];
      kind_q   <= change_kind;
      value_q  <= change_value;
      block_q  <= change_block;
    end
  end

  // --------------------------------------------------------------------------
  // Modify and write
  // --------------------------------------------------------------------------

  // The row written in the previous cycle was not yet visible to the read,
  // so it is forwarded.
  logic                         wr_en;
  logic        [  ROW_BITS-1:0] wr_row;
  row_t                         wr_data;
  logic                         last_valid_q;
  logic        [  ROW_BITS-1:0] last_row_q;
  row_t                         last_data_q;
  row_t                         row_s1;
  logic        [ NODE_BITS-1:0] count_s1;
  logic        [ NODE_BITS-1:0] count_new;
  logic                         fenced_s1;
  logic signed [DELTA_BITS-1:0] applied_s1;

  assign row_s1    = (last_valid_q && last_row_q == row_q) ? last_data_q : rd_data;
  assign count_s1  = row_s1[column_q];
  assign fenced_s1 = LAST && count_s1 == FENCED;

  always_comb begin
    count_new  = count_s1 + NODE_BITS'(value_q);
    applied_s1 = value_q;
    if (LAST) begin
      unique case (kind_q)
        CHANGE_FENCE: begin
          count_new  = FENCED;
          applied_s1 = fenced_s1 ? '0 : -DELTA_BITS'(count_s1);
        end
        CHANGE_UNFENCE: begin
          count_new  = NODE_BITS'(value_q);
          applied_s1 = fenced_s1 ? value_q : value_q - DELTA_BITS'(count_s1);
        end
        default: begin
          if (fenced_s1) begin
            count_new  = count_s1;
            applied_s1 = '0;
          end
        end
      endcase
    end
  end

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
  // Probe answers and checker views
  // --------------------------------------------------------------------------

  always_comb begin
    for (int c = 0; c < D; c++) begin
      probe_nonzero_s1[c] = row_s1[c] != '0 && !(LAST && row_s1[c] == FENCED);
      probe_used_s1[c]    = row_s1[c] != FULL;
    end
  end

  assign applied_valid_s1 = upd_valid_q && applied_s1 != '0;
  assign applied_block_s1 = block_q;
  assign applied_value_s1 = applied_s1;

  assign upd_valid_s1 = upd_valid_q;
  assign upd_node_s1 = BLOCK_BITS'({row_q, column_q});
  assign upd_before_s1 = count_s1;
  assign upd_after_s1 = count_new;

endmodule
