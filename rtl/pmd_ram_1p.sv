// Single-port RAM wrapper: one read or write a cycle, read data one cycle later.
module pmd_ram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                                  clk_i,
    input  logic                                  en_i,
    input  logic                                  we_i,
    input  logic [pmd_pkg::clog2_min1(DEPTH)-1:0] addr_i,
    input  logic [                     WIDTH-1:0] wdata_i,
    output logic [                     WIDTH-1:0] rdata_o
);

  import pmd_pkg::times;
  import pmd_pkg::tiles;

  // MACRO CATALOGUE
  // Footprints include the 2 um placement halo on every side, in units of 0.01 um2. The kinds
  // from TWO_PORT_FIRST on are register files, which the two-port wrapper builds. The platform's
  // fakeram_256x64, fakeram7_128x64 and fakeram7_64x256 are left out, because
  // fakeregfile_128x64 holds their words in less footprint in every shape.
  localparam int unsigned KINDS = 15;
  localparam int unsigned TWO_PORT_FIRST = 12;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0, 12: return 32;
      1, 2, 3, 4, 5, 13: return 64;
      10: return 512;
      11: return 2048;
      14: return 128;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0, 12: return 46;
      1: return 20;
      2: return 21;
      3: return 22;
      4: return 25;
      5: return 28;
      6: return 32;
      7: return 34;
      8: return 128;
      9: return 256;
      10: return 8;
      11: return 39;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(int unsigned kind);
    case (kind)
      0: return 15322;  // fakeram_32x46
      1: return 14166;  // fakeram_64x20
      2: return 14455;  // fakeram7_64x21
      3: return 15033;  // fakeram_64x22
      4: return 17110;  // fakeram7_64x25
      5: return 18630;  // fakeram7_64x28
      6: return 56856;  // fakeram7_256x32
      7: return 59478;  // fakeram7_256x34
      8: return 182336;  // fakeram_256x128
      9: return 327800;  // fakeram7_256x256
      10: return 37628;  // fakeram_512x8
      11: return 415070;  // fakeram7_2048x39
      12: return 20966;  // fakeregfile_32x46
      13: return 39552;  // fakeregfile_64x64
      default: return 46474;  // fakeregfile_128x64
    endcase
  endfunction

  // words that share one macro row, which needs the write mask of a register file
  function automatic int unsigned pack(int unsigned kind, int unsigned width);
    int unsigned words;
    words = 1;
    if (kind >= TWO_PORT_FIRST) begin
      while (int'(times(words << 1, width)) <= macro_width(kind)) begin
        words = words << 1;
      end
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
    longint unsigned cost;
    best      = 0;
    best_cost = '1;
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      cost = layout_cost(kind, depth, width);
      if (cost < best_cost) begin
        best      = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // FLOPS OR MACROS
  // A flop array takes about 0.45 um2 of cells a bit, or 0.58 um2 of core at the layout's
  // utilization, so a memory is built from macros wherever their footprint is smaller.
`ifdef PMD_MACROS
  localparam int unsigned FLOP_BIT_COST = 58;
  localparam int unsigned KIND = best_kind(DEPTH, WIDTH);
  localparam bit USE_MACRO =
      layout_cost(KIND, DEPTH, WIDTH) < times(int'(times(DEPTH, WIDTH)), FLOP_BIT_COST);
`else
  localparam int unsigned KIND = 0;
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO && KIND >= TWO_PORT_FIRST) begin : g_two_port
    // REGISTER FILE
    // One port at a time, through the two-port wrapper, which picks the same register file.
    pmd_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (en_i && !we_i),
        .raddr_i(addr_i),
        .rdata_o(rdata_o),
        .we_i   (en_i && we_i),
        .waddr_i(addr_i),
        .wdata_i(wdata_i)
    );
  end else if (USE_MACRO) begin : g_macro
    // TILING
    localparam int unsigned MACRO_DEPTH = macro_depth(KIND);
    localparam int unsigned MACRO_WIDTH = macro_width(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = tiles(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLUMNS = tiles(WIDTH, MACRO_WIDTH);
    localparam int unsigned ROW_W = pmd_pkg::clog2_min1(ROWS);
    localparam int unsigned SPAN_W = int'(times(COLUMNS, MACRO_WIDTH));

    logic [MACRO_ADDR_W-1:0]                                   macro_addr;
    logic [       ROW_W-1:0]                                   row;
    logic [     COLUMNS-1:0][MACRO_WIDTH-1:0]                  macro_wdata;
    // verilator lint_off UNUSEDSIGNAL
    // Columns past WIDTH in the last macro are never read.
    logic [        ROWS-1:0][    COLUMNS-1:0][MACRO_WIDTH-1:0] macro_rdata;
    // verilator lint_on UNUSEDSIGNAL

    assign macro_addr  = MACRO_ADDR_W'(addr_i);
    assign row         = (ROWS > 1) ? ROW_W'(addr_i >> MACRO_ADDR_W) : '0;
    assign macro_wdata = SPAN_W'(wdata_i);

    // READ SELECT
    // Macro read data is valid only in the cycle after the read, so the row is kept for that
    // cycle alone.
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        read_row_q <= row;
      end

      assign rdata_o = WIDTH'(macro_rdata[read_row_q]);
    end else begin : g_one_row
      assign rdata_o = WIDTH'(macro_rdata[0]);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;

      assign select = en_i && (row == ROW_W'(r));

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        case (KIND)
          0: begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c]),
                .rd_out (macro_rdata[r][c])
            );
          end
          1: begin : g_64x20
            fakeram_64x20 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c]),
                .rd_out (macro_rdata[r][c])
            );
          end
          2: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c]),
                .rd_out (macro_rdata[r][c])
            );
          end
          3: begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c]),
                .rd_out (macro_rdata[r][c])
            );
          end
          4: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c]),
                .rd_out (macro_rdata[r][c])
            );
          end
          5: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c]),
                .rd_out (macro_rdata[r][c])
            );
          end
          6: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c]),
                .rd_out (macro_rdata[r][c])
            );
          end
          7: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c]),
                .rd_out (macro_rdata[r][c])
            );
          end
          8: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c]),
                .rd_out (macro_rdata[r][c])
            );
          end
          9: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c]),
                .rd_out (macro_rdata[r][c])
            );
          end
          10: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c]),
                .rd_out (macro_rdata[r][c])
            );
          end
          default: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (select),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata[c]),
                .rd_out (macro_rdata[r][c])
            );
          end
        endcase
      end
    end
  end else begin : g_array
    // STORAGE
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_o <= mem[addr_i];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < DEPTH)
  else $error("address %0d out of range", addr_i);
`endif

endmodule
