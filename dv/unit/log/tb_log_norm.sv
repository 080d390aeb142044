// Log and normalization stage followed by the bad-pixel replacer, with flat ports for cocotb.
`include "tb_ports.svh"

module tb_log_norm
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // corrected pixels, or the sums of a block
    input  logic                                            in_valid_i,
    output logic                                            in_ready_o,
    `PMD_TB_TAG_INPUTS(in),
    input  logic                                            in_bad_i,
    input  logic [          FLUX_W-1:0]                     in_flux_i,
    input  logic [        CFG.BINS-1:0]                     in_starved_i,
    input  logic [        CFG.BINS-1:0][WINDOW_COUNT_W-1:0] in_count_i,
    input  logic                                            in_binned_i,
    input  logic [        MEMBER_W-1:0]                     in_members_i,
    input  logic                                            in_reference_i,
    input  logic                                            in_drift_clear_i,

    // window differences of a pixel with charge sharing in effect
    input  logic                                    in_correct_i,
    input  logic [        CFG.BINS-1:0][DIFF_W-1:0] in_edge_diff_i,
    input  logic [        CFG.BINS-1:0][DIFF_W-1:0] in_corner_diff_i,

    // line integrals between the two stages
    output logic                         line_valid_o,
    output logic                         line_ready_o,
    output logic [CFG.BINS-1:0][X_W-1:0] line_x_o,

    // cleaned pixels
    output logic                                 out_valid_o,
    input  logic                                 out_ready_i,
    `PMD_TB_TAG_OUTPUTS(out),
    output logic [        CFG.BINS-1:0][X_W-1:0] out_x_o,

    // drift state, bin b at [W*b+W-1:W*b]
    output logic [   CFG.BINS*DRIFT_VALUE_W-1:0] drift_offset_o,
    output logic [CFG.BINS*DRIFT_ESTIMATE_W-1:0] drift_estimate_o,

    // epoch records and table writes
    input logic [                      1:0][FLUX_W-1:0] flux_ref_i,
    input logic [                      1:0]             select_air_i,
    input logic [                      1:0][MODE_W-1:0]        modes_i,
    input logic [                      1:0][DRIFT_SHIFT_W-1:0] drift_shift_i,
    input logic [1:0][CFG.BINS-1:0][GAIN_W-1:0]         edge_gain_i,
    input logic [1:0][CFG.BINS-1:0][GAIN_W-1:0]         corner_gain_i,
    `PMD_TB_TABLE_WRITE_INPUTS
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  // INPUT PACKING
  window_pixel_t       window_pixel;
  pmd_params_t   [1:0] params;
  gain_set_t     [1:0] gains;
  pmd_select_t   [1:0] select;
  table_write_t        table_write;

  always_comb begin
    window_pixel = '0;
    `PMD_TB_TAG_IN(window_pixel.tag, in)
    window_pixel.tag.bad     = in_bad_i;
    window_pixel.flux        = in_flux_i;
    window_pixel.correct     = in_correct_i;
    window_pixel.binned      = in_binned_i;
    window_pixel.members     = in_members_i;
    window_pixel.air_reference   = in_reference_i;
    window_pixel.drift_clear = in_drift_clear_i;
    window_pixel.starved     = in_starved_i;
    window_pixel.count       = in_count_i;
    window_pixel.edge_diff   = in_edge_diff_i;
    window_pixel.corner_diff = in_corner_diff_i;
  end

  always_comb begin
    params = '0;
    gains  = '0;
    select = '0;
    for (int unsigned e = 0; e < 2; e++) begin
      params[e].flux_ref    = flux_ref_i[e];
      params[e].modes       = modes_i[e];
      params[e].drift_shift = drift_shift_i[e];
      select[e].air         = select_air_i[e];
      gains[e].edge_gain    = edge_gain_i[e];
      gains[e].corner_gain  = corner_gain_i[e];
    end
  end

  `PMD_TB_TABLE_WRITE(table_write)

  // STAGES
  line_pixel_t                                       line_pixel;
  line_pixel_t                                       clean_pixel;
  logic                                              line_valid;
  logic                                              line_ready;
  logic        [CFG.BINS-1:0][   DRIFT_VALUE_W-1:0] drift_offset;
  logic        [CFG.BINS-1:0][DRIFT_ESTIMATE_W-1:0] drift_estimate;

  pmd_log_norm #(
      .CFG           (CFG),
      .window_pixel_t(window_pixel_t),
      .line_pixel_t  (line_pixel_t),
      .gain_set_t    (gain_set_t),
      .table_write_t (table_write_t)
  ) u_log_norm (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_valid_i         (in_valid_i),
      .in_ready_o         (in_ready_o),
      .in_data_i          (window_pixel),
      .out_valid_o        (line_valid),
      .out_ready_i        (line_ready),
      .out_data_o         (line_pixel),
      .params_i           (params),
      .gains_i            (gains),
      .select_i           (select),
      .table_write_valid_i(table_write_valid_i),
      .table_write_i      (table_write),
      .drift_offset_o     (drift_offset),
      .drift_estimate_o   (drift_estimate)
  );

  pmd_badpix #(
      .CFG         (CFG),
      .line_pixel_t(line_pixel_t)
  ) u_badpix (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (line_valid),
      .in_ready_o (line_ready),
      .in_data_i  (line_pixel),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (clean_pixel)
  );

  // OUTPUT UNPACKING
  assign line_valid_o = line_valid;
  assign line_ready_o = line_ready;
  assign line_x_o     = line_pixel.x;
  `PMD_TB_TAG_OUT(out, clean_pixel.tag)
  assign out_x_o          = clean_pixel.x;
  assign drift_offset_o   = drift_offset;
  assign drift_estimate_o = drift_estimate;

endmodule
