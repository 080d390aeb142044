// Runs the rotator proof harness in simulation over every phase with random payloads.
module tb_rotator_check;
  import pmd_pkg::*;

  localparam pmd_cfg_t CFG = PMD_CFG_DEFAULT;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = clog2_min1(CFG.LANES);
  localparam int unsigned DATA_W = 6;
  localparam int unsigned CYCLES = 4000;

  logic                          clk;
  logic                          rst_n;
  logic [LANE_W-1:0]             phase;
  logic [ LANES-1:0][DATA_W-1:0] data;

  pmd_rotator_check #(
      .CFG(CFG)
  ) u_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .phase_i(phase),
      .data_i (data)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // STIMULUS
  // The phase steps through every value in turn, as the array drives it.
  initial begin
    rst_n = 1'b0;
    phase = '0;
    data  = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      phase = phase + 1'b1;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        data[lane] = DATA_W'($urandom);
      end
    end
    $display("rotator checks ran for %0d cycles at LANES %0d", CYCLES, LANES);
    $finish;
  end

endmodule
