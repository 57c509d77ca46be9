// ============================================================================
// utm_order_merge.sv
// RESTART merge and window gate retirement
// ============================================================================

module utm_order_merge
  import utm_pkg::*;
  import utm_order_pkg::*;
#(
    parameter int unsigned ENTRIES    = 74,
    parameter int unsigned SOURCES    = 6,
    parameter int unsigned SRC_EXPIRE = 0,
    parameter int unsigned SRC_CMD    = 1
) (
    input logic clk,
    input logic rst_n,

    // block order
    input logic [SOURCES-1:0][ENTRIES-1:0] enter,
    input logic [SOURCES-1:0][ENTRIES-1:0] enter_same,
    input logic [SOURCES-1:0][SOURCES-1:0] enter_cross,

    // command at entry
    input logic                  cmd_fire,
    input logic                  cmd_restart,
    input logic                  cmd_wait,
    input logic [   ENTRIES-1:0] cmd_vector,
    input logic [  WIN_BITS-1:0] cmd_index,
    input logic [  GEN_BITS-1:0] cmd_gen,
    input logic [    D_BITS-1:0] cmd_offset,
    input logic [OWNER_BITS-1:0] cmd_owner,
    input logic                  full_fire,
    input logic [ GATE_BITS-1:0] full_gate_id,

    // entries
    input logic       [ENTRIES-1:0] valid,
    input win_state_e [ENTRIES-1:0] state,
    input logic       [ENTRIES-1:0] replay,
    input logic       [ENTRIES-1:0] retried,
    input logic       [ENTRIES-1:0] merged,
    input win_entry_t [ENTRIES-1:0] entry,

    // merge
    output logic          [ENTRIES-1:0] cand_s1,
    output logic                        cand_any_s1,
    output win_cpl_slot_t               cand_slot,
    output logic          [ENTRIES-1:0] merge_kill,
    output logic          [ENTRIES-1:0] merge_new,
    output logic          [ENTRIES-1:0] hold_s1,

    // root
    output logic         order_root_retire_valid,
    output gate_retire_t order_root_retire
);

  typedef logic [WIN_BITS-1:0] index_t;

  // fields of the merge candidate that the merge stage reads
  typedef struct packed {
    logic [D_BITS-1:0]     offset;
    logic [GEN_BITS-1:0]   gen;
    logic [OWNER_BITS-1:0] owner;
    logic [GATE_BITS-1:0]  gate_id;
    win_cpl_slot_t         slot;
  } cand_t;

  function automatic logic [ENTRIES-1:0] one_hot(index_t index);
    one_hot = '0;
    one_hot[index] = 1'b1;
  endfunction

  logic [SOURCES-1:0] enter_any;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      enter_any[s] = |enter[s];
    end
  end

  // --------------------------------------------------------------------------
  // Tail marks
  // --------------------------------------------------------------------------

  // The youngest entry of each block holds the tail mark. A joining entry
  // takes it unless a later source joins the same block in the same cycle.
  logic [ENTRIES-1:0] tail_q;
  logic [ENTRIES-1:0] tail_d;

  always_comb begin
    tail_d = tail_q;
    for (int s = 0; s < SOURCES; s++) begin
      if (enter_any[s]) begin
        tail_d &= ~enter_same[s];
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (enter[s][i]) begin
          tail_d[i] = 1'b1;
          for (int t = s + 1; t < SOURCES; t++) begin
            if (enter_any[t] && enter_cross[s][t]) begin
              tail_d[i] = 1'b0;
            end
          end
        end
      end
    end
    if (cmd_wait) begin
      tail_d &= ~cmd_vector;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else begin
      tail_q <= tail_d;
    end
  end

  // --------------------------------------------------------------------------
  // Merge
  // --------------------------------------------------------------------------

  // A RESTART finds the tail of its block at entry and merges one cycle later,
  // after the handle and owner compare. Both entries sit out issue for that
  // cycle and block their block, so nothing younger overtakes them. The
  // younger entry survives, so it keeps its deadline and gate entry.
  logic   [   ENTRIES-1:0] fresh;
  logic   [   ENTRIES-1:0] cand_vector;
  logic                    cand_load;
  cand_t                   cand_entry_s1;
  index_t                  new_s1;
  logic   [  GEN_BITS-1:0] new_gen_s1;
  logic   [    D_BITS-1:0] new_offset_s1;
  logic   [OWNER_BITS-1:0] new_owner_s1;
  logic                    merge_s1;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      fresh[i] = valid[i] && state[i] == WS_IDLE && entry[i].kind == OP_RESTART
                 && !replay[i] && !retried[i] && !merged[i];
    end
  end

  assign cand_vector = tail_q & fresh & enter_same[SRC_CMD];
  assign cand_load   = cmd_fire && cmd_restart && |cand_vector
                       && !(enter_any[SRC_EXPIRE] && enter_cross[SRC_CMD][SRC_EXPIRE]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_s1     <= '0;
      cand_any_s1 <= 1'b0;
    end else begin
      cand_s1     <= cand_load ? cand_vector : '0;
      cand_any_s1 <= cand_load;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_load) begin
      new_s1        <= cmd_index;
      new_gen_s1    <= cmd_gen;
      new_offset_s1 <= cmd_offset;
      new_owner_s1  <= cmd_owner;
    end
  end

  // The candidate is read through its one-hot vector rather than an encoded
  // index, so no read can point past the last entry.
  always_comb begin
    cand_entry_s1 = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (cand_s1[i]) begin
        cand_entry_s1.offset |= entry[i].offset;
        cand_entry_s1.gen |= entry[i].gen;
        cand_entry_s1.owner |= entry[i].owner;
        cand_entry_s1.gate_id |= entry[i].gate_id;
        cand_entry_s1.slot.port |= entry[i].port;
        cand_entry_s1.slot.rob |= entry[i].rob;
      end
    end
  end

  assign cand_slot = cand_entry_s1.slot;

  assign merge_s1   = cand_any_s1 && |(cand_s1 & fresh)
                      && cand_entry_s1.gen == new_gen_s1
                      && cand_entry_s1.offset == new_offset_s1
                      && cand_entry_s1.owner == new_owner_s1;
  assign merge_kill = merge_s1 ? cand_s1 : '0;
  assign merge_new = merge_s1 ? one_hot(new_s1) : '0;
  assign hold_s1 = cand_any_s1 ? (cand_s1 | one_hot(new_s1)) : '0;

  // --------------------------------------------------------------------------
  // Gate retirement
  // --------------------------------------------------------------------------

  // FULL yields the retire port to a merge, so the two never meet here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_root_retire_valid <= 1'b0;
    end else begin
      order_root_retire_valid <= merge_s1 || full_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_s1 || full_fire) begin
      order_root_retire.gate_id <= merge_s1 ? cand_entry_s1.gate_id : full_gate_id;
    end
  end

endmodule
