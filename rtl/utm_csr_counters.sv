// ============================================================================
// utm_csr_counters.sv
// Per-owner START, STOP, EXPIRE and ERROR counters
// ============================================================================

module utm_csr_counters
  import utm_pkg::*;
#(
    localparam int unsigned DATA_BITS = AXIL_DATA_BITS,
    localparam int unsigned LOW_BITS  = 8,
    localparam int unsigned HIGH_BITS = DATA_BITS - LOW_BITS,
    localparam int unsigned FIELDS    = 3,
    localparam int unsigned ROWS      = (OWNERS > 1) ? OWNERS : 2,
    localparam int unsigned ROW_BITS  = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    // reports
    input logic        ingress_csr_stat_valid,
    input cmd_stat_t   ingress_csr_stat,
    input logic        evq_csr_stat_valid,
    input event_stat_t evq_csr_stat,

    // register reads, field 0 to 3 is START, STOP, EXPIRE, ERROR
    input  logic                  read_valid,
    input  logic [OWNER_BITS-1:0] read_owner,
    input  logic [           1:0] read_field,
    output logic                  read_done,
    output logic [ DATA_BITS-1:0] read_data
);

  localparam int unsigned FIELD_START = 0;
  localparam int unsigned FIELD_STOP = 1;
  localparam int unsigned FIELD_EXPIRE = 2;
  localparam int unsigned FIELD_ERROR = 3;

  typedef logic [FIELDS-1:0][HIGH_BITS-1:0] high_row_t;

  // A carry waits at most one pass over the owners, stretched by one read in
  // every four cycles, and a counter takes at most one report a cycle, so its
  // low part cannot wrap twice meanwhile.
  if ((1 << LOW_BITS) <= 2 * OWNERS + 8) begin : g_bad_low
    $error("LOW_BITS too small for OWNERS");
  end

  // --------------------------------------------------------------------------
  // Reports
  // --------------------------------------------------------------------------

  // The owner is decoded before the register, so the selects below are AND-OR.
  logic                  command_valid_q;
  logic                  command_start_q;
  logic                  command_stop_q;
  logic [    OWNERS-1:0] command_owner_q;
  logic                  event_valid_q;
  logic                  event_expired_q;
  logic [COUNT_BITS-1:0] event_discarded_q;
  logic [    OWNERS-1:0] event_owner_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_valid_q <= 1'b0;
      event_valid_q   <= 1'b0;
    end else begin
      command_valid_q <= ingress_csr_stat_valid;
      event_valid_q   <= evq_csr_stat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_csr_stat_valid) begin
      command_start_q <= ingress_csr_stat.start;
      command_stop_q  <= ingress_csr_stat.stop;
      for (int o = 0; o < OWNERS; o++) begin
        command_owner_q[o] <= ingress_csr_stat.owner == OWNER_BITS'(o);
      end
    end
    if (evq_csr_stat_valid) begin
      event_expired_q   <= evq_csr_stat.expired;
      event_discarded_q <= evq_csr_stat.discarded;
      for (int o = 0; o < OWNERS; o++) begin
        event_owner_q[o] <= evq_csr_stat.owner == OWNER_BITS'(o);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Low parts and carries
  // --------------------------------------------------------------------------

  // START, STOP and EXPIRE keep their low bits here and their high bits in
  // the RAM, which sees one increment for every wrap of the low bits.
  logic [OWNERS-1:0][FIELDS-1:0][LOW_BITS-1:0] low_q;
  logic [OWNERS-1:0][FIELDS-1:0]               carry_q;
  logic [OWNERS-1:0][FIELDS-1:0]               count_up;
  logic [OWNERS-1:0][FIELDS-1:0]               carry_new;
  logic [OWNERS-1:0][FIELDS-1:0]               carry_taken;

  always_comb begin
    for (int o = 0; o < OWNERS; o++) begin
      count_up[o][FIELD_START]  = command_valid_q && command_owner_q[o] && command_start_q;
      count_up[o][FIELD_STOP]   = command_valid_q && command_owner_q[o] && command_stop_q;
      count_up[o][FIELD_EXPIRE] = event_valid_q && event_owner_q[o] && event_expired_q;
      for (int f = 0; f < FIELDS; f++) begin
        carry_new[o][f] = count_up[o][f] && low_q[o][f] == '1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q   <= '0;
      carry_q <= '0;
    end else begin
      for (int o = 0; o < OWNERS; o++) begin
        for (int f = 0; f < FIELDS; f++) begin
          if (count_up[o][f]) begin
            low_q[o][f] <= low_q[o][f] + 1'b1;
          end
          if (carry_new[o][f] || carry_taken[o][f]) begin
            carry_q[o][f] <= carry_new[o][f];
          end
        end
      end
    end
  end

  // ERROR adds whole batches of discarded events, so it stays in registers.
  logic [   OWNERS-1:0][DATA_BITS-1:0] error_events_q;
  logic [DATA_BITS-1:0]                error_events_next;

  always_comb begin
    error_events_next = '0;
    for (int o = 0; o < OWNERS; o++) begin
      error_events_next |= event_owner_q[o] ? error_events_q[o] : '0;
    end
    error_events_next = error_events_next + DATA_BITS'(event_discarded_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_events_q <= '0;
    end else begin
      for (int o = 0; o < OWNERS; o++) begin
        if (event_valid_q && event_owner_q[o] && event_discarded_q != '0) begin
          error_events_q[o] <= error_events_next;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------

  // The RAM is written zero row by row after reset. No carry can come in
  // that time, because a carry takes 2^LOW_BITS reports.
  logic                init_done_q;
  logic [ROW_BITS-1:0] init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == ROW_BITS'(ROWS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  // A read goes first, so its answer has a fixed latency. Carries take the
  // other cycles in turn from the owner after the last one served, at least
  // three in four because a register read takes four cycles from one issue
  // to the next. The owners after it are kept as a mask, so no compare with
  // a pointer lies in front of the pickers.
  logic [    OWNERS-1:0] carry_any;
  logic [    OWNERS-1:0] carry_upper;
  logic [  ROW_BITS-1:0] carry_upper_pick;
  logic [  ROW_BITS-1:0] carry_any_pick;
  logic [OWNER_BITS-1:0] carry_pick;
  logic [    OWNERS-1:0] carry_ahead_q;
  logic                  issue_carry;
  logic                  issue_read;
  logic                  read_pending_q;
  logic [OWNER_BITS-1:0] issue_owner;

  always_comb begin
    for (int o = 0; o < OWNERS; o++) begin
      carry_any[o]   = carry_q[o] != '0;
      carry_upper[o] = carry_any[o] && carry_ahead_q[o];
    end
  end

  // The pickers are padded to two bits with one owner, the least they take.
  utm_first_set #(
      .WIDTH(ROWS)
  ) u_carry_upper (
      .bits (ROWS'(carry_upper)),
      .index(carry_upper_pick)
  );

  utm_first_set #(
      .WIDTH(ROWS)
  ) u_carry_any (
      .bits (ROWS'(carry_any)),
      .index(carry_any_pick)
  );

  assign carry_pick  = OWNER_BITS'(|carry_upper ? carry_upper_pick : carry_any_pick);
  assign issue_read  = read_valid && !read_pending_q && init_done_q;
  assign issue_carry = |carry_any && !issue_read;
  assign issue_owner = issue_carry ? carry_pick : read_owner;

  always_comb begin
    carry_taken = '0;
    if (issue_carry) begin
      carry_taken[carry_pick] = '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_ahead_q  <= '1;
      read_pending_q <= 1'b0;
    end else begin
      if (issue_carry) begin
        for (int o = 0; o < OWNERS; o++) begin
          carry_ahead_q[o] <= OWNER_BITS'(o) > carry_pick;
        end
      end
      if (issue_read || read_done) begin
        read_pending_q <= issue_read;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read-modify-write of the high parts
  // --------------------------------------------------------------------------

  // The RAM read has a stage of its own (s1) and the add follows in s2. A
  // read of the row that s2 writes in the same cycle is taken from s2 at the
  // issue, and a row that s2 writes while the read is in s1 from s2 then.
  logic                       s1_valid_q;
  logic                       s1_update_q;
  logic      [OWNER_BITS-1:0] s1_owner_q;
  logic      [    FIELDS-1:0] s1_add_q;
  logic      [           1:0] s1_field_q;
  logic                       s1_forward_q;
  high_row_t                  s1_forward_row_q;
  high_row_t                  s1_ram_row;
  logic                       s2_valid_q;
  logic                       s2_update_q;
  logic      [OWNER_BITS-1:0] s2_owner_q;
  logic      [    FIELDS-1:0] s2_add_q;
  logic      [           1:0] s2_field_q;
  logic      [  LOW_BITS-1:0] s2_low_q;
  logic                       s2_carry_q;
  logic      [ DATA_BITS-1:0] s2_error_q;
  high_row_t                  s2_row_q;
  high_row_t                  s2_row_new;
  logic                       s2_write;
  logic                       issue_hits_s2;
  logic                       s1_hits_s2;
  logic      [  LOW_BITS-1:0] read_low;
  logic                       read_carry;
  logic      [ DATA_BITS-1:0] read_error;

  assign s2_write      = s2_valid_q && s2_update_q;
  assign issue_hits_s2 = s2_write && s2_owner_q == issue_owner;
  assign s1_hits_s2    = s2_write && s2_owner_q == s1_owner_q;

  always_comb begin
    for (int f = 0; f < FIELDS; f++) begin
      s2_row_new[f] = s2_row_q[f] + HIGH_BITS'(s2_add_q[f]);
    end
  end

  // The low part, carry and ERROR count are taken in s1 from the registered
  // owner and field, the owner row first and the field after it. No carry
  // issues in the cycle of a read, so the high part read at the issue and the
  // carries seen in s1 still agree.
  logic [FIELDS-1:0][LOW_BITS-1:0] row_low;
  logic [FIELDS-1:0]               row_carry;

  always_comb begin
    row_low    = '0;
    row_carry  = '0;
    read_error = '0;
    for (int o = 0; o < OWNERS; o++) begin
      if (s1_owner_q == OWNER_BITS'(o)) begin
        row_low |= low_q[o];
        row_carry |= carry_q[o];
        read_error |= error_events_q[o];
      end
    end
    read_low   = '0;
    read_carry = 1'b0;
    for (int f = 0; f < FIELDS; f++) begin
      if (s1_field_q == 2'(f)) begin
        read_low |= row_low[f];
        read_carry |= row_carry[f];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_carry || issue_read;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_carry || issue_read) begin
      s1_update_q      <= issue_carry;
      s1_owner_q       <= issue_owner;
      s1_add_q         <= issue_carry ? carry_q[carry_pick] : '0;
      s1_field_q       <= read_field;
      s1_forward_q     <= issue_hits_s2;
      s1_forward_row_q <= s2_row_new;
    end
    if (s1_valid_q) begin
      s2_update_q <= s1_update_q;
      s2_owner_q  <= s1_owner_q;
      s2_add_q    <= s1_add_q;
      s2_field_q  <= s1_field_q;
      s2_low_q    <= read_low;
      s2_carry_q  <= read_carry;
      s2_error_q  <= read_error;
      s2_row_q    <= s1_hits_s2 ? s2_row_new : s1_forward_q ? s1_forward_row_q : s1_ram_row;
    end
  end

  utm_ram_1r1w #(
      .WIDTH(FIELDS * HIGH_BITS),
      .DEPTH(ROWS)
  ) u_high (
      .clk    (clk),
      .rd_en  (issue_carry || issue_read),
      .rd_addr(ROW_BITS'(issue_owner)),
      .rd_data(s1_ram_row),
      .wr_en  (s2_write || !init_done_q),
      .wr_addr(init_done_q ? ROW_BITS'(s2_owner_q) : init_row_q),
      .wr_data(init_done_q ? s2_row_new : '0)
  );

  // --------------------------------------------------------------------------
  // Read result
  // --------------------------------------------------------------------------

  // A read returns the high part with the carry still waiting for it, so it
  // counts every report registered before its s1 cycle.
  logic [HIGH_BITS-1:0] read_high;

  always_comb begin
    read_high = '0;
    for (int f = 0; f < FIELDS; f++) begin
      if (s2_field_q == 2'(f)) read_high = s2_row_q[f];
    end
  end

  assign read_done = s2_valid_q && !s2_update_q;
  assign read_data = s2_field_q == 2'(FIELD_ERROR) ? s2_error_q
                                                   : {read_high + HIGH_BITS'(s2_carry_q), s2_low_q};

endmodule
