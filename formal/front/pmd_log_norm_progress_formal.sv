// Formal harness: input wait and latency of the log and normalization stage.
module pmd_log_norm_progress_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG       = PMD_CFG_DEFAULT,
    parameter int unsigned STALL_MAX = 3,
    parameter bit          CORRECT   = 1'b0  // the charge-sharing mode of every pixel
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                                            in_valid_i,
    input logic        [pixel_width(CFG)+6+FLAG_W-1:0]     in_tag_i,  // all of the tag but seq
    input logic        [                FLUX_W-1:0]        in_flux_i,
    input logic                                            in_correct_i,
    input logic        [              CFG.BINS-1:0]        in_starved_i,
    input logic        [              CFG.BINS-1:0][WINDOW_COUNT_W-1:0] in_count_i,
    input logic        [              CFG.BINS-1:0][DIFF_W-1:0] in_edge_diff_i,
    input logic        [              CFG.BINS-1:0][DIFF_W-1:0] in_corner_diff_i,
    input logic                                            out_ready_i,
    input pmd_params_t [                       1:0]        params_i,
    input logic        [1:0][1:0][CFG.BINS-1:0][GAIN_W-1:0] gains_i,  // gain sets per epoch
    input pmd_select_t [                       1:0]        select_i,
    input logic                                            table_write_valid_i,
    input logic [$bits(pmd_table_e)+1+table_addr_width(CFG)+table_data_width(CFG)-1:0] table_write_i,
    input logic                                            watch_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  // DESIGN UNDER PROOF
  window_pixel_t       in_pixel;
  gain_set_t     [1:0] gains;
  table_write_t        table_write;
  logic                in_ready;
  logic                out_valid;
  line_pixel_t         out_pixel;
  logic [SEQ_W-1:0]    in_seq;

  assign table_write = table_write_i;
  assign gains       = gains_i;

  always_comb begin
    in_pixel             = '0;
    in_pixel.tag         = {in_seq, in_tag_i};
    in_pixel.flux        = in_flux_i;
    in_pixel.correct     = in_correct_i;
    in_pixel.members     = MEMBER_W'(1);
    in_pixel.starved     = in_starved_i;
    in_pixel.count       = in_count_i;
    in_pixel.edge_diff   = in_edge_diff_i;
    in_pixel.corner_diff = in_corner_diff_i;
  end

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
      .in_ready_o         (in_ready),
      .in_data_i          (in_pixel),
      .out_valid_o        (out_valid),
      .out_ready_i        (out_ready_i),
      .out_data_o         (out_pixel),
      .params_i           (params_i),
      .gains_i            (gains),
      .select_i           (select_i),
      .table_write_valid_i(table_write_valid_i),
      .table_write_i      (table_write)
  );

  // MODE
  // The mode is fixed for the whole run, and each mode is a task of its own. Mode changes between
  // pixels make the proof too deep for the engine, so they are left to simulation.
  always_comb begin
    assume (in_correct_i == CORRECT);
  end

  // ENVIRONMENT AND BOUNDS
  pmd_stage_progress_formal #(
      .CFG           (CFG),
      .tag_t         (tag_t),
      .STALL_MAX     (STALL_MAX),
      .WAIT_BASE     (1),
      .WAIT_STALLS   (2),
      .LATENCY_BASE  (3),
      .LATENCY_STALLS(4)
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
