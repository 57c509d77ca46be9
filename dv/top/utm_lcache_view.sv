// ============================================================================
// utm_lcache_view.sv
// Leaf cache lines seen by the top-level bench
// ============================================================================

// Simulation only. The bench overlays the valid lines on memory before it
// compares the leaf region with the model. The outputs are marked public so
// that Verilator, which makes only the top level public, shows them too.
module utm_lcache_view
  import utm_pkg::*;
  import utm_lcache_pkg::*;
(
    input logic [CACHE_BLOCKS-1:0]                 line_valid,
    input logic [CACHE_BLOCKS-1:0][BLOCK_BITS-1:0] line_block,
    input logic [CACHE_BLOCKS-1:0][         D-1:0] line_dirty,
    input logic [    ROW_BITS-1:0]                 data_rows  [CACHE_BLOCKS]
);

  logic [CACHE_BLOCKS-1:0]                 view_line_valid  /*verilator public_flat_rd*/;
  logic [CACHE_BLOCKS-1:0][BLOCK_BITS-1:0] view_line_block  /*verilator public_flat_rd*/;
  logic [CACHE_BLOCKS-1:0][         D-1:0] view_line_dirty  /*verilator public_flat_rd*/;
  logic [CACHE_BLOCKS-1:0][  ROW_BITS-1:0] view_line_data   /*verilator public_flat_rd*/;

  assign view_line_valid = line_valid;
  assign view_line_block = line_block;
  assign view_line_dirty = line_dirty;

  for (genvar line = 0; line < CACHE_BLOCKS; line++) begin : g_line
    assign view_line_data[line] = data_rows[line];
  end

endmodule

bind utm_top utm_lcache_view u_lcache_view (
    .line_valid(u_lcache.u_tags.line_valid_q),
    .line_block(u_lcache.u_tags.line_block_q),
    .line_dirty(u_lcache.u_tags.line_dirty_q),
    .data_rows (u_lcache.u_exec.u_data_ram.g_registers.mem)
);
