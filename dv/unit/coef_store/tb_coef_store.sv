// Testbench wrapper that gives the coefficient store flat ports for cocotb.
module tb_coef_store
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic [clog2_min1(CFG.LANES)-1:0]                           phase_i,
    input  logic [            CFG.LANES-1:0]                           req_valid_i,
    input  logic [            CFG.LANES-1:0][bank_addr_width(CFG)-1:0] req_addr_i,
    output logic [            CFG.LANES-1:0][              COEF_W-1:0] rsp_o,
    input  logic                                                       map_req_valid_i,
    input  logic [     pixel_width(CFG)-1:0]                           map_req_index_i,
    input  logic                                                       map_req_copy_i,
    output logic [     group_width(CFG)-1:0]                           map_rsp_group_o,
    input  logic                                                       table_write_valid_i,
    input  logic [                      2:0]                           table_write_id_i,
    input  logic                                                       table_write_copy_i,
    input  logic [table_addr_width(CFG)-1:0]                           table_write_addr_i,
    input  logic [table_data_width(CFG)-1:0]                           table_write_data_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  coef_request_t  [LANES-1:0] request;
  coef_response_t [LANES-1:0] response;
  table_write_t               table_write;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      request[lane].valid = req_valid_i[lane];
      request[lane].addr  = req_addr_i[lane];
      rsp_o[lane]         = response[lane];
    end
  end

  assign table_write.table_id = pmd_table_e'(table_write_id_i);
  assign table_write.copy = table_write_copy_i;
  assign table_write.addr = table_write_addr_i;
  assign table_write.data = table_write_data_i;

  pmd_coef_store #(
      .CFG            (CFG),
      .coef_request_t (coef_request_t),
      .coef_response_t(coef_response_t),
      .table_write_t  (table_write_t)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .phase_i            (phase_i),
      .req_i              (request),
      .rsp_o              (response),
      .map_req_valid_i    (map_req_valid_i),
      .map_req_index_i    (map_req_index_i),
      .map_req_copy_i     (map_req_copy_i),
      .map_rsp_group_o    (map_rsp_group_o),
      .table_write_valid_i(table_write_valid_i),
      .table_write_i      (table_write)
  );

endmodule
