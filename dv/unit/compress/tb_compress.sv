// Compressor testbench wrapper that also shows the build's material count.
module tb_compress
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT,
    localparam int unsigned OUT_DATA_W = out_data_width(CFG),
    localparam int unsigned PIX_W = pixel_width(CFG)
) (
    input logic clk_i,
    input logic rst_ni,

    // plain beats
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [OUT_DATA_W-1:0] in_data_i,
    input  logic                  in_last_i,
    input  logic                  in_row_end_i,
    input  logic                  in_epoch_i,
    input  logic [           1:0] compress_i,

    // output stream
    output logic [OUT_DATA_W-1:0] m_axis_tdata_o,
    output logic                  m_axis_tlast_o,
    output logic                  m_axis_tvalid_o,
    input  logic                  m_axis_tready_i,

    // counts and status
    output logic [        PIX_W:0] pixels_sent_o,
    output logic [     VIEW_W-1:0] compress_view_o,
    output logic [VIEW_BITS_W-1:0] compress_length_o,

    // build
    output logic [7:0] materials_o
);

  pmd_compress #(
      .CFG(CFG)
  ) u_compress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (in_valid_i),
      .in_ready_o       (in_ready_o),
      .in_data_i        (in_data_i),
      .in_last_i        (in_last_i),
      .in_row_end_i     (in_row_end_i),
      .in_epoch_i       (in_epoch_i),
      .compress_i       (compress_i),
      .m_axis_tdata_o   (m_axis_tdata_o),
      .m_axis_tlast_o   (m_axis_tlast_o),
      .m_axis_tvalid_o  (m_axis_tvalid_o),
      .m_axis_tready_i  (m_axis_tready_i),
      .pixels_sent_o    (pixels_sent_o),
      .compress_view_o  (compress_view_o),
      .compress_length_o(compress_length_o)
  );

  assign materials_o = 8'(CFG.MATERIALS);

endmodule
