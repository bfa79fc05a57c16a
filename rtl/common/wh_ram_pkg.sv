// Platform RAM macro shapes and the tiling choice shared by the RAM wrappers.
package wh_ram_pkg;

  // ---------------------------------------------------------------------------
  // MACRO SHAPES
  // ---------------------------------------------------------------------------
  // Areas are the LEF outlines grown by the 2 um placement halo on every
  // side, in units of 0.01 square micrometres.
  typedef enum int unsigned {
    FAKERAM7_64X21,
    FAKERAM7_64X25,
    FAKERAM7_64X28,
    FAKERAM7_64X256,
    FAKERAM7_128X64,
    FAKERAM7_256X32,
    FAKERAM7_256X34,
    FAKERAM7_256X256,
    FAKERAM7_2048X39,
    FAKERAM_32X46,
    FAKERAM_64X20,
    FAKERAM_64X22,
    FAKERAM_256X64,
    FAKERAM_256X128,
    FAKERAM_512X8,
    FAKEREGFILE_32X46,
    FAKEREGFILE_64X64,
    FAKEREGFILE_128X64
  } ram_macro_e;

  localparam int unsigned MACROS = 18;

  // Arrays of this many bits or fewer stay flops. Only the macro build reads
  // the limit, so lint of the flop build must not count it as unused.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned FLOP_LIMIT = 4096;
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic two_port;  // register file with separate read and write ports
    logic [31:0] depth;
    logic [31:0] width;
    logic [31:0] area;
  } ram_shape_t;

  localparam ram_shape_t SHAPE[MACROS] = '{
      '{1'b0, 32'd64, 32'd21, 32'd14455},
      '{1'b0, 32'd64, 32'd25, 32'd17110},
      '{1'b0, 32'd64, 32'd28, 32'd18630},
      '{1'b0, 32'd64, 32'd256, 32'd189230},
      '{1'b0, 32'd128, 32'd64, 32'd53043},
      '{1'b0, 32'd256, 32'd32, 32'd56856},
      '{1'b0, 32'd256, 32'd34, 32'd59478},
      '{1'b0, 32'd256, 32'd256, 32'd327800},
      '{1'b0, 32'd2048, 32'd39, 32'd415070},
      '{1'b0, 32'd32, 32'd46, 32'd15322},
      '{1'b0, 32'd64, 32'd20, 32'd14166},
      '{1'b0, 32'd64, 32'd22, 32'd15033},
      '{1'b0, 32'd256, 32'd64, 32'd95312},
      '{1'b0, 32'd256, 32'd128, 32'd182336},
      '{1'b0, 32'd512, 32'd8, 32'd37628},
      '{1'b1, 32'd32, 32'd46, 32'd20966},
      '{1'b1, 32'd64, 32'd64, 32'd39552},
      '{1'b1, 32'd128, 32'd64, 32'd46474}
  };

  // ---------------------------------------------------------------------------
  // TILING CHOICE
  // ---------------------------------------------------------------------------
  // Of the macros of the requested kind, the tiling with the smallest total
  // area wins, and of equal areas the one with fewer macros. Called only with
  // constants, at elaboration.
  function automatic ram_macro_e pick_macro(input logic two_port, input int unsigned depth,
                                            input int unsigned width);
    longint unsigned best_area;
    int unsigned best_count;
    ram_macro_e best;
    best_area = '1;
    best_count = '1;
    best = two_port ? FAKEREGFILE_32X46 : FAKERAM7_64X21;
    for (int unsigned i = 0; i < MACROS; i++) begin
      int unsigned rows;
      int unsigned cols;
      longint unsigned area;
      if (SHAPE[i].two_port == two_port) begin
        rows = (depth + SHAPE[i].depth - 1) / SHAPE[i].depth;
        cols = (width + SHAPE[i].width - 1) / SHAPE[i].width;
        area = longint'(rows) * cols * SHAPE[i].area;
        if ((area < best_area) || ((area == best_area) && (rows * cols < best_count))) begin
          best_area = area;
          best_count = rows * cols;
          best = ram_macro_e'(i);
        end
      end
    end
    return best;
  endfunction

endpackage
