// ============================================================================
// utm_ram_pkg.sv
// Memory macro table and tiling choice
// ============================================================================

package utm_ram_pkg;

  // --------------------------------------------------------------------------
  // Limits
  // --------------------------------------------------------------------------

  // Arrays up to this size are built from flops, larger ones from macros
  localparam int unsigned REG_BITS_MAX = 4096;

  // Placement halo on each side of a macro, in um
  localparam int unsigned HALO_UM = 2;

  // --------------------------------------------------------------------------
  // One-port macros (fakeram7_*)
  // --------------------------------------------------------------------------

  localparam int unsigned RAM_1RW_KINDS = 9;

  function automatic int unsigned ram_1rw_depth(int unsigned kind);
    case (kind)
      0:       return 64;
      1:       return 64;
      2:       return 64;
      3:       return 64;
      4:       return 128;
      5:       return 256;
      6:       return 256;
      7:       return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned ram_1rw_width(int unsigned kind);
    case (kind)
      0:       return 21;
      1:       return 25;
      2:       return 28;
      3:       return 256;
      4:       return 64;
      5:       return 32;
      6:       return 34;
      7:       return 256;
      default: return 39;
    endcase
  endfunction

  // Outline in nm, from the macros' LEF
  function automatic int unsigned ram_1rw_x_nm(int unsigned kind);
    case (kind)
      0:       return 5510;
      1:       return 13110;
      2:       return 14630;
      3:       return 33250;
      4:       return 16720;
      5:       return 8360;
      6:       return 8930;
      7:       return 33250;
      default: return 20330;
    endcase
  endfunction

  function automatic int unsigned ram_1rw_y_nm(int unsigned kind);
    case (kind)
      0:       return 11200;
      1:       return 6000;
      2:       return 6000;
      3:       return 46800;
      4:       return 21600;
      5:       return 42000;
      6:       return 42000;
      7:       return 84000;
      default: return 166600;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // One-read one-write macros (fakeregfile_*)
  // --------------------------------------------------------------------------

  localparam int unsigned RAM_1R1W_KINDS = 3;

  function automatic int unsigned ram_1r1w_depth(int unsigned kind);
    case (kind)
      0:       return 32;
      1:       return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned ram_1r1w_width(int unsigned kind);
    case (kind)
      0:       return 46;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned ram_1r1w_x_nm(int unsigned kind);
    case (kind)
      0:       return 6080;
      default: return 8360;
    endcase
  endfunction

  function automatic int unsigned ram_1r1w_y_nm(int unsigned kind);
    case (kind)
      0:       return 16800;
      1:       return 28000;
      default: return 33600;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Tiling choice
  // --------------------------------------------------------------------------

  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Area of one macro with its halo, in 0.01 um^2
  function automatic int unsigned halo_area(int unsigned x_nm, int unsigned y_nm);
    return ceil_div(x_nm + 2 * HALO_UM * 1000, 100) * ceil_div(y_nm + 2 * HALO_UM * 1000, 100);
  endfunction

  // Fewest macros first, then least area with halos
  function automatic int unsigned ram_1rw_kind(int unsigned width, int unsigned depth);
    int unsigned best = 0;
    int unsigned best_count = '1;
    int unsigned best_area = '1;
    for (int unsigned kind = 0; kind < RAM_1RW_KINDS; kind++) begin
      int unsigned count;
      int unsigned area;
      count = ceil_div(width, ram_1rw_width(kind)) * ceil_div(depth, ram_1rw_depth(kind));
      area  = count * halo_area(ram_1rw_x_nm(kind), ram_1rw_y_nm(kind));
      if (count < best_count || (count == best_count && area < best_area)) begin
        best       = kind;
        best_count = count;
        best_area  = area;
      end
    end
    return best;
  endfunction

  function automatic int unsigned ram_1r1w_kind(int unsigned width, int unsigned depth);
    int unsigned best = 0;
    int unsigned best_count = '1;
    int unsigned best_area = '1;
    for (int unsigned kind = 0; kind < RAM_1R1W_KINDS; kind++) begin
      int unsigned count;
      int unsigned area;
      count = ceil_div(width, ram_1r1w_width(kind)) * ceil_div(depth, ram_1r1w_depth(kind));
      area  = count * halo_area(ram_1r1w_x_nm(kind), ram_1r1w_y_nm(kind));
      if (count < best_count || (count == best_count && area < best_area)) begin
        best       = kind;
        best_count = count;
        best_area  = area;
      end
    end
    return best;
  endfunction

endpackage
