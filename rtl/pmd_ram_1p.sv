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
  // Footprints include the 2 um placement halo on every side, in units of 0.01 um2.
  localparam int unsigned KINDS = 4;

  function automatic int unsigned macro_depth(int unsigned kind);
    return (kind == 3) ? 2048 : 256;
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 32;
      1: return 64;
      2: return 128;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(int unsigned kind);
    case (kind)
      0: return 56856;  // fakeram7_256x32
      1: return 95312;  // fakeram_256x64
      2: return 182336;  // fakeram_256x128
      default: return 415070;  // fakeram7_2048x39
    endcase
  endfunction

  function automatic int unsigned best_kind(int unsigned depth, int unsigned width);
    int unsigned     best;
    int unsigned     count;
    longint unsigned best_cost;
    longint unsigned cost;
    best      = 0;
    best_cost = '1;
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      count = int'(times(tiles(depth, macro_depth(kind)), tiles(width, macro_width(kind))));
      cost  = times(count, macro_footprint(kind));
      if (cost < best_cost) begin
        best      = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

`ifdef PMD_MACROS
  localparam longint unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = times(DEPTH, WIDTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    // TILING
    localparam int unsigned KIND = best_kind(DEPTH, WIDTH);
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
        if (KIND == 0) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c]),
              .rd_out (macro_rdata[r][c])
          );
        end else if (KIND == 1) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c]),
              .rd_out (macro_rdata[r][c])
          );
        end else if (KIND == 2) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c]),
              .rd_out (macro_rdata[r][c])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (select),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (macro_wdata[c]),
              .rd_out (macro_rdata[r][c])
          );
        end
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
