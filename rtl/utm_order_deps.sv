// ============================================================================
// utm_order_deps.sv
// Window age and block-match matrices, EXPIRE-first pick
// ============================================================================

module utm_order_deps
  import utm_pkg::*;
#(
    parameter int unsigned ENTRIES        = 63,
    parameter int unsigned SOURCES        = 4,
    parameter int unsigned EXPIRE_FIRST   = 47,
    parameter int unsigned EXPIRE_ENTRIES = 16
) (
    input logic clk,
    input logic rst_n,

    // entries joining their block's order, sources in window order
    input  logic [SOURCES-1:0][   ENTRIES-1:0] enter,
    input  logic [SOURCES-1:0][BLOCK_BITS-1:0] enter_block,
    input  logic [ENTRIES-1:0][BLOCK_BITS-1:0] entry_block,
    output logic [SOURCES-1:0][   ENTRIES-1:0] enter_same,
    output logic [SOURCES-1:0][   SOURCES-1:0] enter_cross,

    // issue
    input  logic [ENTRIES-1:0] issuable,
    input  logic [ENTRIES-1:0] waiting,
    input  logic [ENTRIES-1:0] in_flight,
    input  logic [ENTRIES-1:0] retried,
    input  logic [ENTRIES-1:0] event_kind,
    input  logic [ENTRIES-1:0] buffer_head,
    input  logic [        1:0] buffer_count,
    output logic [ENTRIES-1:0] pick,
    output logic               pick_any,
    output logic [ENTRIES-1:0] pick_command,
    output logic [ENTRIES-1:0] pick_expire,
    output logic               expire_any
);

  // One bit per unordered pair (a < b) for both matrices: age says a is older
  // than b, match says a and b are on one block.
  localparam int unsigned PAIRS = ENTRIES * (ENTRIES - 1) / 2;

  function automatic int unsigned pair_index(int unsigned a, int unsigned b);
    return a * (2 * ENTRIES - a - 1) / 2 + (b - a - 1);
  endfunction

  logic [  PAIRS-1:0] age_q;
  logic [  PAIRS-1:0] age_d;
  logic [  PAIRS-1:0] match_q;
  logic [  PAIRS-1:0] match_d;
  logic [ENTRIES-1:0] entering;

  // --------------------------------------------------------------------------
  // Block compares at entry
  // --------------------------------------------------------------------------

  always_comb begin
    entering = '0;
    for (int s = 0; s < SOURCES; s++) begin
      entering |= enter[s];
    end
  end

  // An entry that joins on another source this cycle still shows its old
  // block, so its compare is replaced by the compare between the two sources.
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      for (int t = 0; t < SOURCES; t++) begin
        enter_cross[s][t] = enter_block[s] == enter_block[t];
      end
    end
    for (int s = 0; s < SOURCES; s++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        enter_same[s][j] = entry_block[j] == enter_block[s];
        for (int t = 0; t < SOURCES; t++) begin
          if (t != s && enter[t][j]) begin
            enter_same[s][j] = enter_cross[s][t];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Matrix update
  // --------------------------------------------------------------------------

  // A joining entry becomes the youngest. Later sources win on a shared pair,
  // so same-cycle joins keep source order.
  for (genvar a = 0; a < ENTRIES; a++) begin : g_row
    for (genvar b = a + 1; b < ENTRIES; b++) begin : g_pair
      localparam int unsigned P = pair_index(a, b);

      always_comb begin
        age_d[P]   = age_q[P];
        match_d[P] = match_q[P];
        for (int s = 0; s < SOURCES; s++) begin
          if (enter[s][b]) begin
            age_d[P]   = 1'b1;
            match_d[P] = enter_same[s][a];
          end
          if (enter[s][a]) begin
            age_d[P]   = 1'b0;
            match_d[P] = enter_same[s][b];
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age_q[P]   <= 1'b0;
          match_q[P] <= 1'b0;
        end else if (entering[a] || entering[b]) begin
          age_q[P]   <= age_d[P];
          match_q[P] <= match_d[P];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Oldest ready
  // --------------------------------------------------------------------------

  logic [ENTRIES-1:0][ENTRIES-1:0] older;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_same;
  logic [ENTRIES-1:0]              blocked;
  logic [ENTRIES-1:0]              older_busy;
  logic [ENTRIES-1:0]              younger_busy;
  logic [ENTRIES-1:0]              head_same;
  logic [ENTRIES-1:0]              follow_ok;
  logic [ENTRIES-1:0]              ready;
  logic [ENTRIES-1:0]              expire_ready;
  logic [ENTRIES-1:0]              command_ready;

  // older[i][j]: entry j is older than entry i
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (j < i) begin
          older[i][j]      = age_q[pair_index(j, i)];
          older_same[i][j] = age_q[pair_index(j, i)] & match_q[pair_index(j, i)];
        end else if (j > i) begin
          older[i][j]      = !age_q[pair_index(i, j)];
          older_same[i][j] = !age_q[pair_index(i, j)] & match_q[pair_index(i, j)];
        end else begin
          older[i][j]      = 1'b0;
          older_same[i][j] = 1'b0;
        end
      end
    end
  end

  // A follower enters only an empty issue buffer, or one that holds the
  // sole operation of its block in flight, because the leaf cache's retry
  // record covers one late handshake only. EXPIRE and FENCE_CLEAR never
  // follow, since the leaf cache may hold them back for event room.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      blocked[i] = |(older_same[i] & waiting);
      older_busy[i] = |(older_same[i] & in_flight);
      head_same[i]   = |(older_same[i] & buffer_head)
                       && !(|(older_same[i] & in_flight & ~buffer_head));
      younger_busy[i] = 1'b0;
      for (int j = 0; j < ENTRIES; j++) begin
        younger_busy[i] |= older_same[j][i] & in_flight[j];
      end
      follow_ok[i] = !event_kind[i]
                     && (buffer_count == 2'd0 || (buffer_count == 2'd1 && head_same[i]));
      ready[i] = issuable[i] && !blocked[i]
                 && (retried[i] ? !(older_busy[i] || younger_busy[i])
                                : (!older_busy[i] || follow_ok[i]));
    end
  end

  // --------------------------------------------------------------------------
  // EXPIRE-first pick
  // --------------------------------------------------------------------------

  // EXPIREs live in their own entries, and every valid entry there is an
  // EXPIRE, so the region splits the ready entries without a kind compare.
  localparam logic [ENTRIES-1:0] EXPIRE_MASK = ((ENTRIES'(1) << EXPIRE_ENTRIES) - 1'b1) << EXPIRE_FIRST;

  // A ready EXPIRE goes ahead of every other ready entry, so a group's misses
  // reach the leaf cache together even while older commands are retried on
  // every slot. The oldest EXPIRE and the oldest other entry are picked in
  // parallel, each over its own region, and the issue buffer selects their
  // operations apart, so the choice between them comes after the payload
  // select rather than before it.
  always_comb begin
    expire_ready  = ready & EXPIRE_MASK;
    command_ready = ready & ~EXPIRE_MASK;
    expire_any    = |expire_ready;
    for (int i = 0; i < ENTRIES; i++) begin
      pick_expire[i]  = expire_ready[i] && !(|(older[i] & expire_ready));
      pick_command[i] = command_ready[i] && !(|(older[i] & command_ready));
    end
    pick = expire_any ? pick_expire : pick_command;
  end

  // The oldest ready entry always exists when any entry is ready, so the
  // OR of the ready entries stands for the OR of the pick, a level earlier.
  assign pick_any = |ready;

endmodule
