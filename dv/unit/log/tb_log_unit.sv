// Log unit with a 32-bit tag for the cocotb test.
module tb_log_unit
  import pmd_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                advance_i,
    input  logic                in_valid_i,
    input  logic [  FLUX_W-1:0] in_value_i,
    input  logic [        31:0] in_tag_i,
    input  logic [MEMBER_W-1:0] in_members_i,
    output logic                next_valid_o,
    output logic [        31:0] next_tag_o,
    output logic                out_valid_o,
    output logic [   LOG_W-1:0] out_value_o,
    output logic [        31:0] out_tag_o
);

  pmd_log_unit #(
      .tag_t(logic [31:0])
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .advance_i   (advance_i),
      .in_valid_i  (in_valid_i),
      .in_value_i  (in_value_i),
      .in_tag_i    (in_tag_i),
      .in_members_i(in_members_i),
      .next_valid_o(next_valid_o),
      .next_tag_o  (next_tag_o),
      .out_valid_o (out_valid_o),
      .out_value_o (out_value_o),
      .out_tag_o   (out_tag_o)
  );

endmodule
