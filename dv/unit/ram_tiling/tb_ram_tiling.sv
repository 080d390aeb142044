// Checks that both RAM wrappers build each memory from the macros of least footprint, or flops.
module ram_tiling_check #(
    parameter int unsigned INDEX = 0
) (
    output int errors
);

  import ram_reference_pkg::*;

  localparam int unsigned DEPTH = SHAPE[INDEX].depth;
  localparam int unsigned WIDTH = SHAPE[INDEX].width;
  localparam int SINGLE_KIND = SHAPE[INDEX].single_kind;
  localparam int DUAL_KIND = SHAPE[INDEX].dual_kind;

  logic             clk = 1'b0;
  logic [WIDTH-1:0] single_rdata;
  logic [WIDTH-1:0] dual_rdata;

  pmd_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_single (
      .clk_i  (clk),
      .en_i   (1'b0),
      .we_i   (1'b0),
      .addr_i ('0),
      .wdata_i('0),
      .rdata_o(single_rdata)
  );

  pmd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dual (
      .clk_i  (clk),
      .re_i   (1'b0),
      .raddr_i('0),
      .rdata_o(dual_rdata),
      .we_i   (1'b0),
      .waddr_i('0),
      .wdata_i('0)
  );

  function automatic string choice(int kind, int unsigned count);
    return (kind < 0) ? "flops" : $sformatf("%s x%0d", MACROS[kind].name, count);
  endfunction

  // Compares a wrapper's choice with the table by the macro's shape and port count.
  function automatic int compare(string wrapper, bit use_macro, int unsigned depth,
                                 int unsigned width, bit two_port, int want);
    bit want_macro;
    want_macro = want >= 0;
    if (use_macro != want_macro) begin
      $display("%s %0dx%0d: macros %0d, want %0d", wrapper, DEPTH, WIDTH, use_macro, want_macro);
      return 1;
    end
    if (want_macro && (depth != MACROS[want].depth || width != MACROS[want].width ||
                       two_port != MACROS[want].two_port)) begin
      $display("%s %0dx%0d: macro %0dx%0d (two-port %0d), want %s", wrapper, DEPTH, WIDTH,
               depth, width, two_port, MACROS[want].name);
      return 1;
    end
    return 0;
  endfunction

  // The one-port wrapper hands a register file to a two-port wrapper of the same size, which must
  // pick the same one. u_dual is such a wrapper.
  function automatic int inner_check();
    if (!u_single.USE_MACRO || u_single.KIND < u_single.TWO_PORT_FIRST) begin
      return 0;
    end
    if (!u_dual.USE_MACRO ||
        u_dual.macro_depth(u_dual.KIND) != u_single.macro_depth(u_single.KIND) ||
        u_dual.macro_width(u_dual.KIND) != u_single.macro_width(u_single.KIND)) begin
      $display("pmd_ram_1p %0dx%0d: the two-port wrapper would not build its register file",
               DEPTH, WIDTH);
      return 1;
    end
    return 0;
  endfunction

  initial begin
    errors = 0;
    #1;
    errors += compare("pmd_ram_1p", u_single.USE_MACRO, u_single.macro_depth(u_single.KIND),
                      u_single.macro_width(u_single.KIND),
                      u_single.KIND >= u_single.TWO_PORT_FIRST, SINGLE_KIND);
    errors += compare("pmd_ram_1r1w", u_dual.USE_MACRO, u_dual.macro_depth(u_dual.KIND),
                      u_dual.macro_width(u_dual.KIND), 1'b1, DUAL_KIND);
    errors += inner_check();
    $display("%0dx%0d: one port %s, two ports %s", DEPTH, WIDTH,
             choice(SINGLE_KIND, SHAPE[INDEX].single_count),
             choice(DUAL_KIND, SHAPE[INDEX].dual_count));
  end

endmodule

module tb_ram_tiling;

  import ram_reference_pkg::*;

  int errors[SHAPES];
  int total;

  for (genvar i = 0; i < SHAPES; i++) begin : g_shape
    ram_tiling_check #(
        .INDEX(i)
    ) u_check (
        .errors(errors[i])
    );
  end

  initial begin
    bit reached[KINDS];
    total = 0;
`ifndef PMD_MACROS
    total++;
    $error("the wrappers build macros only with PMD_MACROS defined");
`endif
    #2;

    // every kind is the choice of some shape, so that each is checked at least once
    for (int i = 0; i < SHAPES; i++) begin
      total += errors[i];
      if (SHAPE[i].single_kind >= 0) begin
        reached[SHAPE[i].single_kind] = 1'b1;
      end
      if (SHAPE[i].dual_kind >= 0) begin
        reached[SHAPE[i].dual_kind] = 1'b1;
      end
    end
    for (int kind = 0; kind < KINDS; kind++) begin
      if (!reached[kind]) begin
        total++;
        $display("%s is the choice of no shape", MACROS[kind].name);
      end
    end

    if (total != 0) begin
      $error("%0d memories not built from the cheapest macros", total);
    end
    $display("RAM tiling checks finished: %0d errors", total);
    $finish;
  end

endmodule
