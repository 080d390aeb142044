// Horner lanes on a rotating bank phase, with one result writer a cycle.
module pmd_horner_array
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG             = PMD_CFG_DEFAULT,
    parameter type      lane_operand_t  = logic,
    parameter type      result_t        = logic,
    parameter type      coef_request_t  = logic,
    parameter type      coef_response_t = logic
) (
    input logic clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // pixel start
    input  logic          [CFG.LANES-1:0]      issue_i,
    input  logic          [CFG.LANES-1:0]      issue_set_i,
    input  lane_operand_t [CFG.LANES-1:0][1:0] operand_i,
    output logic          [CFG.LANES-1:0]      lane_ready_o,

    // coefficient fetch
    output logic           [clog2_min1(CFG.LANES)-1:0] phase_o,
    output coef_request_t  [            CFG.LANES-1:0] coef_req_o,
    input  coef_response_t [            CFG.LANES-1:0] coef_rsp_i,

    // results
    output logic    result_valid_o,
    output result_t result_o
);

  // SIZES
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned RESULT_W = $bits(result_t);

  logic    [ LANES-1:0] lane_result_valid;
  result_t [ LANES-1:0] lane_result;
  logic    [RESULT_W-1:0] merged_result;

  // BANK PHASE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_o <= '0;
    end else begin
      phase_o <= phase_o + 1'b1;
    end
  end

  // LANES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    pmd_horner_lane #(
        .CFG            (CFG),
        .LANE           (lane),
        .lane_operand_t (lane_operand_t),
        .result_t       (result_t),
        .coef_request_t (coef_request_t),
        .coef_response_t(coef_response_t)
    ) u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .phase_i       (phase_o),
        .issue_i       (issue_i[lane]),
        .issue_set_i   (issue_set_i[lane]),
        .operand_i     (operand_i[lane]),
        .ready_o       (lane_ready_o[lane]),
        .coef_req_o    (coef_req_o[lane]),
        .coef_rsp_i    (coef_rsp_i[lane]),
        .result_valid_o(lane_result_valid[lane]),
        .result_o      (lane_result[lane])
    );
  end

  // RESULT MERGE
  // Each lane writes on its own phase, so an OR of the gated lane results is a full multiplexer.
  always_comb begin
    merged_result = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      merged_result = merged_result | (lane_result[lane] & {RESULT_W{lane_result_valid[lane]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
    end else begin
      result_valid_o <= |lane_result_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    result_o <= result_t'(merged_result);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  lane_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_ready_o));

  issue_on_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_i & ~lane_ready_o) == '0);

  one_result_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_result_valid));

`endif

endmodule
