// Two-port RAM wrapper with one read port and one write port.
module pmd_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                                  clk_i,
    input  logic                                  re_i,
    input  logic [pmd_pkg::clog2_min1(DEPTH)-1:0] raddr_i,
    output logic [                     WIDTH-1:0] rdata_o,
    input  logic                                  we_i,
    input  logic [pmd_pkg::clog2_min1(DEPTH)-1:0] waddr_i,
    input  logic [                     WIDTH-1:0] wdata_i
);

  import pmd_pkg::times;
  import pmd_pkg::tiles;

  // MACRO CATALOGUE
  // Footprints include the 2 um placement halo on every side, in units of 0.01 um2.
  localparam int unsigned KINDS = 3;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 32;
      1: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    return (kind == 0) ? 46 : 64;
  endfunction

  function automatic int unsigned macro_footprint(int unsigned kind);
    case (kind)
      0: return 20966;  // fakeregfile_32x46
      1: return 39552;  // fakeregfile_64x64
      default: return 46474;  // fakeregfile_128x64
    endcase
  endfunction

  // words that share one macro row, a power of two so that the lane is an address field
  function automatic int unsigned pack(int unsigned kind, int unsigned width);
    int unsigned words;
    words = 1;
    while (int'(times(
        words << 1, width
    )) <= macro_width(
        kind
    )) begin
      words = words << 1;
    end
    return words;
  endfunction

  function automatic longint unsigned layout_cost(int unsigned kind, int unsigned depth,
                                                  int unsigned width);
    int unsigned lines;
    int unsigned columns;
    lines   = tiles(depth, int'(times(pack(kind, width), macro_depth(kind))));
    columns = tiles(width, macro_width(kind));
    return times(int'(times(lines, columns)), macro_footprint(kind));
  endfunction

  function automatic int unsigned best_kind(int unsigned depth, int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    best      = 0;
    best_cost = '1;
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      if (layout_cost(kind, depth, width) < best_cost) begin
        best      = kind;
        best_cost = layout_cost(kind, depth, width);
      end
    end
    return best;
  endfunction

  // FLOPS OR MACROS
  // A flop array takes about 0.58 um2 of core a bit, as in the single-port wrapper.
`ifdef PMD_MACROS
  localparam int unsigned FLOP_BIT_COST = 58;
  localparam int unsigned KIND = best_kind(DEPTH, WIDTH);
  localparam bit USE_MACRO =
      layout_cost(KIND, DEPTH, WIDTH) < times(int'(times(DEPTH, WIDTH)), FLOP_BIT_COST);
`else
  localparam int unsigned KIND = 0;
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // TILING
    localparam int unsigned MACRO_DEPTH = macro_depth(KIND);
    localparam int unsigned MACRO_WIDTH = macro_width(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned PACK = pack(KIND, WIDTH);
    localparam int unsigned LANE_W = $clog2(PACK);
    localparam int unsigned ROWS = tiles(DEPTH, int'(times(PACK, MACRO_DEPTH)));
    localparam int unsigned COLUMNS = tiles(WIDTH, MACRO_WIDTH);
    localparam int unsigned ROW_W = pmd_pkg::clog2_min1(ROWS);
    localparam int unsigned LANE_SEL_W = pmd_pkg::clog2_min1(PACK);
    localparam int unsigned SPAN_W = int'(times(COLUMNS, MACRO_WIDTH));
    localparam int unsigned PACKED_W = int'(times(PACK, WIDTH));

    logic [              MACRO_ADDR_W-1:0]                                   read_line;
    logic [              MACRO_ADDR_W-1:0]                                   write_line;
    logic [                     ROW_W-1:0]                                   read_row;
    logic [                     ROW_W-1:0]                                   write_row;
    logic [                LANE_SEL_W-1:0]                                   write_lane;
    logic [                   COLUMNS-1:0][MACRO_WIDTH-1:0]                  macro_wdata;
    logic [                   COLUMNS-1:0][MACRO_WIDTH-1:0]                  macro_wmask;
    logic [                      PACK-1:0][      WIDTH-1:0]                  lane_wmask;
    logic [                      PACK-1:0][      WIDTH-1:0]                  lane_rdata;
    // verilator lint_off UNUSEDSIGNAL
    // Bits of a macro row past the packed words are never read.
    logic [                      ROWS-1:0][    COLUMNS-1:0][MACRO_WIDTH-1:0] macro_rdata;
    logic [pmd_pkg::clog2_min1(DEPTH)-1:0]                                   read_word;
    logic [pmd_pkg::clog2_min1(DEPTH)-1:0]                                   write_word;
    // verilator lint_on UNUSEDSIGNAL

    // ADDRESS SPLIT
    assign read_word  = raddr_i >> LANE_W;
    assign write_word = waddr_i >> LANE_W;
    assign read_line  = MACRO_ADDR_W'(read_word);
    assign write_line = MACRO_ADDR_W'(write_word);
    assign read_row   = (ROWS > 1) ? ROW_W'(read_word >> MACRO_ADDR_W) : '0;
    assign write_row  = (ROWS > 1) ? ROW_W'(write_word >> MACRO_ADDR_W) : '0;
    assign write_lane = (PACK > 1) ? LANE_SEL_W'(waddr_i) : '0;

    // WRITE LANES
    always_comb begin
      for (int unsigned lane = 0; lane < PACK; lane++) begin
        lane_wmask[lane] = (write_lane == LANE_SEL_W'(lane)) ? '1 : '0;
      end
    end

    assign macro_wdata = SPAN_W'({PACK{wdata_i}});
    assign macro_wmask = SPAN_W'(lane_wmask);

    // READ SELECT
    // Macro read data is valid only in the cycle after the read, so the row and lane are kept for
    // that cycle alone.
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        read_row_q <= read_row;
      end

      assign lane_rdata = PACKED_W'(macro_rdata[read_row_q]);
    end else begin : g_one_row
      assign lane_rdata = PACKED_W'(macro_rdata[0]);
    end

    if (PACK > 1) begin : g_lanes
      logic [LANE_SEL_W-1:0] read_lane_q;

      always_ff @(posedge clk_i) begin
        read_lane_q <= LANE_SEL_W'(raddr_i);
      end

      assign rdata_o = lane_rdata[read_lane_q];
    end else begin : g_one_lane
      assign rdata_o = lane_rdata[0];
    end

`ifndef SYNTHESIS
    // The macros give no read data for a line that is written in the same cycle.
    no_line_collision :
    assert property (@(posedge clk_i) re_i && we_i |-> read_word != write_word)
    else $error("read and write of macro line %0d in one cycle", read_word);
`endif

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic read_select;
      logic write_select;

      assign read_select  = re_i && (read_row == ROW_W'(r));
      assign write_select = we_i && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_select),
              .raddr_in (read_line),
              .rdata_out(macro_rdata[r][c]),
              .wclk     (clk_i),
              .wen_in   (write_select),
              .waddr_in (write_line),
              .wdata_in (macro_wdata[c]),
              .wmask_in (macro_wmask[c])
          );
        end else if (KIND == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_select),
              .raddr_in (read_line),
              .rdata_out(macro_rdata[r][c]),
              .wclk     (clk_i),
              .wen_in   (write_select),
              .waddr_in (write_line),
              .wdata_in (macro_wdata[c]),
              .wmask_in (macro_wmask[c])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_select),
              .raddr_in (read_line),
              .rdata_out(macro_rdata[r][c]),
              .wclk     (clk_i),
              .wen_in   (write_select),
              .waddr_in (write_line),
              .wdata_in (macro_wdata[c]),
              .wmask_in (macro_wmask[c])
          );
        end
      end
    end
  end else begin : g_array
    // STORAGE
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem[raddr_i];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  no_read_write_collision :
  assert property (@(posedge clk_i) re_i && we_i |-> raddr_i != waddr_i)
  else $error("read and write of address %0d in one cycle", raddr_i);

  read_address_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < DEPTH)
  else $error("read address %0d out of range", raddr_i);

  write_address_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < DEPTH)
  else $error("write address %0d out of range", waddr_i);
`endif

endmodule
