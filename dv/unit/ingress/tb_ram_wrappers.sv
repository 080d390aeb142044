// Self-checking testbench of the RAM wrappers against a reference array, with and without macros.
module ram_wrapper_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned SEED  = 1
) (
    input  logic clk,
    output int   errors,
    output int   reads,
    output logic done
);

  localparam int unsigned ADDR_W = pmd_pkg::clog2_min1(DEPTH);
  localparam int unsigned ACCESSES = 4000;
`ifdef PMD_MACRO_READ_X
  // macros from 4,097 bits, whose models drive x outside the cycle after a read
  localparam bit READ_X = DEPTH * WIDTH > 4096;
`else
  localparam bit READ_X = 1'b0;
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

  function automatic logic [WIDTH-1:0] random_word();
    return WIDTH'({$urandom, $urandom, $urandom, $urandom});
  endfunction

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
      if (READ_X && !single_read) begin
        idle_checks++;
        if (rdata !== 'x) begin
          errors++;
          $display("pmd_ram_1p %0dx%0d: %h without a read", DEPTH, WIDTH, rdata);
        end
      end
      if (READ_X && !dual_read) begin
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
      // a read and a write of one cycle must fall in different macro lines of up to four words
      if (re && we2 && (raddr >> 2) == (waddr >> 2)) begin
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
    if (READ_X && idle_checks == 0) begin
      errors++;
      $display("%0dx%0d: no cycle without a read was checked", DEPTH, WIDTH);
    end
    done = 1'b1;
  end

endmodule

module tb_ram_wrappers;

  localparam int unsigned CASES = 9;
  localparam int unsigned MIN_READS = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic             clk = 1'b0;
  int               errors     [CASES];
  int               reads      [CASES];
  logic [CASES-1:0] done;

  always #1 clk = ~clk;

  // sizes of the block's memories at several builds, plus odd shapes
  ram_wrapper_check #(4096, 64, 1) u_air (
      clk,
      errors[0],
      reads[0],
      done[0]
  );
  ram_wrapper_check #(4096, 96, 2) u_air_bins6 (
      clk,
      errors[1],
      reads[1],
      done[1]
  );
  ram_wrapper_check #(4096, 32, 3) u_air_bins2 (
      clk,
      errors[2],
      reads[2],
      done[2]
  );
  ram_wrapper_check #(512, 48, 4) u_map (
      clk,
      errors[3],
      reads[3],
      done[3]
  );
  ram_wrapper_check #(256, 64, 5) u_bad_large (
      clk,
      errors[4],
      reads[4],
      done[4]
  );
  ram_wrapper_check #(896, 24, 6) u_coef (
      clk,
      errors[5],
      reads[5],
      done[5]
  );
  ram_wrapper_check #(300, 50, 7) u_odd (
      clk,
      errors[6],
      reads[6],
      done[6]
  );
  ram_wrapper_check #(64, 64, 8) u_small (
      clk,
      errors[7],
      reads[7],
      done[7]
  );
  ram_wrapper_check #(16384, 16, 9) u_deep (
      clk,
      errors[8],
      reads[8],
      done[8]
  );

  initial begin
    int unsigned cycles;
    cycles = 0;
    while (done !== '1 && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    if (done !== '1) begin
      $error("watchdog: checks did not finish");
    end
    for (int unsigned i = 0; i < CASES; i++) begin
      if (errors[i] != 0 || reads[i] < MIN_READS) begin
        $error("case %0d: %0d errors in %0d reads", i, errors[i], reads[i]);
      end
    end
    $display("RAM wrapper checks finished: %p errors", errors);
    $finish;
  end

endmodule
