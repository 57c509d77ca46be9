// ============================================================================
// utm_level.sv
// One on-chip heap level with its update pipeline
// ============================================================================

module utm_level
  import utm_pkg::*;
#(
    parameter int unsigned LEVEL = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [TIME_BITS-1:0] now,
    output logic                 init_done,

    // updates from the level below and to the level above
    input  logic    child_upd_valid,
    input  update_t child_upd,
    output logic    parent_upd_valid,
    output update_t parent_upd,

    // row reads of the root walks
    input  logic                  root_rd_valid,
    input  logic [BLOCK_BITS-1:0] root_rd_row,
    output logic                  root_rd_ready,
    output logic                  root_rd_ack,
    output min_t [         D-1:0] root_rd_data
);

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------

  // verilog_format: off
  localparam int unsigned INDEX_BITS    = (LEVELS - LEVEL) * D_BITS;
  localparam int unsigned OFFSET_BITS   = INDEX_BITS + D_BITS;
  localparam int unsigned NODE_BITS     = LEVEL * D_BITS;
  localparam int unsigned ROW_BITS      = (LEVEL - 1) * D_BITS;
  localparam int unsigned ROWS          = 1 << ROW_BITS;
  localparam int unsigned ROW_ADDR_BITS = (ROW_BITS > 0) ? ROW_BITS : 1;
  // verilog_format: on

  // Stages: s0 read, s1 forward and merge, s2 .. s(TREE+1) tree, WR write,
  // ECHO holds the row written in the cycle before
  // verilog_format: off
  localparam int unsigned TREE     = (D_BITS + 1) / 2;
  localparam int unsigned WR       = TREE + 2;
  localparam int unsigned ECHO     = TREE + 3;
  localparam int unsigned FORWARDS = TREE + 2;
  // verilog_format: on

  typedef struct packed {
    logic                  valid;
    logic [TIME_BITS-1:0]  deadline;
    logic [INDEX_BITS-1:0] index;
  } entry_t;

  // offset is {position in the row, index within the entry's subtree}
  typedef struct packed {
    logic                   valid;
    logic [TIME_BITS-1:0]   deadline;
    logic [OFFSET_BITS-1:0] offset;
  } row_min_t;

  typedef struct packed {
    row_min_t       min;
    entry_t [D-1:0] entry;
  } row_t;

  typedef struct packed {
    logic [ROW_ADDR_BITS-1:0] row;
    logic                     pop;
    logic                     gate;
    logic [GATE_BITS-1:0]     gate_id;
  } stage_msg_t;

  // verilog_format: off
  localparam int unsigned ROW_WORD_BITS = $bits(row_t);
  localparam bit          USE_RAM       = LEVEL > 1 && ROWS * ROW_WORD_BITS > 4096;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Row storage
  // --------------------------------------------------------------------------

  logic                     store_rd_en;
  logic [ROW_ADDR_BITS-1:0] store_rd_addr;
  row_t                     store_rd_data;
  logic                     store_wr_en;
  logic [ROW_ADDR_BITS-1:0] store_wr_addr;
  row_t                     store_wr_data;

  if (USE_RAM) begin : g_ram
    utm_ram_1r1w #(
        .WIDTH(ROW_WORD_BITS),
        .DEPTH(ROWS)
    ) u_rows (
        .clk    (clk),
        .rd_en  (store_rd_en),
        .rd_addr(store_rd_addr),
        .rd_data(store_rd_data),
        .wr_en  (store_wr_en),
        .wr_addr(store_wr_addr),
        .wr_data(store_wr_data)
    );
  end else begin : g_registers
    row_t rows_q    [ROWS];
    row_t rd_data_q;

    always_ff @(posedge clk) begin
      if (store_wr_en) begin
        rows_q[store_wr_addr] <= store_wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (store_rd_en) begin
        rd_data_q <= rows_q[store_rd_addr];
      end
    end

    assign store_rd_data = rd_data_q;
  end

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------

  logic [ROW_ADDR_BITS-1:0] init_row_q;
  logic                     init_done_q;
  logic                     init_last;

  assign init_last = init_row_q == ROW_ADDR_BITS'(ROWS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row_q  <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_row_q  <= init_row_q + 1'b1;
      init_done_q <= init_last;
    end
  end

  assign init_done = init_done_q;

  // --------------------------------------------------------------------------
  // In-flight stages
  // --------------------------------------------------------------------------

  // Stage k holds the update that is k-1 stages ahead of s1. Rows are kept as
  // merged in s1, so a younger update to the same row can take them.
  logic                           stage_valid_q       [  1:WR];
  logic                           stage_write_q       [  1:WR];
  stage_msg_t                     stage_msg_q         [  1:WR];
  entry_t     [            D-1:0] stage_entry_q       [2:ECHO];

  // s1 forward choice and stored minimum, carried to WR
  logic       [       FORWARDS:1] stage_forward_q     [  1:WR];
  row_min_t                       stage_old_min_q     [  2:WR];

  // --------------------------------------------------------------------------
  // s0: read
  // --------------------------------------------------------------------------

  min_t                           child_min;
  stage_msg_t                     msg_s0;
  logic       [       D_BITS-1:0] pos_s0;
  entry_t                         entry_s0;
  entry_t                         entry_s1;
  logic                           write_s0;
  logic       [       FORWARDS:1] match_s0;
  logic       [       FORWARDS:1] forward_s0;
  logic                           prefetch_s0;
  logic       [ROW_ADDR_BITS-1:0] prefetch_row_s0;
  logic       [       FORWARDS:1] prefetch_match_s0;
  logic       [       FORWARDS:1] prefetch_forward_s0;

  if (LEVEL > 1) begin : g_row
    assign msg_s0.row      = child_upd.node[NODE_BITS-1:D_BITS];
    assign prefetch_row_s0 = root_rd_row[ROW_ADDR_BITS-1:0];
  end else begin : g_single_row
    assign msg_s0.row      = '0;
    assign prefetch_row_s0 = '0;
  end

  // node and row bits above this level are zero
  logic unused_upper_bits;
  assign unused_upper_bits = ^{child_upd.node, child_min.slot, root_rd_row};

  assign msg_s0.pop        = child_upd.pop;
  assign msg_s0.gate       = child_upd.gate;
  assign msg_s0.gate_id    = child_upd.gate_id;

  assign child_min         = child_upd.min;
  assign pos_s0            = child_upd.node[D_BITS-1:0];
  assign entry_s0.valid    = child_min.valid;
  assign entry_s0.deadline = child_min.deadline;
  assign entry_s0.index    = child_min.slot[INDEX_BITS-1:0];

  assign write_s0          = child_upd_valid && child_upd.upd;

  // An older update to the same row that will still be in flight next cycle
  // supplies the row. Stage k now is stage k+1 then, k stages ahead of s1.
  for (genvar k = 1; k <= FORWARDS; k++) begin : g_match
    assign match_s0[k] = stage_write_q[k] && stage_msg_q[k].row == msg_s0.row;
  end

  // youngest match wins
  always_comb begin
    forward_s0 = '0;
    for (int k = FORWARDS; k >= 1; k--) begin
      if (match_s0[k]) begin
        forward_s0    = '0;
        forward_s0[k] = 1'b1;
      end
    end
  end

  // Root reads take cycles without an entry update, so an update always has
  // the read port. A read of a row with updates still in flight takes the
  // youngest one's merged entries in the next cycle, as an update would.
  assign root_rd_ready = init_done_q && !write_s0;
  assign prefetch_s0   = root_rd_valid && root_rd_ready;

  for (genvar k = 1; k <= FORWARDS; k++) begin : g_prefetch_match
    assign prefetch_match_s0[k] = stage_write_q[k] && stage_msg_q[k].row == prefetch_row_s0;
  end

  always_comb begin
    prefetch_forward_s0 = '0;
    for (int k = FORWARDS; k >= 1; k--) begin
      if (prefetch_match_s0[k]) begin
        prefetch_forward_s0    = '0;
        prefetch_forward_s0[k] = 1'b1;
      end
    end
  end

  assign store_rd_en   = write_s0 || prefetch_s0;
  assign store_rd_addr = write_s0 ? msg_s0.row : prefetch_row_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q[1] <= 1'b0;
      stage_write_q[1] <= 1'b0;
    end else begin
      stage_valid_q[1] <= child_upd_valid;
      stage_write_q[1] <= write_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (child_upd_valid) begin
      stage_msg_q[1]     <= msg_s0;
      stage_forward_q[1] <= forward_s0;
    end
  end

  // Every entry gets its own registered source select, because a shared
  // position or forward choice fans out to the whole row in front of the
  // subtract of now.
  logic [D-1:0]             take_new_s1_q;
  logic [D-1:0]             take_store_s1_q;
  logic [D-1:0][FORWARDS:1] take_forward_s1_q;

  always_ff @(posedge clk) begin
    if (write_s0) begin
      entry_s1 <= entry_s0;
      for (int i = 0; i < D; i++) begin
        take_new_s1_q[i]     <= pos_s0 == D_BITS'(i);
        take_store_s1_q[i]   <= pos_s0 != D_BITS'(i) && forward_s0 == '0;
        take_forward_s1_q[i] <= pos_s0 != D_BITS'(i) ? forward_s0 : '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // s1: forward, merge, subtract now
  // --------------------------------------------------------------------------

  stage_msg_t                             msg_s1;
  logic                                   write_s1;
  logic       [FORWARDS:1]                forward_s1;
  entry_t     [     D-1:0]                merged_s1;
  logic       [     D-1:0][TIME_BITS-1:0] key_s1;
  logic       [     D-1:0][TIME_BITS-1:0] key_s2;

  assign msg_s1     = stage_msg_q[1];
  assign write_s1   = stage_write_q[1];
  assign forward_s1 = stage_forward_q[1];

  always_comb begin
    for (int i = 0; i < D; i++) begin
      merged_s1[i] = take_new_s1_q[i] ? entry_s1 : '0;
      merged_s1[i] |= take_store_s1_q[i] ? store_rd_data.entry[i] : '0;
      for (int k = 1; k <= FORWARDS; k++) begin
        merged_s1[i] |= take_forward_s1_q[i][k] ? stage_entry_q[k+1][i] : '0;
      end
    end
  end

  for (genvar i = 0; i < D; i++) begin : g_key
    assign key_s1[i] = key_of(merged_s1[i].deadline, now);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q[2] <= 1'b0;
      stage_write_q[2] <= 1'b0;
    end else begin
      stage_valid_q[2] <= stage_valid_q[1];
      stage_write_q[2] <= write_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      stage_msg_q[2]     <= msg_s1;
      stage_forward_q[2] <= forward_s1;
    end
  end

  // the row and stored minimum are read only for an entry update
  always_ff @(posedge clk) begin
    if (write_s1) begin
      stage_entry_q[2]   <= merged_s1;
      stage_old_min_q[2] <= store_rd_data.min;
      key_s2             <= key_s1;
    end
  end

  // --------------------------------------------------------------------------
  // s2 .. WR: comparator tree
  // --------------------------------------------------------------------------

  logic [         D-1:0]                 tree_entry_valid;
  logic [         D-1:0][ TIME_BITS-1:0] tree_deadline;
  logic [         D-1:0][INDEX_BITS-1:0] tree_index;
  logic [      TREE-1:0]                 tree_load;
  logic                                  tree_entry_valid_wr;
  logic [ TIME_BITS-1:0]                 tree_deadline_wr;
  logic [INDEX_BITS-1:0]                 tree_index_wr;
  logic [    D_BITS-1:0]                 tree_pos_wr;

  for (genvar i = 0; i < D; i++) begin : g_leaf
    assign tree_entry_valid[i] = stage_entry_q[2][i].valid;
    assign tree_deadline[i]    = stage_entry_q[2][i].deadline;
    assign tree_index[i]       = stage_entry_q[2][i].index;
  end

  for (genvar k = 0; k < TREE; k++) begin : g_tree_load
    assign tree_load[k] = stage_write_q[k+2];
  end

  utm_level_tree #(
      .LEAVES    (D),
      .INDEX_BITS(INDEX_BITS)
  ) u_tree (
      .clk            (clk),
      .in_load        (tree_load),
      .in_entry_valid (tree_entry_valid),
      .in_key         (key_s2),
      .in_deadline    (tree_deadline),
      .in_index       (tree_index),
      .out_entry_valid(tree_entry_valid_wr),
      .out_deadline   (tree_deadline_wr),
      .out_index      (tree_index_wr),
      .out_pos        (tree_pos_wr)
  );

  for (genvar k = 3; k <= WR; k++) begin : g_carry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid_q[k] <= 1'b0;
        stage_write_q[k] <= 1'b0;
      end else begin
        stage_valid_q[k] <= stage_valid_q[k-1];
        stage_write_q[k] <= stage_write_q[k-1];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid_q[k-1]) begin
        stage_msg_q[k]     <= stage_msg_q[k-1];
        stage_forward_q[k] <= stage_forward_q[k-1];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_write_q[k-1]) begin
        stage_entry_q[k]   <= stage_entry_q[k-1];
        stage_old_min_q[k] <= stage_old_min_q[k-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // WR: write the row, decide the message
  // --------------------------------------------------------------------------

  stage_msg_t              msg_wr;
  logic                    write_wr;
  logic       [FORWARDS:1] forward_wr;
  row_min_t                new_min_wr;
  row_min_t                old_min_wr;
  logic                    changed_wr;
  logic                    send_wr;

  // minimum written k cycles ago, for updates that forwarded from stage k+1
  row_min_t                written_min_q[1:FORWARDS];

  assign msg_wr = stage_msg_q[WR];
  assign write_wr = stage_write_q[WR];
  assign forward_wr = stage_forward_q[WR];

  assign new_min_wr = tree_entry_valid_wr ?
      '{valid: 1'b1, deadline: tree_deadline_wr, offset: {tree_pos_wr, tree_index_wr}}
      : '0;

  // The stored minimum of a forwarded row was not known at s1. It is the one
  // written by the update forwarded from, k cycles before this one.
  always_comb begin
    old_min_wr = (forward_wr == '0) ? stage_old_min_q[WR] : '0;
    for (int k = 1; k <= FORWARDS; k++) begin
      old_min_wr |= forward_wr[k] ? written_min_q[k] : '0;
    end
  end

  assign changed_wr = new_min_wr != old_min_wr;
  assign send_wr    = stage_valid_q[WR] && ((write_wr && changed_wr) || msg_wr.pop || msg_wr.gate);

  always_ff @(posedge clk) begin
    written_min_q[1] <= new_min_wr;
    for (int k = 2; k <= FORWARDS; k++) begin
      written_min_q[k] <= written_min_q[k-1];
    end
  end

  assign store_wr_en   = write_wr || !init_done_q;
  assign store_wr_addr = init_done_q ? msg_wr.row : init_row_q;
  assign store_wr_data = init_done_q ? '{min: new_min_wr, entry: stage_entry_q[WR]} : '0;

  // --------------------------------------------------------------------------
  // ECHO
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (write_wr) begin
      stage_entry_q[ECHO] <= stage_entry_q[WR];
    end
  end

  // --------------------------------------------------------------------------
  // Message to the level above
  // --------------------------------------------------------------------------

  update_t parent_upd_d;
  min_t    parent_min_d;

  assign parent_min_d.valid    = new_min_wr.valid;
  assign parent_min_d.deadline = new_min_wr.deadline;
  assign parent_min_d.slot     = SLOT_BITS'({msg_wr.row, new_min_wr.offset});

  assign parent_upd_d.upd      = write_wr && changed_wr;
  assign parent_upd_d.node     = BLOCK_BITS'(msg_wr.row);
  assign parent_upd_d.min      = parent_min_d;
  assign parent_upd_d.pop      = msg_wr.pop;
  assign parent_upd_d.gate     = msg_wr.gate;
  assign parent_upd_d.gate_id  = msg_wr.gate_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parent_upd_valid <= 1'b0;
    end else begin
      parent_upd_valid <= send_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (send_wr) begin
      parent_upd <= parent_upd_d;
    end
  end

  // --------------------------------------------------------------------------
  // Prefetch read data
  // --------------------------------------------------------------------------

  logic                       prefetch_s1;
  logic   [       FORWARDS:1] prefetch_forward_s1;
  logic   [ROW_ADDR_BITS-1:0] prefetch_row_s1;
  entry_t [            D-1:0] prefetch_entry_s1;
  min_t   [            D-1:0] prefetch_data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefetch_s1 <= 1'b0;
    end else begin
      prefetch_s1 <= prefetch_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_s0) begin
      prefetch_row_s1     <= prefetch_row_s0;
      prefetch_forward_s1 <= prefetch_forward_s0;
    end
  end

  always_comb begin
    prefetch_entry_s1 = (prefetch_forward_s1 == '0) ? store_rd_data.entry : '0;
    for (int k = 1; k <= FORWARDS; k++) begin
      prefetch_entry_s1 |= prefetch_forward_s1[k] ? stage_entry_q[k+1] : '0;
    end
  end

  for (genvar i = 0; i < D; i++) begin : g_prefetch
    assign prefetch_data_s1[i].valid = prefetch_entry_s1[i].valid;
    assign prefetch_data_s1[i].deadline = prefetch_entry_s1[i].deadline;
    assign prefetch_data_s1[i].slot = SLOT_BITS'({
      prefetch_row_s1, D_BITS'(i), prefetch_entry_s1[i].index
    });
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_rd_ack <= 1'b0;
    end else begin
      root_rd_ack <= prefetch_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_s1) begin
      root_rd_data <= prefetch_data_s1;
    end
  end

endmodule
