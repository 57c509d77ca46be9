// ============================================================================
// utm_order_issue.sv
// Window issue buffer towards the leaf cache
// ============================================================================

module utm_order_issue
  import utm_pkg::*;
  import utm_order_pkg::*;
#(
    parameter int unsigned ENTRIES = 74
) (
    input logic clk,
    input logic rst_n,

    // pick from the window
    input  logic       [               ENTRIES-1:0]                 pick,
    input  logic                                                    pick_any,
    input  logic       [               ENTRIES-1:0]                 pick_command,
    input  logic       [               ENTRIES-1:0]                 pick_expire,
    input  logic                                                    expire_any,
    input  win_entry_t [               ENTRIES-1:0]                 entry,
    input  logic       [               ENTRIES-1:0][BLOCK_BITS-1:0] entry_block,
    input  logic       [               ENTRIES-1:0]                 replay,
    input  logic       [$clog2(HANDOVER_MAX+1)-1:0]                 credit_count,
    output logic       [               ENTRIES-1:0]                 issue,
    output logic                                                    credit_use,
    output logic       [               ENTRIES-1:0]                 buffer_head,
    output logic       [                       1:0]                 buffer_count,

    // leaf cache
    output logic     order_lcache_op_valid,
    input  logic     lcache_order_op_ready,
    output leaf_op_t order_lcache_op
);

  localparam int unsigned OP_BITS = $bits(leaf_op_t);

  logic                                issue_load;
  logic                                issue_push;
  leaf_op_t [ENTRIES-1:0]              op_entry;
  logic     [OP_BITS-1:0]              op_command;
  logic     [OP_BITS-1:0]              op_expire;
  leaf_op_t                            op_d;
  leaf_op_t [        1:0]              op_buffer_q;
  logic     [        1:0][ENTRIES-1:0] op_vector_q;
  logic     [        1:0]              op_count_q;
  logic                                op_write_q;
  logic                                op_read_q;
  logic                                op_pop;
  logic     [        1:0]              count_d;
  logic                                read_d;
  logic     [ENTRIES-1:0]              head_hold;
  logic     [ENTRIES-1:0]              head_pop;
  logic     [ENTRIES-1:0]              head_d;
  logic     [ENTRIES-1:0]              head_q;
  logic     [ENTRIES-1:0]              entry_stop;
  logic                                credit_pick;

  // --------------------------------------------------------------------------
  // Operation select
  // --------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_stop[i] = entry[i].kind == OP_STOP;
    end
  end

  // A STOP takes a handover credit each time it is issued, while the window
  // holds one. The leaf cache returns the credit with the result of that
  // issue, so a parked or retried STOP holds none while it waits. The credit
  // is decided per entry ahead of the select.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      op_entry[i].handover = entry_stop[i] && credit_count != '0;
      op_entry[i].kind     = entry[i].kind;
      op_entry[i].win      = WIN_BITS'(i);
      op_entry[i].replay   = replay[i];
      op_entry[i].block    = entry_block[i];
      op_entry[i].offset   = entry[i].offset;
      op_entry[i].gen      = entry[i].gen;
      op_entry[i].owner    = entry[i].owner;
      op_entry[i].deadline = entry[i].deadline;
      op_entry[i].tag      = entry[i].tag;
      op_entry[i].gate     = entry[i].kind == OP_START || entry[i].kind == OP_RESTART;
      op_entry[i].gate_id  = entry[i].gate_id;
    end
  end

  // Both picks are one-hot, so each selects its operation with one AND-OR
  // level. The EXPIRE choice arrives with the two selects and only steers
  // the last mux.
  always_comb begin
    op_command = '0;
    op_expire  = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (pick_command[i]) op_command |= op_entry[i];
      if (pick_expire[i]) op_expire |= op_entry[i];
    end
    op_d = leaf_op_t'(expire_any ? op_expire : op_command);
  end

  // --------------------------------------------------------------------------
  // Issue buffer
  // --------------------------------------------------------------------------

  // The leaf cache decides its ready late in the cycle, so it moves only the
  // pointers of a two-entry buffer. The window issues while the buffer held
  // room at the start of the cycle, which keeps one operation a cycle
  // flowing to a leaf cache that takes one every cycle.
  assign issue_load      = op_count_q != 2'd2;
  assign issue           = issue_load ? pick : '0;
  assign issue_push      = issue_load && pick_any;
  assign credit_pick     = !expire_any && |(pick_command & entry_stop);
  assign credit_use      = issue_load && credit_pick && credit_count != '0;

  assign op_pop          = order_lcache_op_valid && lcache_order_op_ready;
  assign order_lcache_op = op_buffer_q[op_read_q];
  assign buffer_head     = head_q;
  assign buffer_count    = op_count_q;

  // The head vector is kept in flops of its own, so the window's pick starts
  // from registers rather than from the buffer pointers. The pick becomes the
  // head when the buffer is empty after this cycle's pop. Both heads are
  // formed ahead and the pop steers only the last mux, because the leaf
  // cache's ready comes at the end of the cycle.
  always_comb begin
    count_d = op_count_q;
    if (issue_push != op_pop) begin
      count_d = issue_push ? op_count_q + 1'b1 : op_count_q - 1'b1;
    end
    read_d    = op_pop ? !op_read_q : op_read_q;
    head_hold = op_count_q == 2'd0 ? pick : op_vector_q[op_read_q];
    head_pop  = op_count_q <= 2'd1 ? pick : op_vector_q[!op_read_q];
    head_d    = op_pop ? head_pop : head_hold;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else begin
      head_q <= head_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_lcache_op_valid <= 1'b0;
    end else if (op_count_q == '0) begin
      order_lcache_op_valid <= issue_push;
    end else begin
      order_lcache_op_valid <= op_count_q == 2'd2 || issue_push || !op_pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_count_q <= '0;
      op_write_q <= 1'b0;
      op_read_q  <= 1'b0;
    end else begin
      if (issue_push) begin
        op_write_q <= !op_write_q;
      end
      op_read_q  <= read_d;
      op_count_q <= count_d;
    end
  end

  // The free place is written whenever the buffer has room, picked or not,
  // so the enable does not wait for the OR of the pick. Its contents count
  // only once the write pointer has moved past it.
  always_ff @(posedge clk) begin
    if (issue_load) begin
      op_buffer_q[op_write_q] <= op_d;
      op_vector_q[op_write_q] <= pick;
    end
  end

endmodule
