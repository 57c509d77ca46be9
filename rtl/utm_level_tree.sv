// ============================================================================
// utm_level_tree.sv
// Pipelined minimum tree over one level row
// ============================================================================

module utm_level_tree
  import utm_pkg::*;
#(
    parameter  int unsigned LEAVES     = 32,
    parameter  int unsigned INDEX_BITS = 15,
    localparam int unsigned POS_BITS   = $clog2(LEAVES),
    localparam int unsigned STAGES     = (POS_BITS + 1) / 2
) (
    input logic clk,

    // stage k loads while it holds a row
    input logic [STAGES-1:0] in_load,

    // leaves, in position order
    input logic [LEAVES-1:0]                 in_entry_valid,
    input logic [LEAVES-1:0][ TIME_BITS-1:0] in_key,
    input logic [LEAVES-1:0][ TIME_BITS-1:0] in_deadline,
    input logic [LEAVES-1:0][INDEX_BITS-1:0] in_index,

    // winner, STAGES cycles later
    output logic                  out_entry_valid,
    output logic [ TIME_BITS-1:0] out_deadline,
    output logic [INDEX_BITS-1:0] out_index,
    output logic [  POS_BITS-1:0] out_pos
);

  // --------------------------------------------------------------------------
  // Shape
  // --------------------------------------------------------------------------


  typedef struct packed {
    logic                  valid;
    logic [TIME_BITS-1:0]  key;
    logic [TIME_BITS-1:0]  deadline;
    logic [INDEX_BITS-1:0] index;
    logic [POS_BITS-1:0]   pos;
  } node_t;

  // Invalid loses, equal keys go to the left (lower position) operand
  function automatic logic left_wins(logic left_valid, logic [TIME_BITS-1:0] left_key,
                                     logic right_valid, logic [TIME_BITS-1:0] right_key);
    return left_valid && (!right_valid || !key_before_bytewise(right_key, left_key));
  endfunction

  // --------------------------------------------------------------------------
  // Nodes
  // --------------------------------------------------------------------------

  // Two compare levels per stage, so the last stage may hold only one.
  // Heap numbering: node 1 is the winner, nodes LEAVES .. 2*LEAVES-1 the leaves
  node_t node[1:2*LEAVES-1];

  for (genvar p = 0; p < LEAVES; p++) begin : g_leaf
    assign node[LEAVES+p].valid    = in_entry_valid[p];
    assign node[LEAVES+p].key      = in_key[p];
    assign node[LEAVES+p].deadline = in_deadline[p];
    assign node[LEAVES+p].index    = in_index[p];
    assign node[LEAVES+p].pos      = POS_BITS'(p);
  end

  for (genvar i = 1; i < LEAVES; i++) begin : g_node
    // verilog_format: off
    localparam int unsigned DEPTH = $clog2(i + 1) - 1;
    localparam int unsigned STEP  = POS_BITS - 1 - DEPTH;
    // verilog_format: on

    node_t winner;

    // A stage of two compare levels compares its four inputs crosswise in
    // parallel, and the first level's results only select, so one compare
    // and a select lie ahead of the flop.
    if (STEP % 2 == 1) begin : g_cross
      logic [3:0]                quad_valid;
      logic [3:0][TIME_BITS-1:0] quad_key;
      logic                      first_left;
      logic                      second_left;
      logic                      left_left;
      logic                      left_right;
      logic                      right_left;
      logic                      right_right;
      logic                      upper_left;

      for (genvar q = 0; q < 4; q++) begin : g_quad
        assign quad_valid[q] = node[4*i+q].valid;
        assign quad_key[q]   = node[4*i+q].key;
      end

      assign first_left = left_wins(quad_valid[0], quad_key[0], quad_valid[1], quad_key[1]);
      assign second_left = left_wins(quad_valid[2], quad_key[2], quad_valid[3], quad_key[3]);
      assign left_left = left_wins(quad_valid[0], quad_key[0], quad_valid[2], quad_key[2]);
      assign left_right = left_wins(quad_valid[0], quad_key[0], quad_valid[3], quad_key[3]);
      assign right_left = left_wins(quad_valid[1], quad_key[1], quad_valid[2], quad_key[2]);
      assign right_right = left_wins(quad_valid[1], quad_key[1], quad_valid[3], quad_key[3]);
      assign upper_left  = first_left ? (second_left ? left_left : left_right)
                                      : (second_left ? right_left : right_right);
      assign winner = upper_left ? node[2*i] : node[2*i+1];
    end else begin : g_single
      logic left_first;

      assign left_first = left_wins(
          node[2*i].valid, node[2*i].key, node[2*i+1].valid, node[2*i+1].key
      );
      assign winner = left_first ? node[2*i] : node[2*i+1];
    end

    if (STEP % 2 == 1 || DEPTH == 0) begin : g_flop
      node_t winner_q;

      always_ff @(posedge clk) begin
        if (in_load[STEP/2]) begin
          winner_q <= winner;
        end
      end

      assign node[i] = winner_q;
    end else begin : g_wire
      assign node[i] = winner;
    end
  end

  assign out_entry_valid = node[1].valid;
  assign out_deadline    = node[1].deadline;
  assign out_index       = node[1].index;
  assign out_pos         = node[1].pos;

  // key of the winner is not needed past the last compare
  logic unused_key;
  assign unused_key = ^node[1].key;

endmodule
