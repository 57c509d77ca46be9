// ============================================================================
// utm_lcache_tags.sv
// Leaf cache line registers and victim choice
// ============================================================================

module utm_lcache_tags
  import utm_pkg::*;
  import utm_lcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // --------------------------------------------------------------------------
    // Lookup in s0
    // --------------------------------------------------------------------------

    input  logic [BLOCK_BITS-1:0] s0_block,
    output logic                  s0_hit,
    output logic [ LINE_BITS-1:0] s0_line,
    output logic                  s0_pinned,

    // --------------------------------------------------------------------------
    // Victim for the staged fill, chosen in the cycle before s0
    // --------------------------------------------------------------------------

    input  logic [BLOCK_BITS-1:0]                stage_block,
    input  logic [           1:0]                busy_valid,
    input  logic [           1:0][LINE_BITS-1:0] busy_line,
    input  logic                                 keep_valid,
    input  logic [BLOCK_BITS-1:0]                keep_block,
    output logic                                 victim_found,
    output logic [ LINE_BITS-1:0]                victim_line,
    output logic                                 victim_valid,
    output logic [BLOCK_BITS-1:0]                victim_block,
    output logic                                 victim_dirty,
    output logic                                 victim_protect_room,

    // --------------------------------------------------------------------------
    // Updates in s0
    // --------------------------------------------------------------------------

    input  logic [ LINE_BITS-1:0] s0_update_line,
    input  logic [ LINE_BITS-1:0] s0_install_line,
    input  logic                  s0_touch,
    input  logic                  s0_pin_release,
    input  logic                  s0_prefetch_hit,
    input  logic                  s0_install,
    input  logic [BLOCK_BITS-1:0] s0_install_block,
    input  logic [  PIN_BITS-1:0] s0_install_pins,
    input  logic                  s0_install_protect,
    output logic [         D-1:0] s0_dirty_mask,

    // --------------------------------------------------------------------------
    // Updates in s3
    // --------------------------------------------------------------------------

    input logic                 s3_dirty_valid,
    input logic [LINE_BITS-1:0] s3_line,
    input logic [        D-1:0] s3_dirty_set,

    // --------------------------------------------------------------------------
    // Minimum changes after the reduction
    // --------------------------------------------------------------------------

    input  logic                  release_valid,
    input  logic [ LINE_BITS-1:0] release_line,
    input  logic [BLOCK_BITS-1:0] release_block,
    output logic                  epoch_end
);

  // --------------------------------------------------------------------------
  // Line registers
  // --------------------------------------------------------------------------

  logic [CACHE_BLOCKS-1:0]                 line_valid_q;
  logic [CACHE_BLOCKS-1:0][BLOCK_BITS-1:0] line_block_q;
  logic [CACHE_BLOCKS-1:0][  PIN_BITS-1:0] line_pins_q;
  logic [CACHE_BLOCKS-1:0]                 line_protect_q;
  logic [CACHE_BLOCKS-1:0][  AGE_BITS-1:0] line_age_q;
  logic [CACHE_BLOCKS-1:0]                 line_used_q;
  logic [CACHE_BLOCKS-1:0][         D-1:0] line_dirty_q;

  // --------------------------------------------------------------------------
  // Pin release
  // --------------------------------------------------------------------------

  // A replay's pin release is registered and written to the count one cycle
  // later, which keeps the tag compare out of the count's write path. The
  // pinned flag forwards the release, so the operation behind the replay sees
  // the count it would have seen had the write been made at once.
  logic                                    unpin_valid_q;
  logic [   LINE_BITS-1:0]                 unpin_line_q;
  logic                                    unpin_last;
  logic [    PIN_BITS-1:0]                 s0_pins;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpin_valid_q <= 1'b0;
    end else begin
      unpin_valid_q <= s0_pin_release;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_pin_release) begin
      unpin_line_q <= s0_line;
    end
  end

  assign unpin_last = unpin_valid_q && line_pins_q[unpin_line_q] == PIN_BITS'(1);

  // --------------------------------------------------------------------------
  // Lookup
  // --------------------------------------------------------------------------

  logic [CACHE_WAYS-1:0] s0_way_hit;
  logic [  WAY_BITS-1:0] s0_way;
  logic [  SET_BITS-1:0] s0_set;
  logic [  SET_BITS-1:0] stage_set;
  logic                  s0_protect_room;

  // Only the set of the staged block matters here
  logic                  unused_stage_block;

  // A geometry can have more sets than blocks (D = 4, LEVELS = 2). Only the
  // low sets are used then.
  localparam int unsigned SET_USED = (BLOCK_BITS < SET_BITS) ? BLOCK_BITS : SET_BITS;
  localparam int unsigned HOLD_CYCLES = 16;
  localparam int unsigned HOLD_BITS = $clog2(HOLD_CYCLES);

  assign s0_set             = (CACHE_SETS > 1) ? SET_BITS'(s0_block[SET_USED-1:0]) : '0;
  assign stage_set          = (CACHE_SETS > 1) ? SET_BITS'(stage_block[SET_USED-1:0]) : '0;
  assign unused_stage_block = ^stage_block;

  always_comb begin
    s0_way = '0;
    for (int way = 0; way < CACHE_WAYS; way++) begin
      s0_way_hit[way] = line_valid_q[line_of(s0_set, WAY_BITS'(way))] &&
          line_block_q[line_of(s0_set, WAY_BITS'(way))] == s0_block;
      if (s0_way_hit[way]) begin
        s0_way = WAY_BITS'(way);
      end
    end
  end

  assign s0_hit = |s0_way_hit;
  assign s0_line = line_of(s0_set, s0_way);
  assign s0_pins = line_pins_q[s0_line];

  // The release is forwarded on the looked-up line alone, because a per-line
  // forward puts the count mux of the released line in front of the MSHR open.
  assign s0_pinned       = s0_pins != '0
                           && !(unpin_valid_q && unpin_line_q == s0_line && s0_pins == PIN_BITS'(1));
  assign s0_protect_room = protect_count(line_protect_q, s0_set) < PROTECT_MAX;
  assign s0_dirty_mask = line_dirty_q[s0_install_line];

  function automatic int unsigned protect_count(logic [CACHE_BLOCKS-1:0] protect,
                                                logic [SET_BITS-1:0] set);
    int unsigned count;
    count = 0;
    for (int way = 0; way < CACHE_WAYS; way++) begin
      if (protect[line_of(set, WAY_BITS'(way))]) begin
        count++;
      end
    end
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Victim choice
  // --------------------------------------------------------------------------

  // Classes in order of preference: empty, not recently used and clean, not
  // recently used, clean, any way that may be evicted.
  logic [CACHE_WAYS-1:0] way_ok;
  logic [CACHE_WAYS-1:0] way_empty;
  logic                  hold_valid_q;
  logic [ LINE_BITS-1:0] hold_line_q;
  logic [ HOLD_BITS-1:0] hold_count_q;

  // A line is kept for HOLD_CYCLES after the replay that releases its last
  // pin. Without the hold an install could take it in the few cycles before
  // the window issues the operations queued behind the replays, and an EXPIRE
  // among them would miss a second time. The count starts one lower because
  // the delayed release keeps the line pinned for the first of those cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_line_q  <= '0;
      hold_count_q <= '0;
    end else if (unpin_last) begin
      hold_valid_q <= 1'b1;
      hold_line_q  <= unpin_line_q;
      hold_count_q <= HOLD_BITS'(HOLD_CYCLES - 2);
    end else if (hold_valid_q) begin
      hold_valid_q <= hold_count_q != '0;
      hold_count_q <= hold_count_q - 1'b1;
    end
  end

  logic [  CACHE_WAYS-1:0]                 way_clean;
  logic [  CACHE_WAYS-1:0]                 way_old;
  logic [             4:0][CACHE_WAYS-1:0] way_class;
  logic [  CACHE_WAYS-1:0]                 victim_choice;
  logic [    WAY_BITS-1:0]                 victim_way;
  logic [CACHE_BLOCKS-1:0]                 line_free;
  logic [CACHE_BLOCKS-1:0]                 line_clean;

  // Line flags first, so the staged block's set only selects among them
  always_comb begin
    for (int line = 0; line < CACHE_BLOCKS; line++) begin
      line_free[line] = line_pins_q[line] == '0 && !line_protect_q[line]
                        && !(hold_valid_q && hold_line_q == LINE_BITS'(line))
                        && !(keep_valid && line_valid_q[line] && line_block_q[line] == keep_block)
                        && !(busy_valid[0] && busy_line[0] == LINE_BITS'(line))
                        && !(busy_valid[1] && busy_line[1] == LINE_BITS'(line));
      line_clean[line] = line_dirty_q[line] == '0;
    end
  end

  always_comb begin
    for (int way = 0; way < CACHE_WAYS; way++) begin
      logic [LINE_BITS-1:0] line;
      line = line_of(stage_set, WAY_BITS'(way));
      way_ok[way]    = line_free[line];
      way_empty[way] = !line_valid_q[line];
      way_clean[way] = line_clean[line];
      way_old[way]   = !line_used_q[line];
    end
    way_class[0] = way_ok & way_empty;
    way_class[1] = way_ok & way_old & way_clean;
    way_class[2] = way_ok & way_old;
    way_class[3] = way_ok & way_clean;
    way_class[4] = way_ok;
  end

  always_comb begin
    victim_choice = '0;
    for (int class_index = 4; class_index >= 0; class_index--) begin
      if (way_class[class_index] != '0) begin
        victim_choice = way_class[class_index];
      end
    end
  end

  utm_first_set #(
      .WIDTH(CACHE_WAYS)
  ) u_victim (
      .bits (victim_choice),
      .index(victim_way)
  );

  assign victim_found        = way_ok != '0;
  assign victim_line         = line_of(stage_set, victim_way);
  assign victim_valid        = line_valid_q[victim_line];
  assign victim_block        = line_block_q[victim_line];
  assign victim_dirty        = line_valid_q[victim_line] && !line_clean[victim_line];
  assign victim_protect_room = protect_count(line_protect_q, stage_set) < PROTECT_MAX;

  // --------------------------------------------------------------------------
  // Update
  // --------------------------------------------------------------------------

  // Not-recently-used bits: touching the last unused way of a set clears the
  // others.
  logic [CACHE_WAYS-1:0] touch_used;
  logic [  SET_BITS-1:0] touch_set;

  assign touch_set = (CACHE_SETS > 1) ? SET_BITS'(s0_update_line >> WAY_BITS) : '0;

  always_comb begin
    for (int way = 0; way < CACHE_WAYS; way++) begin
      touch_used[way] = line_used_q[line_of(touch_set, WAY_BITS'(way))] ||
          line_of(touch_set, WAY_BITS'(way)) == s0_update_line;
    end
    if (&touch_used) begin
      for (int way = 0; way < CACHE_WAYS; way++) begin
        touch_used[way] = line_of(touch_set, WAY_BITS'(way)) == s0_update_line;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q <= '0;
      line_block_q <= '0;
      line_pins_q  <= '0;
      line_used_q  <= '0;
    end else begin
      if (s0_install) begin
        line_valid_q[s0_install_line] <= 1'b1;
        line_block_q[s0_install_line] <= s0_install_block;
        line_pins_q[s0_install_line]  <= s0_install_pins;
      end
      if (unpin_valid_q) begin
        line_pins_q[unpin_line_q] <= line_pins_q[unpin_line_q] - 1'b1;
      end
      if (s0_touch || s0_install) begin
        for (int way = 0; way < CACHE_WAYS; way++) begin
          line_used_q[line_of(touch_set, WAY_BITS'(way))] <= touch_used[way];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Protection
  // --------------------------------------------------------------------------

  // A prefetch protects its line until the line's EXPIRE executes or another
  // change of the line's minimum, which the update stage reports, unless the
  // new minimum is already due. A line whose EXPIRE never comes is released
  // at the third epoch end after it was protected, and a prefetch that hits a
  // protected line renews it.
  logic [EPOCH_BITS-1:0] epoch_q;
  logic                  s0_protect_set;
  logic                  release_current;

  assign epoch_end = epoch_q == '1;
  assign s0_protect_set = s0_prefetch_hit && (line_protect_q[s0_line] || s0_protect_room);
  assign release_current = line_valid_q[release_line] && line_block_q[release_line] == release_block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_protect_q <= '0;
      line_age_q     <= '0;
    end else begin
      if (epoch_end) begin
        for (int line = 0; line < CACHE_BLOCKS; line++) begin
          if (line_protect_q[line]) begin
            line_age_q[line] <= line_age_q[line] + 1'b1;
            if (line_age_q[line] == AGE_LAST) begin
              line_protect_q[line] <= 1'b0;
            end
          end
        end
      end
      if (release_valid && release_current) begin
        line_protect_q[release_line] <= 1'b0;
      end
      if (s0_install) begin
        line_protect_q[s0_install_line] <= s0_install_protect;
        line_age_q[s0_install_line]     <= '0;
      end
      if (s0_protect_set) begin
        line_protect_q[s0_line] <= 1'b1;
        line_age_q[s0_line]     <= '0;
      end
    end
  end

  // An install clears the dirty bits in s0. No operation of that line is in
  // s1 to s3 then, so an s3 update never names the same line.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_dirty_q <= '0;
    end else begin
      if (s0_install) begin
        line_dirty_q[s0_install_line] <= '0;
      end
      if (s3_dirty_valid) begin
        line_dirty_q[s3_line] <= line_dirty_q[s3_line] | s3_dirty_set;
      end
    end
  end

endmodule
