// Reference choice of macro or flops for a RAM wrapper, worked out from the macros' LEF sizes.
package ram_reference_pkg;

  typedef struct {
    string       name;
    int unsigned depth;
    int unsigned width;
    bit          two_port;
    longint      size_x;  // LEF SIZE in nm
    longint      size_y;
  } macro_t;

  // PLATFORM MACROS
  // fakeram_256x64, fakeram7_128x64 and fakeram7_64x256 are left out: fakeregfile_128x64 is
  // smaller in every shape that they could hold.
  localparam int unsigned KINDS = 15;
  localparam macro_t MACROS[KINDS] = '{
      '{"fakeram_32x46", 32, 46, 1'b0, 6080, 11200},
      '{"fakeram_64x20", 64, 20, 1'b0, 5320, 11200},
      '{"fakeram7_64x21", 64, 21, 1'b0, 5510, 11200},
      '{"fakeram_64x22", 64, 22, 1'b0, 5890, 11200},
      '{"fakeram7_64x25", 64, 25, 1'b0, 13110, 6000},
      '{"fakeram7_64x28", 64, 28, 1'b0, 14630, 6000},
      '{"fakeram7_256x32", 256, 32, 1'b0, 8360, 42000},
      '{"fakeram7_256x34", 256, 34, 1'b0, 8930, 42000},
      '{"fakeram_256x128", 256, 128, 1'b0, 16720, 84000},
      '{"fakeram7_256x256", 256, 256, 1'b0, 33250, 84000},
      '{"fakeram_512x8", 512, 8, 1'b0, 4180, 42000},
      '{"fakeram7_2048x39", 2048, 39, 1'b0, 20330, 166600},
      '{"fakeregfile_32x46", 32, 46, 1'b1, 6080, 16800},
      '{"fakeregfile_64x64", 64, 64, 1'b1, 8360, 28000},
      '{"fakeregfile_128x64", 128, 64, 1'b1, 8360, 33600}
  };

  localparam longint HALO = 2000;  // nm on every side
  localparam longint FLOP_BIT_AREA = 580000;  // nm2 of core a bit of a flop array

  function automatic longint footprint(int kind);
    return (MACROS[kind].size_x + 2 * HALO) * (MACROS[kind].size_y + 2 * HALO);
  endfunction

  // words a macro row holds: a power of two, and more than one only with a write mask
  function automatic longint words_per_row(int kind, int unsigned width);
    longint words;
    words = 1;
    if (MACROS[kind].two_port) begin
      while (2 * words * width <= MACROS[kind].width) begin
        words = 2 * words;
      end
    end
    return words;
  endfunction

  function automatic longint macro_count(int kind, int unsigned depth, int unsigned width);
    longint rows_of_words;
    longint lines;
    longint columns;
    rows_of_words = (longint'(depth) + words_per_row(kind, width) - 1) / words_per_row(kind, width);
    lines = (rows_of_words + MACROS[kind].depth - 1) / MACROS[kind].depth;
    columns = (longint'(width) + MACROS[kind].width - 1) / MACROS[kind].width;
    return lines * columns;
  endfunction

  function automatic longint area(int kind, int unsigned depth, int unsigned width);
    return macro_count(kind, depth, width) * footprint(kind);
  endfunction

  // cheapest kind; a two-port memory can take register files only
  function automatic int cheapest(int unsigned depth, int unsigned width, bit two_port);
    int best;
    best = -1;
    for (int kind = 0; kind < KINDS; kind++) begin
      if (two_port && !MACROS[kind].two_port) begin
        continue;
      end
      if (best < 0 || area(kind, depth, width) < area(best, depth, width)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  function automatic bit uses_macro(int unsigned depth, int unsigned width, bit two_port);
    return area(cheapest(depth, width, two_port), depth, width) <
        longint'(depth) * width * FLOP_BIT_AREA;
  endfunction

  // SHAPES
  // The block's memories at the default, ROW_MAX 256 and swept builds, then shapes in which the
  // other kinds win. Every kind above is the choice of at least one shape.
  typedef struct {
    int unsigned depth;
    int unsigned width;
  } shape_t;

  localparam int unsigned SHAPES = 30;
  localparam shape_t SHAPE[SHAPES] = '{
      '{4096, 64},  // air references
      '{512, 48},  // group map
      '{896, 24},  // coefficient bank
      '{128, 64},  // bad-pixel map
      '{128, 48},  // rate table
      '{256, 48},  // pile-up table
      '{64, 81},  // line buffer
      '{64, 30},  // payload store
      '{16384, 80},  // air references, ROW_MAX 256
      '{2048, 48},  // group map, ROW_MAX 256
      '{1536, 24},  // coefficient bank, ROW_MAX 256
      '{512, 64},  // bad-pixel map, ROW_MAX 256
      '{256, 101},  // line buffer, ROW_MAX 256
      '{256, 33},  // payload store, ROW_MAX 256
      '{4096, 96},  // air references, BINS 6
      '{4096, 32},  // air references, BINS 2
      '{64, 41},  // line buffer, BINS 2
      '{32, 48},  // group map, LANES 4
      '{64, 25},  // payload store, LANES 4
      '{8, 64},  // bad-pixel map, LANES 4
      '{64, 44},
      '{64, 64},
      '{128, 11},
      '{256, 64},
      '{256, 96},
      '{256, 128},
      '{256, 256},
      '{300, 50},
      '{512, 8},
      '{16384, 16}
  };

endpackage
