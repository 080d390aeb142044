// Butterfly that rotates lane payloads onto the coefficient banks by the current phase.
module pmd_rotator #(
    parameter pmd_pkg::pmd_cfg_t CFG = pmd_pkg::PMD_CFG_DEFAULT,
    parameter type data_t = logic,
    parameter bit INVERSE = 1'b0,  // 0: lane to bank, 1: bank to lane
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned LANE_W = pmd_pkg::clog2_min1(CFG.LANES)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic  [LANE_W-1:0] phase_i,
    input  data_t [ LANES-1:0] data_i,
    output data_t [ LANES-1:0] data_o
);

  localparam int unsigned STAGES = $clog2(LANES);

  // EXCHANGE SELECTS
  // The network is the one of the SRAM scheduling chapter, Teaching network.
  // Row r at distance d exchanges with r ^ d when bit log2(d) of (phase + r mod d) is set.
  // Both rows of a pair see the same select, so every stage is a set of 2x2 switches.
  function automatic logic exchange(logic [LANE_W-1:0] phase, int unsigned stage,
                                    logic [LANE_W-1:0] row);
    logic [LANE_W-1:0] low_mask;
    logic [  LANE_W:0] sum;
    low_mask = (LANE_W'(1) << stage) - 1'b1;
    sum = {1'b0, phase} + {1'b0, row & low_mask};
    return sum[stage];
  endfunction

  logic [STAGES-1:0][LANES-1:0] swap;

  always_comb begin
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      for (int unsigned row = 0; row < LANES; row++) begin
        swap[stage][row] = exchange(phase_i, stage, LANE_W'(row));
      end
    end
  end

  // NETWORK
  // The bank-to-lane direction takes distances 1, 2, 4 and so on. The lane-to-bank direction
  // runs the same switches from the widest distance down, which makes it the exact inverse.
  data_t [STAGES:0][LANES-1:0] level;

  assign level[0] = data_i;

  for (genvar step = 0; step < STAGES; step++) begin : g_step
    localparam int unsigned STAGE = INVERSE ? step : STAGES - 1 - step;
    localparam int unsigned DISTANCE = 1 << STAGE;

    for (genvar row = 0; row < LANES; row++) begin : g_row
      assign level[step+1][row] = swap[STAGE][row] ? level[step][row^DISTANCE] : level[step][row];
    end
  end

  assign data_o = level[STAGES];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LANES >= 2 && (LANES & (LANES - 1)) == 0)
    else $fatal(1, "LANES must be a power of two");
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    if (INVERSE) begin : g_bank_to_lane
      a_rotation :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        data_o[lane] === data_i[LANE_W'(lane)+phase_i]);
    end else begin : g_lane_to_bank
      a_rotation :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        data_o[LANE_W'(lane)+phase_i] === data_i[lane]);
    end
  end
`endif

endmodule
