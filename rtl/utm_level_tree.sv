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
  function automatic node_t pick(node_t left, node_t right);
    if (left.valid && (!right.valid || !key_before(right.key, left.key))) begin
      return left;
    end
    return right;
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

    assign winner = pick(node[2*i], node[2*i+1]);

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
