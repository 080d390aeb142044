// Testbench wrapper of the neighbour and binning units in series, with flat ports for cocotb.
module tb_neighbour
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // build sizes, read by the test at reset
    output logic [31:0] row_max_o,
    output logic [31:0] pixels_max_o,
    output logic [31:0] lanes_o,

    // corrected pixels
    input  logic                                    in_valid_i,
    output logic                                    in_ready_o,
    input  logic [  seq_width(CFG)-1:0]             in_seq_i,
    input  logic [pixel_width(CFG)-1:0]             in_index_i,
    input  logic                                    in_row_end_i,
    input  logic                                    in_view_first_i,
    input  logic                                    in_view_last_i,
    input  logic                                    in_epoch_i,
    input  logic                                    in_wide_i,
    input  logic                                    in_bad_i,
    input  logic [          FLAG_W-1:0]             in_flags_i,
    input  logic [          FLUX_W-1:0]             in_flux_i,
    input  logic [column_width(CFG):0]              in_row_pixels_i,
    input  logic [        CFG.BINS-1:0]             in_starved_i,
    input  logic [        CFG.BINS-1:0][CORR_W-1:0] in_count_i,

    // window pixels and blocks
    output logic                                    out_valid_o,
    input  logic                                    out_ready_i,
    output logic [  seq_width(CFG)-1:0]             out_seq_o,
    output logic [pixel_width(CFG)-1:0]             out_index_o,
    output logic                                    out_row_end_o,
    output logic                                    out_view_first_o,
    output logic                                    out_view_last_o,
    output logic                                    out_epoch_o,
    output logic                                    out_wide_o,
    output logic                                    out_bad_o,
    output logic [          FLAG_W-1:0]             out_flags_o,
    output logic [          FLUX_W-1:0]             out_flux_o,
    output logic [column_width(CFG):0]              out_row_pixels_o,
    output logic                                    out_binned_o,
    output logic                                    out_correct_o,
    output logic [        MEMBER_W-1:0]             out_members_o,
    output logic [        CFG.BINS-1:0]             out_starved_o,
    output logic [        CFG.BINS-1:0][ WINDOW_COUNT_W-1:0] out_count_o,
    output logic [        CFG.BINS-1:0][DIFF_W-1:0] out_edge_diff_o,
    output logic [        CFG.BINS-1:0][DIFF_W-1:0] out_corner_diff_o,

    // in-flight change of each block
    output logic                                    merge_valid_o,
    output logic                                    merge_epoch_o,
    output logic signed [FLIGHT_DELTA_W-1:0]        merge_delta_o,

    // epoch records: the mode and BAD select of each epoch, and a fill for every other field
    input logic [1:0][             MODE_W-1:0] modes_i,
    input logic [1:0]                          select_bad_i,
    input logic [1:0][$bits(pmd_params_t)-1:0] params_fill_i,
    input logic [1:0][$bits(pmd_select_t)-1:0] select_fill_i,

    // table write bus
    input logic                             table_write_valid_i,
    input logic [                      2:0] table_id_i,
    input logic                             table_copy_i,
    input logic [table_addr_width(CFG)-1:0] table_addr_i,
    input logic [table_data_width(CFG)-1:0] table_data_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  assign row_max_o    = CFG.ROW_MAX;
  assign pixels_max_o = CFG.PIXELS_MAX;
  assign lanes_o      = CFG.LANES;

  // INPUT PACKING
  corr_pixel_t         in_pixel;
  window_pixel_t       window_pixel;
  window_pixel_t       out_pixel;
  pmd_params_t   [1:0] params;
  pmd_select_t   [1:0] select;
  table_write_t        table_write;

  always_comb begin
    in_pixel                = '0;
    in_pixel.tag.seq        = in_seq_i;
    in_pixel.tag.index      = in_index_i;
    in_pixel.tag.row_end    = in_row_end_i;
    in_pixel.tag.view_first = in_view_first_i;
    in_pixel.tag.view_last  = in_view_last_i;
    in_pixel.tag.epoch      = in_epoch_i;
    in_pixel.tag.wide       = in_wide_i;
    in_pixel.tag.bad        = in_bad_i;
    in_pixel.tag.flags      = in_flags_i;
    in_pixel.flux           = in_flux_i;
    in_pixel.row_pixels     = in_row_pixels_i;
    in_pixel.starved        = in_starved_i;
    in_pixel.count          = in_count_i;
    // The unit ignores the input sequence number, so its random bits also serve as the drift
    // bits, which the units only pass on.
    in_pixel.air_reference      = in_seq_i[0];
    in_pixel.drift_clear    = in_seq_i[1] && in_view_first_i;
  end

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      params[e]       = pmd_params_t'(params_fill_i[e]);
      params[e].modes = modes_i[e];
      select[e]       = pmd_select_t'(select_fill_i[e]);
      select[e].bad   = select_bad_i[e];
    end
  end

  always_comb begin
    table_write.table_id = pmd_table_e'(table_id_i);
    table_write.copy     = table_copy_i;
    table_write.addr     = table_addr_i;
    table_write.data     = table_data_i;
  end

  // UNITS
  logic window_valid;
  logic window_ready;

  pmd_neighbour #(
      .CFG           (CFG),
      .corr_pixel_t  (corr_pixel_t),
      .window_pixel_t(window_pixel_t),
      .table_write_t (table_write_t)
  ) u_neighbour (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_valid_i         (in_valid_i),
      .in_ready_o         (in_ready_o),
      .in_data_i          (in_pixel),
      .out_valid_o        (window_valid),
      .out_ready_i        (window_ready),
      .out_data_o         (window_pixel),
      .params_i           (params),
      .select_i           (select),
      .table_write_valid_i(table_write_valid_i),
      .table_write_i      (table_write)
  );

  pmd_binning #(
      .CFG           (CFG),
      .window_pixel_t(window_pixel_t)
  ) u_binning (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (window_valid),
      .in_ready_o   (window_ready),
      .in_data_i    (window_pixel),
      .out_valid_o  (out_valid_o),
      .out_ready_i  (out_ready_i),
      .out_data_o   (out_pixel),
      .params_i     (params),
      .merge_valid_o(merge_valid_o),
      .merge_epoch_o(merge_epoch_o),
      .merge_delta_o(merge_delta_o)
  );

  // OUTPUT UNPACKING
  assign out_seq_o         = out_pixel.tag.seq;
  assign out_index_o       = out_pixel.tag.index;
  assign out_row_end_o     = out_pixel.tag.row_end;
  assign out_view_first_o  = out_pixel.tag.view_first;
  assign out_view_last_o   = out_pixel.tag.view_last;
  assign out_epoch_o       = out_pixel.tag.epoch;
  assign out_wide_o        = out_pixel.tag.wide;
  assign out_bad_o         = out_pixel.tag.bad;
  assign out_flags_o       = out_pixel.tag.flags;
  assign out_flux_o        = out_pixel.flux;
  assign out_row_pixels_o  = out_pixel.row_pixels;
  assign out_binned_o      = out_pixel.binned;
  assign out_correct_o     = out_pixel.correct;
  assign out_members_o     = out_pixel.members;
  assign out_starved_o     = out_pixel.starved;
  assign out_count_o       = out_pixel.count;
  assign out_edge_diff_o   = out_pixel.edge_diff;
  assign out_corner_diff_o = out_pixel.corner_diff;

endmodule
