// Formal harness: input wait and latency of the count-rate corrector.
module pmd_rate_corr_progress_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG       = PMD_CFG_DEFAULT,
    parameter int unsigned STALL_MAX = 3,
    parameter int unsigned PILEUP    = 0,  // 0 off, 1 on, 2 chosen pixel by pixel
    parameter logic [2:0]  CHECKS    = 3'b111
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                                            in_valid_i,
    input logic        [pixel_width(CFG)+6+FLAG_W-1:0]     in_tag_i,  // all of the tag but seq
    input logic        [                FLUX_W-1:0]        in_flux_i,
    input logic        [              CFG.BINS-1:0][COUNT_W-1:0] in_count_i,
    input logic                                            out_ready_i,
    input pmd_params_t [                       1:0]        params_i,
    input pmd_select_t [                       1:0]        select_i,
    input logic                                            table_write_valid_i,
    input logic [$bits(pmd_table_e)+1+table_addr_width(CFG)+table_data_width(CFG)-1:0] table_write_i,
    input logic                                            watch_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  // DESIGN UNDER PROOF
  raw_pixel_t   in_pixel;
  table_write_t table_write;
  logic         in_ready;
  logic         out_valid;
  corr_pixel_t  out_pixel;
  logic [SEQ_W-1:0] in_seq;

  assign table_write = table_write_i;

  always_comb begin
    in_pixel         = '0;
    in_pixel.tag     = {in_seq, in_tag_i};
    in_pixel.flux    = in_flux_i;
    in_pixel.count   = in_count_i;
  end

  pmd_rate_corr #(
      .CFG          (CFG),
      .raw_pixel_t  (raw_pixel_t),
      .corr_pixel_t (corr_pixel_t),
      .table_write_t(table_write_t)
  ) u_rate_corr (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_valid_i         (in_valid_i),
      .in_ready_o         (in_ready),
      .in_data_i          (in_pixel),
      .out_valid_o        (out_valid),
      .out_ready_i        (out_ready_i),
      .out_data_o         (out_pixel),
      .params_i           (params_i),
      .select_i           (select_i),
      .table_write_valid_i(table_write_valid_i),
      .table_write_i      (table_write)
  );

  // PILE-UP MODE
  // Each setting is a task of its own. Chosen pixel by pixel, the mode changes between any two
  // pixels, and the pixel after a change waits until the one before has issued its last product.
  always_comb begin
    if (PILEUP == 0) begin
      assume (!params_i[0].modes[MODE_PILEUP] && !params_i[1].modes[MODE_PILEUP]);
    end else if (PILEUP == 1) begin
      assume (params_i[0].modes[MODE_PILEUP] && params_i[1].modes[MODE_PILEUP]);
    end
  end

  // ENVIRONMENT AND BOUNDS
  // At BINS 2 and R = 3 the bounds are 4, 5 and 9 cycles of input wait and 15, 19 and 21 cycles of
  // latency for the three settings, each reached by the cover task.
  localparam int unsigned WAIT_BASE = (PILEUP == 0) ? 1 : (PILEUP == 1) ? 2 : 6;
  localparam int unsigned LATENCY_BASE = (PILEUP == 0) ? 6 : (PILEUP == 1) ? 10 : 12;

  pmd_stage_progress_formal #(
      .CFG           (CFG),
      .tag_t         (tag_t),
      .STALL_MAX     (STALL_MAX),
      .WAIT_BASE     (WAIT_BASE),
      .WAIT_STALLS   (1),
      .LATENCY_BASE  (LATENCY_BASE),
      .LATENCY_STALLS(3),
      .CHECKS        (CHECKS)
  ) u_progress (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid_i),
      .in_ready_i   (in_ready),
      .in_tag_i     (in_pixel.tag),
      .in_seq_o     (in_seq),
      .out_valid_i  (out_valid),
      .out_ready_i  (out_ready_i),
      .out_seq_i    (out_pixel.tag.seq),
      .watch_i      (watch_i),
      .pause_valid_i(1'b0),
      .pause_seq_i  ('0)
  );

endmodule
