// ASAP7 RAM macro table

package ebc_ram_macro_pkg;

  // Largest array kept in flops. Only make synth reads it, so plain lint sees
  // it unused.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned MaxFlopBits = 4096;
  /* verilator lint_on UNUSEDPARAM */

  // Placement halo on each side of a macro, in nm
  localparam longint unsigned HaloNm = 2000;

  typedef enum logic [4:0] {
    Fakeram7_128x64,
    Fakeram7_2048x39,
    Fakeram7_256x256,
    Fakeram7_256x32,
    Fakeram7_256x34,
    Fakeram7_64x21,
    Fakeram7_64x25,
    Fakeram7_64x256,
    Fakeram7_64x28,
    Fakeram_256x128,
    Fakeram_256x64,
    Fakeram_32x46,
    Fakeram_512x8,
    Fakeram_64x20,
    Fakeram_64x22,
    Fakeregfile_128x64,
    Fakeregfile_32x46,
    Fakeregfile_64x64
  } ram_macro_e;

  localparam int unsigned NumMacros = 18;

  typedef struct packed {
    logic        one_port;
    logic [15:0] depth;
    logic [15:0] width;
    logic [31:0] size_x_nm;
    logic [31:0] size_y_nm;
  } ram_macro_t;

  // Words, bits and LEF size of each macro
  function automatic ram_macro_t macro_shape(ram_macro_e kind);
    case (kind)
      Fakeram7_128x64:    return '{1'b1, 16'd128, 16'd64, 32'd16720, 32'd21600};
      Fakeram7_2048x39:   return '{1'b1, 16'd2048, 16'd39, 32'd20330, 32'd166600};
      Fakeram7_256x256:   return '{1'b1, 16'd256, 16'd256, 32'd33250, 32'd84000};
      Fakeram7_256x32:    return '{1'b1, 16'd256, 16'd32, 32'd8360, 32'd42000};
      Fakeram7_256x34:    return '{1'b1, 16'd256, 16'd34, 32'd8930, 32'd42000};
      Fakeram7_64x21:     return '{1'b1, 16'd64, 16'd21, 32'd5510, 32'd11200};
      Fakeram7_64x25:     return '{1'b1, 16'd64, 16'd25, 32'd13110, 32'd6000};
      Fakeram7_64x256:    return '{1'b1, 16'd64, 16'd256, 32'd33250, 32'd46800};
      Fakeram7_64x28:     return '{1'b1, 16'd64, 16'd28, 32'd14630, 32'd6000};
      Fakeram_256x128:    return '{1'b1, 16'd256, 16'd128, 32'd16720, 32'd84000};
      Fakeram_256x64:     return '{1'b1, 16'd256, 16'd64, 32'd16720, 32'd42000};
      Fakeram_32x46:      return '{1'b1, 16'd32, 16'd46, 32'd6080, 32'd11200};
      Fakeram_512x8:      return '{1'b1, 16'd512, 16'd8, 32'd4180, 32'd42000};
      Fakeram_64x20:      return '{1'b1, 16'd64, 16'd20, 32'd5320, 32'd11200};
      Fakeram_64x22:      return '{1'b1, 16'd64, 16'd22, 32'd5890, 32'd11200};
      Fakeregfile_128x64: return '{1'b0, 16'd128, 16'd64, 32'd8360, 32'd33600};
      Fakeregfile_32x46:  return '{1'b0, 16'd32, 16'd46, 32'd6080, 32'd16800};
      Fakeregfile_64x64:  return '{1'b0, 16'd64, 16'd64, 32'd8360, 32'd28000};
      default:            return '0;
    endcase
  endfunction

  function automatic int unsigned tile_count(ram_macro_e kind, int unsigned width,
                                             int unsigned depth);
    int unsigned rows;
    int unsigned columns;
    rows = 32'(macro_shape(kind).depth);
    columns = 32'(macro_shape(kind).width);
    return ((depth + rows - 1) / rows) * ((width + columns - 1) / columns);
  endfunction

  function automatic longint unsigned tile_footprint(ram_macro_e kind, int unsigned width,
                                                     int unsigned depth);
    longint unsigned size_x;
    longint unsigned size_y;
    size_x = 64'(macro_shape(kind).size_x_nm) + 2 * HaloNm;
    size_y = 64'(macro_shape(kind).size_y_nm) + 2 * HaloNm;
    return 64'(tile_count(kind, width, depth)) * size_x * size_y;
  endfunction

  // Pick the macro with the smallest footprint, halos included, then the fewest tiles
  function automatic ram_macro_e pick_macro(logic one_port, int unsigned width, int unsigned depth);
    ram_macro_e best;
    logic       found;
    found = 1'b0;
    best  = Fakeram7_128x64;
    for (int unsigned index = 0; index < NumMacros; index++) begin
      ram_macro_e kind;
      kind = ram_macro_e'(index);
      if (macro_shape(kind).one_port == one_port) begin
        if (!found || tile_footprint(
                kind, width, depth
            ) < tile_footprint(
                best, width, depth
            ) || (tile_footprint(
                kind, width, depth
            ) == tile_footprint(
                best, width, depth
            ) && tile_count(
                kind, width, depth
            ) < tile_count(
                best, width, depth
            ))) begin
          best  = kind;
          found = 1'b1;
        end
      end
    end
    return best;
  endfunction

endpackage
