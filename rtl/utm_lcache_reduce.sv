// ============================================================================
// utm_lcache_reduce.sv
// Pipelined block minimum over armed entries
// ============================================================================

module utm_lcache_reduce
  import utm_pkg::*;
  import utm_lcache_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [TIME_BITS-1:0] now,

    input logic                                in_valid,
    input logic         [D-1:0]                in_armed,
    input logic         [D-1:0][TIME_BITS-1:0] in_deadline,
    input reduce_side_t                        in_side,

    output logic         out_valid,
    output min_t         out_min,
    output reduce_side_t out_side,
    output logic         out_due
);

  typedef struct packed {
    logic                 valid;
    logic [TIME_BITS-1:0] key;
    logic [TIME_BITS-1:0] deadline;
    logic [D_BITS-1:0]    index;
  } node_t;

  // Lower position wins a tie, and an invalid node loses to every valid one
  function automatic node_t earlier(node_t low, node_t high);
    if (!low.valid || (high.valid && key_before_bytewise(high.key, low.key))) begin
      return high;
    end
    return low;
  endfunction

  // --------------------------------------------------------------------------
  // Keys
  // --------------------------------------------------------------------------

  node_t        [D-1:0] leaf_q;
  logic                 leaf_valid_q;
  reduce_side_t         leaf_side_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_valid_q <= 1'b0;
    end else begin
      leaf_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int index = 0; index < D; index++) begin
        leaf_q[index].valid    <= in_armed[index];
        leaf_q[index].key      <= key_of(in_deadline[index], now);
        leaf_q[index].deadline <= in_deadline[index];
        leaf_q[index].index    <= D_BITS'(index);
      end
      leaf_side_q <= in_side;
    end
  end

  // --------------------------------------------------------------------------
  // Tree, registered after every second level
  // --------------------------------------------------------------------------

  for (genvar level = 1; level <= D_BITS; level++) begin : g_level
    localparam int unsigned NODES = D >> level;
    localparam bit REGISTERED = (level % 2 == 0) || (level == D_BITS);

    node_t        [2*NODES-1:0] child;
    logic                       child_valid;
    reduce_side_t               child_side;
    node_t        [  NODES-1:0] winner;
    node_t        [  NODES-1:0] node;
    logic                       valid;
    reduce_side_t               side;

    if (level == 1) begin : g_from_leaves
      assign child       = leaf_q;
      assign child_valid = leaf_valid_q;
      assign child_side  = leaf_side_q;
    end else begin : g_from_level
      assign child       = g_level[level-1].node;
      assign child_valid = g_level[level-1].valid;
      assign child_side  = g_level[level-1].side;
    end

    always_comb begin
      for (int index = 0; index < NODES; index++) begin
        winner[index] = earlier(child[2*index], child[2*index+1]);
      end
    end

    if (REGISTERED) begin : g_register
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid <= 1'b0;
        end else begin
          valid <= child_valid;
        end
      end

      always_ff @(posedge clk) begin
        if (child_valid) begin
          node <= winner;
          side <= child_side;
        end
      end
    end else begin : g_pass
      assign node  = winner;
      assign valid = child_valid;
      assign side  = child_side;
    end
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  assign out_valid = g_level[D_BITS].valid;
  assign out_side = g_level[D_BITS].side;
  assign out_min.valid = g_level[D_BITS].node[0].valid;
  assign out_min.deadline = g_level[D_BITS].node[0].valid ? g_level[D_BITS].node[0].deadline : '0;
  assign out_min.slot     = g_level[D_BITS].node[0].valid
                            ? SLOT_BITS'({out_side.block, g_level[D_BITS].node[0].index}) : '0;

  // the minimum is not later than now
  assign out_due = g_level[D_BITS].node[0].valid
                   && (g_level[D_BITS].node[0].key[TIME_BITS-1] || g_level[D_BITS].node[0].key == '0);

endmodule
