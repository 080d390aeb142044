// Rate corrector unit testbench wrapper with the top level's payload types.
`include "tb_ports.svh"

module tb_rate_corr
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  logic [  seq_width(CFG)-1:0] in_seq_i,
    input  logic [pixel_width(CFG)-1:0] in_index_i,
    input  logic                        in_epoch_i,
    input  logic [          FLAG_W-1:0] in_flags_i,
    input  logic [          FLUX_W-1:0] in_flux_i,
    input  logic [CFG.BINS*COUNT_W-1:0] in_count_i,

    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output logic [  seq_width(CFG)-1:0] out_seq_o,
    output logic [pixel_width(CFG)-1:0] out_index_o,
    output logic                        out_epoch_o,
    output logic [          FLAG_W-1:0] out_flags_o,
    output logic [          FLUX_W-1:0] out_flux_o,
    output logic [        CFG.BINS-1:0] out_starved_o,
    output logic [ CFG.BINS*CORR_W-1:0] out_count_o,

    // epoch e in bits [W*e +: W]
    input logic [     2*COUNT_W-1:0] starve_min_i,
    input logic [     2*COUNT_W-1:0] sat_level_i,
    input logic [2*RATE_SHIFT_W-1:0] rate_shift_i,
    input logic [      2*MODE_W-1:0] modes_i,
    input logic                      rate_copy_i,
    input logic [               1:0] pileup_copy_i,

    `PMD_TB_TABLE_WRITE_INPUTS
);

  `include "pmd_payload.svh"

  raw_pixel_t         in_pixel;
  corr_pixel_t        out_pixel;
  table_write_t       table_write;
  pmd_params_t  [1:0] params;
  pmd_select_t  [1:0] select;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      params[e]            = '0;
      params[e].starve_min = starve_min_i[COUNT_W*e+:COUNT_W];
      params[e].sat_level  = sat_level_i[COUNT_W*e+:COUNT_W];
      params[e].rate_shift = rate_shift_i[RATE_SHIFT_W*e+:RATE_SHIFT_W];
      params[e].modes      = modes_i[MODE_W*e+:MODE_W];
      select[e]            = '0;
      select[e].rate       = rate_copy_i ^ e[0];
      select[e].pileup     = pileup_copy_i[e];
    end
  end

  always_comb begin
    in_pixel           = '0;
    in_pixel.tag.seq   = in_seq_i;
    in_pixel.tag.index = in_index_i;
    in_pixel.tag.epoch = in_epoch_i;
    in_pixel.tag.flags = in_flags_i;
    in_pixel.flux      = in_flux_i;
    in_pixel.count     = in_count_i;
  end

  `PMD_TB_TABLE_WRITE(table_write)

  pmd_rate_corr #(
      .CFG          (CFG),
      .raw_pixel_t  (raw_pixel_t),
      .corr_pixel_t (corr_pixel_t),
      .table_write_t(table_write_t)
  ) u_rate_corr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_valid_i         (in_valid_i),
      .in_ready_o         (in_ready_o),
      .in_data_i          (in_pixel),
      .out_valid_o        (out_valid_o),
      .out_ready_i        (out_ready_i),
      .out_data_o         (out_pixel),
      .params_i           (params),
      .select_i           (select),
      .table_write_valid_i(table_write_valid_i),
      .table_write_i      (table_write)
  );

  assign out_seq_o     = out_pixel.tag.seq;
  assign out_index_o   = out_pixel.tag.index;
  assign out_epoch_o   = out_pixel.tag.epoch;
  assign out_flags_o   = out_pixel.tag.flags;
  assign out_flux_o    = out_pixel.flux;
  assign out_starved_o = out_pixel.starved;
  assign out_count_o   = out_pixel.count;

endmodule
