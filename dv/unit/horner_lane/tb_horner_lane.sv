// Distributor and Horner array with behavioural coefficient banks and group map.
`include "tb_ports.svh"

module tb_horner_lane
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // build, read by the test
    output logic [ 7:0] cfg_bins_o,
    output logic [ 7:0] cfg_materials_o,
    output logic [ 7:0] cfg_max_degree_o,
    output logic [ 7:0] cfg_lanes_o,
    output logic [15:0] cfg_groups_o,
    output logic [15:0] cfg_pixels_max_o,

    // behavioural memory writes
    input logic                             coef_write_i,
    input logic [clog2_min1(CFG.LANES)-1:0] coef_write_bank_i,
    input logic [ bank_addr_width(CFG)-1:0] coef_write_addr_i,
    input logic [               COEF_W-1:0] coef_write_data_i,
    input logic                             map_write_i,
    input logic                             map_write_copy_i,
    input logic [     pixel_width(CFG)-1:0] map_write_index_i,
    input logic [     group_width(CFG)-1:0] map_write_group_i,

    // epoch records
    input logic [1:0][DEGREE_W-1:0] degree_i,
    input logic [1:0][     X_W-1:0] x_max_i,
    input logic [1:0]               map_copy_i,

    // pixels in
    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    `PMD_TB_TAG_INPUTS(in),
    input  logic [    CFG.BINS*X_W-1:0] in_x_i,

    // results
    input  logic                           credit_return_i,
    output logic                           result_valid_o,
    `PMD_TB_TAG_OUTPUTS(result),
    output logic [CFG.MATERIALS*ACC_W-1:0] result_acc_o
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  // NETS
  line_pixel_t                       in_pixel;
  pmd_params_t    [        1:0]      params;
  pmd_select_t    [        1:0]      select;
  logic                              map_req_valid;
  logic           [  PIX_W-1:0]      map_req_index;
  logic                              map_req_copy;
  logic           [GROUP_W-1:0]      map_rsp_group;
  logic           [  LANES-1:0]      lane_ready;
  logic           [  LANES-1:0]      issue;
  logic           [  LANES-1:0]      issue_set;
  lane_operand_t  [  LANES-1:0][1:0] operand;
  logic           [ LANE_W-1:0]      phase;
  coef_request_t  [  LANES-1:0]      coef_request;
  coef_response_t [  LANES-1:0]      coef_response;
  result_t                           result;

  assign cfg_bins_o = 8'(BINS);
  assign cfg_materials_o = 8'(MATERIALS);
  assign cfg_max_degree_o = 8'(CFG.MAX_DEGREE);
  assign cfg_lanes_o = 8'(LANES);
  assign cfg_groups_o = 16'(CFG.GROUPS);
  assign cfg_pixels_max_o = 16'(CFG.PIXELS_MAX);

  always_comb begin
    in_pixel = '0;
    `PMD_TB_TAG_IN(in_pixel.tag, in)
    in_pixel.x = in_x_i;
  end

  always_comb begin
    params = '0;
    select = '0;
    for (int unsigned epoch = 0; epoch < 2; epoch++) begin
      params[epoch].degree = degree_i[epoch];
      params[epoch].x_max  = x_max_i[epoch];
      select[epoch].map    = map_copy_i[epoch];
    end
  end

  // UNITS
  pmd_distrib #(
      .CFG           (CFG),
      .line_pixel_t  (line_pixel_t),
      .lane_operand_t(lane_operand_t)
  ) u_distrib (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready_o),
      .in_data_i      (in_pixel),
      .params_i       (params),
      .select_i       (select),
      .map_req_valid_o(map_req_valid),
      .map_req_index_o(map_req_index),
      .map_req_copy_o (map_req_copy),
      .map_rsp_group_i(map_rsp_group),
      .lane_ready_i   (lane_ready),
      .issue_o        (issue),
      .issue_set_o    (issue_set),
      .operand_o      (operand),
      .credit_return_i(credit_return_i)
  );

  pmd_horner_array #(
      .CFG            (CFG),
      .lane_operand_t (lane_operand_t),
      .result_t       (result_t),
      .coef_request_t (coef_request_t),
      .coef_response_t(coef_response_t)
  ) u_horner_array (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (issue),
      .issue_set_i   (issue_set),
      .operand_i     (operand),
      .lane_ready_o  (lane_ready),
      .phase_o       (phase),
      .coef_req_o    (coef_request),
      .coef_rsp_i    (coef_response),
      .result_valid_o(result_valid_o),
      .result_o      (result)
  );

  // BEHAVIOURAL GROUP MAP
  logic [GROUP_W-1:0] map_memory  [2][CFG.PIXELS_MAX];
  logic [GROUP_W-1:0] map_stage_q;
  logic [GROUP_W-1:0] map_rsp_q;

  always_ff @(posedge clk_i) begin
    if (map_write_i) begin
      map_memory[map_write_copy_i][map_write_index_i] <= map_write_group_i;
    end
    map_stage_q <= map_req_valid ? map_memory[map_req_copy][map_req_index] : 'x;
    map_rsp_q   <= map_stage_q;
  end

  assign map_rsp_group = map_rsp_q;

  // BEHAVIOURAL COEFFICIENT BANKS
  // Lane l reaches bank (l + phase) mod LANES and sees the word COEF_LATENCY cycles later.
  logic           [COEF_W-1:0] bank_memory[       LANES] [1 << BANK_ADDR_W];
  coef_response_t [ LANES-1:0] response_q [COEF_LATENCY];

  always_ff @(posedge clk_i) begin
    if (coef_write_i) begin
      bank_memory[coef_write_bank_i][coef_write_addr_i] <= coef_write_data_i;
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      response_q[0][lane] <= coef_request[lane].valid
          ? bank_memory[LANE_W'(lane + phase)][coef_request[lane].addr] : 'x;
    end
    for (int unsigned stage = 1; stage < COEF_LATENCY; stage++) begin
      response_q[stage] <= response_q[stage-1];
    end
  end

  assign coef_response = response_q[COEF_LATENCY-1];

  // RESULT FIELDS
  `PMD_TB_TAG_OUT(result, result.tag)
  assign result_acc_o = result.acc;

endmodule
