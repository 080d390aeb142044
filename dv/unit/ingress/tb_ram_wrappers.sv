// Self-checking testbench of the RAM wrappers against a reference array, with and without macros.
module ram_wrapper_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned SEED  = 1
) (
    input  logic clk,
    output int   errors,
    output int   reads,
    output int   single_kind,
    output int   dual_kind,
    output logic done
);

  import ram_reference_pkg::*;

  localparam int unsigned ADDR_W = pmd_pkg::clog2_min1(DEPTH);
  localparam int unsigned ACCESSES = 4000;
`ifdef PMD_MACROS
  localparam bit SINGLE_MACRO = uses_macro(DEPTH, WIDTH, 1'b0);
  localparam bit DUAL_MACRO = uses_macro(DEPTH, WIDTH, 1'b1);
`else
  localparam bit SINGLE_MACRO = 1'b0;
  localparam bit DUAL_MACRO = 1'b0;
`endif
  // words of one register-file line, which must not be read and written in one cycle
  localparam int unsigned LINE_SHIFT =
      DUAL_MACRO ? $clog2(words_per_row(cheapest(DEPTH, WIDTH, 1'b1), WIDTH)) : 0;
`ifdef PMD_MACRO_READ_X
  // macro models drive x outside the cycle after a read
  localparam bit SINGLE_READ_X = SINGLE_MACRO;
  localparam bit DUAL_READ_X = DUAL_MACRO;
