// Ingress unit testbench wrapper with the top level's payload types.
`include "tb_ports.svh"

module tb_ingress
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic [CFG.BINS*COUNT_W-1:0] s_axis_tdata,
    input  logic                        s_axis_tuser,
    input  logic                        s_axis_tvalid,
    output logic                        s_axis_tready,

    input  logic                       admit_i,
    input  logic [ pixel_width(CFG):0] pixels_per_view_i,
    input  logic [ pixel_width(CFG):0] row_pixels_i,
    input  logic [      TIMEOUT_W-1:0] close_timeout_i,
    input  logic                       header_epoch_i,
    input  logic                       header_new_calibration_i,
    input  logic                       header_drift_clear_i,
    input  logic [DRIFT_COLUMNS_W-1:0] header_drift_left_i,
    input  logic [DRIFT_COLUMNS_W-1:0] header_drift_right_i,
    input  logic                       hold_header_i,
    output logic                       header_accept_o,
    output logic                       view_active_o,

    output logic                        pix_valid_o,
    input  logic                        pix_ready_i,
    `PMD_TB_TAG_OUTPUTS(pix),
    output logic [          FLUX_W-1:0] pix_flux_o,
    output logic [CFG.BINS*COUNT_W-1:0] pix_count_o,
    output logic                        pix_reference_o,
    output logic                        pix_drift_clear_o,

    output logic                 rec_valid_o,
    input  logic                 rec_ready_i,
    output logic [   VIEW_W-1:0] rec_view_o,
    output logic [         15:0] rec_received_o,
    output logic [SUMMARY_W-1:0] rec_summary_o,

    output logic ev_view_o,
    output logic ev_orphan_o,
    output logic ev_cut_o,
    output logic ev_gap_o,
    output logic ev_truncated_o,
    output logic ev_overlong_o,
    output logic ev_flux_fault_o
);

  `include "pmd_payload.svh"

  raw_pixel_t   pixel;
  view_record_t record;

  pmd_ingress #(
      .CFG          (CFG),
      .raw_pixel_t  (raw_pixel_t),
      .view_record_t(view_record_t)
  ) u_ingress (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .s_axis_tdata_i          (s_axis_tdata),
      .s_axis_tuser_i          (s_axis_tuser),
      .s_axis_tvalid_i         (s_axis_tvalid),
      .s_axis_tready_o         (s_axis_tready),
      .admit_i                 (admit_i),
      .pixels_per_view_i       (pixels_per_view_i),
      .row_pixels_i            (row_pixels_i),
      .close_timeout_i         (close_timeout_i),
      .header_epoch_i          (header_epoch_i),
      .header_new_calibration_i(header_new_calibration_i),
      .header_row_modes_i      (1'b0),
      .header_drift_clear_i    (header_drift_clear_i),
      .header_drift_left_i     (header_drift_left_i),
      .header_drift_right_i    (header_drift_right_i),
      .hold_header_i           (hold_header_i),
      .header_accept_o         (header_accept_o),
      .view_active_o           (view_active_o),
      .pix_valid_o             (pix_valid_o),
      .pix_ready_i             (pix_ready_i),
      .pix_data_o              (pixel),
      .rec_valid_o             (rec_valid_o),
      .rec_ready_i             (rec_ready_i),
      .rec_data_o              (record),
      .ev_view_o               (ev_view_o),
      .ev_orphan_o             (ev_orphan_o),
      .ev_cut_o                (ev_cut_o),
      .ev_gap_o                (ev_gap_o),
      .ev_truncated_o          (ev_truncated_o),
      .ev_overlong_o           (ev_overlong_o),
      .ev_flux_fault_o         (ev_flux_fault_o),
      .ev_row_wide_o           ()
  );

  `PMD_TB_TAG_OUT(pix, pixel.tag)
  assign pix_flux_o        = pixel.flux;
  assign pix_count_o       = pixel.count;
  assign pix_reference_o   = pixel.air_reference;
  assign pix_drift_clear_o = pixel.drift_clear;

  assign rec_view_o     = record.view;
  assign rec_received_o = record.received;
  assign rec_summary_o  = record.summary;

endmodule
