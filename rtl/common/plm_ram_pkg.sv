// RAM wrapper macro lists

package plm_ram_pkg;

  // Only the synthesis build with macros reads these constants
  /* verilator lint_off UNUSEDPARAM */

  // Arrays up to this size stay in flops
  localparam int unsigned PLM_RAM_FLOP_BITS_MAX = 4096;

  // Macro shape and area in square microns, entries of zero depth are unused
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } plm_ram_macro_t;

  localparam int unsigned PLM_RAM_KINDS_MAX = 8;

  typedef plm_ram_macro_t [PLM_RAM_KINDS_MAX-1:0] plm_ram_macro_list_t;

  // Single-port macros, fakeram7_*
  localparam plm_ram_macro_list_t PLM_RAM_SP_MACROS = {
    plm_ram_macro_t'(0),
    plm_ram_macro_t'(0),
    plm_ram_macro_t'(0),
    plm_ram_macro_t'{depth: 128, width: 64, area: 344},
    plm_ram_macro_t'{depth: 256, width: 32, area: 344},
    plm_ram_macro_t'{depth: 2048, width: 39, area: 3354},
    plm_ram_macro_t'{depth: 64, width: 256, area: 1517},
    plm_ram_macro_t'{depth: 256, width: 256, area: 2752}
  };

  // Register file macros with one read and one write port, fakeregfile_*
  localparam plm_ram_macro_list_t PLM_RAM_1R1W_MACROS = {
    plm_ram_macro_t'(0),
    plm_ram_macro_t'(0),
    plm_ram_macro_t'(0),
    plm_ram_macro_t'(0),
    plm_ram_macro_t'(0),
    plm_ram_macro_t'{depth: 32, width: 46, area: 82},
    plm_ram_macro_t'{depth: 64, width: 64, area: 229},
    plm_ram_macro_t'{depth: 128, width: 64, area: 275}
  };

  // Pick the macro whose tiling of the array has the smallest area
  function automatic int unsigned plm_ram_smallest_kind(plm_ram_macro_list_t macros,
                                                        int unsigned depth, int unsigned width);
    int unsigned best_kind = 0;
    int unsigned best_area = '1;
    for (int unsigned kind = 0; kind < PLM_RAM_KINDS_MAX; kind++) begin
      if (macros[kind].depth != 0) begin
        int unsigned rows = (depth + macros[kind].depth - 1) / macros[kind].depth;
        int unsigned columns = (width + macros[kind].width - 1) / macros[kind].width;
        if (rows * columns * macros[kind].area < best_area) begin
          best_kind = kind;
          best_area = rows * columns * macros[kind].area;
        end
      end
    end
    return best_kind;
  endfunction

  // Find the macro of exactly the given shape, or PLM_RAM_KINDS_MAX when the list has none
  function automatic int unsigned plm_ram_shape_kind(plm_ram_macro_list_t macros,
                                                     int unsigned depth, int unsigned width);
    for (int unsigned kind = 0; kind < PLM_RAM_KINDS_MAX; kind++) begin
      if (macros[kind].depth == depth && macros[kind].width == width) return kind;
    end
    return PLM_RAM_KINDS_MAX;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