`else
  localparam bit SINGLE_READ_X = 1'b0;
  localparam bit DUAL_READ_X = 1'b0;
`endif

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata2;
  logic              we2;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata2;
  logic [ WIDTH-1:0] single_ref  [DEPTH];
  logic [ WIDTH-1:0] dual_ref    [DEPTH];
  logic [ WIDTH-1:0] single_want;
  logic [ WIDTH-1:0] dual_want;
  logic              single_read;
  logic              dual_read;
  int                idle_checks;

  pmd_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_single (
      .clk_i  (clk),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  pmd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dual (
      .clk_i  (clk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata2),
      .we_i   (we2),
      .waddr_i(waddr),
      .wdata_i(wdata2)
  );

  // KIND BUILT
  // The macro that each wrapper built, as an index of the reference table, or -1 for flops.
  function automatic int reference_kind(bit use_macro, int unsigned depth, int unsigned width,
                                        bit two_port);
    if (!use_macro) begin
      return -1;
    end
    for (int kind = 0; kind < KINDS; kind++) begin
      if (MACROS[kind].depth == depth && MACROS[kind].width == width &&
          MACROS[kind].two_port == two_port) begin
        return kind;
      end
    end
    return -2;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word[bit_index+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  initial begin
    #0;
    single_kind = reference_kind(u_single.USE_MACRO, u_single.macro_depth(u_single.KIND),
                                 u_single.macro_width(u_single.KIND),
                                 u_single.KIND >= u_single.TWO_PORT_FIRST);
    dual_kind = reference_kind(u_dual.USE_MACRO, u_dual.macro_depth(u_dual.KIND),
                               u_dual.macro_width(u_dual.KIND), 1'b1);
  end

  initial begin
    errors = 0;
    reads = 0;
    idle_checks = 0;
    done = 1'b0;
    single_read = 1'b0;
    dual_read = 1'b0;
    en = 1'b0;
    we = 1'b0;
    re = 1'b0;
    we2 = 1'b0;
    addr = '0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    wdata2 = '0;
    void'($urandom(SEED));

    // fill every word through both write ports
    for (int unsigned i = 0; i < DEPTH; i++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(i);
      wdata = random_word();
      single_ref[i] = wdata;
      we2 = 1'b1;
      waddr = ADDR_W'(i);
      wdata2 = random_word();
      dual_ref[i] = wdata2;
    end

    // random traffic; read data counts only in the cycle after its read
    for (int unsigned n = 0; n < ACCESSES; n++) begin
      @(negedge clk);
      if (single_read && rdata !== single_want) begin
        errors++;
        $display("pmd_ram_1p %0dx%0d: got %h want %h", DEPTH, WIDTH, rdata, single_want);
      end
      if (dual_read && rdata2 !== dual_want) begin
        errors++;
        $display("pmd_ram_1r1w %0dx%0d: got %h want %h", DEPTH, WIDTH, rdata2, dual_want);
      end

      // the x of an idle macro must reach the wrapper output
      if (SINGLE_READ_X && !single_read) begin
        idle_checks++;
        if (rdata !== 'x) begin
          errors++;
          $display("pmd_ram_1p %0dx%0d: %h without a read", DEPTH, WIDTH, rdata);
        end
      end
      if (DUAL_READ_X && !dual_read) begin
        idle_checks++;
        if (rdata2 !== 'x) begin
          errors++;
          $display("pmd_ram_1r1w %0dx%0d: %h without a read", DEPTH, WIDTH, rdata2);
        end
      end

      en = ($urandom % 4) != 0;
      we = ($urandom % 3) == 0;
      addr = ADDR_W'($urandom % DEPTH);
      wdata = random_word();
      single_read = en && !we;
      if (en && we) begin
        single_ref[addr] = wdata;
      end else if (en) begin
        single_want = single_ref[addr];
        reads++;
      end
      re = ($urandom % 3) != 0;
      raddr = ADDR_W'($urandom % DEPTH);
      we2 = ($urandom % 2) == 0;
      waddr = ADDR_W'($urandom % DEPTH);
      wdata2 = random_word();
      if (re && we2 && (raddr >> LINE_SHIFT) == (waddr >> LINE_SHIFT)) begin
        we2 = 1'b0;
      end
      dual_read = re;
      if (re) begin
        dual_want = dual_ref[raddr];
        reads++;
      end
      if (we2) begin
        dual_ref[waddr] = wdata2;
      end
    end
    @(negedge clk);
    en  = 1'b0;
    re  = 1'b0;
    we2 = 1'b0;
    if ((SINGLE_READ_X || DUAL_READ_X) && idle_checks == 0) begin
      errors++;
      $display("%0dx%0d: no cycle without a read was checked", DEPTH, WIDTH);
    end
    done = 1'b1;
  end

endmodule

module tb_ram_wrappers;

  import ram_reference_pkg::*;

  localparam int unsigned MIN_READS = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic              clk = 1'b0;
  int                errors     [SHAPES];
  int                reads      [SHAPES];
  int                single_kind[SHAPES];
  int                dual_kind  [SHAPES];
  logic [SHAPES-1:0] done;

  always #1 clk = ~clk;

  for (genvar i = 0; i < SHAPES; i++) begin : g_shape
    ram_wrapper_check #(
        .DEPTH(SHAPE[i].depth),
        .WIDTH(SHAPE[i].width),
        .SEED (i + 1)
    ) u_check (
        .clk        (clk),
        .errors     (errors[i]),
        .reads      (reads[i]),
        .single_kind(single_kind[i]),
        .dual_kind  (dual_kind[i]),
        .done       (done[i])
    );
  end

  function automatic string kind_name(int kind);
    return (kind == -1) ? "flops" : (kind < 0) ? "a macro not in the reference" : MACROS[kind].name;
  endfunction

  initial begin
    int unsigned cycles;
    bit          built[KINDS];
    cycles = 0;
    while (done !== '1 && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    if (done !== '1) begin
      $error("watchdog: checks did not finish");
    end
    for (int unsigned i = 0; i < SHAPES; i++) begin
      $display("%0dx%0d: one port %s, two ports %s, %0d reads", SHAPE[i].depth, SHAPE[i].width,
               kind_name(single_kind[i]), kind_name(dual_kind[i]), reads[i]);
      if (errors[i] != 0 || reads[i] < MIN_READS) begin
        $error("case %0d: %0d errors in %0d reads", i, errors[i], reads[i]);
      end
      if (single_kind[i] < -1 || dual_kind[i] < -1) begin
        $error("case %0d: a macro that the reference does not know", i);
      end
      if (single_kind[i] >= 0) begin
        built[single_kind[i]] = 1'b1;
      end
      if (dual_kind[i] >= 0) begin
        built[dual_kind[i]] = 1'b1;
      end
    end

    // with macros, every kind of the catalogue must have been built and checked
`ifdef PMD_MACROS
    for (int kind = 0; kind < KINDS; kind++) begin
      if (!built[kind]) begin
        $error("%s was not built", MACROS[kind].name);
      end
    end
`endif
    $display("RAM wrapper checks finished: %p errors", errors);
    $finish;
  end

endmodule
