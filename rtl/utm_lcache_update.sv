// ============================================================================
// utm_lcache_update.sv
// Stored block minima and update messages to the last level
// ============================================================================

module utm_lcache_update
  import utm_pkg::*;
  import utm_lcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         reduce_valid,
    input min_t         reduce_min,
    input reduce_side_t reduce_side,
    input logic         reduce_due,

    output logic                  release_valid,
    output logic [ LINE_BITS-1:0] release_line,
    output logic [BLOCK_BITS-1:0] release_block,

    output logic    lcache_level_upd_valid,
    output update_t lcache_level_upd
);

  // The stored minimum of the line is read and replaced as the result leaves
  // the tree, and compared in the next stage, so no compare sits behind the
  // line mux. Results leave in issue order and at most every other cycle, so
  // the next result of a line always reads the one before it.
  min_t         [CACHE_BLOCKS-1:0] line_min_q;
  logic                            compare_valid_q;
  min_t                            compare_min_q;
  min_t                            compare_stored_q;
  reduce_side_t                    compare_side_q;
  logic                            compare_due_q;
  logic                            min_changed;

  // Items without a line (markers of fenced operations, the invalidation of
  // a newly fenced block, the hide of a parked EXPIRE) pass the tree but
  // leave the stored minima alone. Their minimum is sent as invalid, and
  // only the invalidation and the hide set upd.
  min_t                            reduce_result;

  assign reduce_result = reduce_side.clear_min ? '0 : reduce_min;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_min_q      <= '0;
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= reduce_valid;
      if (reduce_valid && !reduce_side.marker) begin
        line_min_q[reduce_side.line] <= reduce_result;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reduce_valid) begin
      compare_min_q    <= reduce_result;
      compare_stored_q <= line_min_q[reduce_side.line];
      compare_side_q   <= reduce_side;
      compare_due_q    <= reduce_due;
    end
  end

  assign min_changed = !compare_side_q.marker
                       && (compare_min_q.valid != compare_stored_q.valid
                           || (compare_min_q.valid
                               && (compare_min_q.deadline != compare_stored_q.deadline
                                   || compare_min_q.slot != compare_stored_q.slot)));

  // The minimum was cleared before the compare
  logic unused_clear_min;

  assign unused_clear_min = compare_side_q.clear_min;

  // An EXPIRE or a change of minimum ends the line's protection, unless the
  // new minimum is already due. Such a block is certain to be expired again
  // soon, and an eviction now costs its EXPIRE a writeback and a fill.
  assign release_valid = compare_valid_q && !compare_side_q.fill
                         && (compare_side_q.pop || min_changed) && !compare_due_q;
  assign release_line = compare_side_q.line;
  assign release_block = compare_side_q.block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lcache_level_upd_valid <= 1'b0;
      lcache_level_upd       <= '0;
    end else begin
      lcache_level_upd_valid <= compare_valid_q && !compare_side_q.fill
                                && (min_changed || compare_side_q.force_upd || compare_side_q.pop
                                    || compare_side_q.gate);
      // Packed in field order, because the formatter reads the field name
      // min as a keyword
      if (compare_valid_q) begin
        lcache_level_upd <= {
          !compare_side_q.fill && (min_changed || compare_side_q.force_upd),
          compare_side_q.block,
          compare_min_q,
          compare_side_q.pop,
          compare_side_q.gate,
          compare_side_q.gate_id
        };
      end
    end
  end

endmodule
