// Formal harness: input wait and latency of the log and normalization stage.
module pmd_log_norm_progress_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG       = PMD_CFG_DEFAULT,
    parameter int unsigned STALL_MAX = 3,
    parameter int unsigned CORRECT   = 0,  // 0 off, 1 on, 2 chosen view by view
    parameter logic [2:0]  CHECKS    = 3'b111,
    parameter bit          DRIFT     = 0   // free reference and clear bits, so drift updates
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                                            in_valid_i,
    input logic        [pixel_width(CFG)+6+FLAG_W-1:0]     in_tag_i,  // all of the tag but seq
    input logic        [                FLUX_W-1:0]        in_flux_i,
    input logic                                            in_correct_i,
    input logic                                            in_air_reference_i,
    input logic                                            in_drift_clear_i,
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
    if (DRIFT) begin
      in_pixel.air_reference = in_air_reference_i;
      in_pixel.drift_clear   = in_drift_clear_i && in_pixel.tag.view_first;
    end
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
  // Fixed for the whole run, or chosen with each view's first pixel and held until the next one.
  // The mode of the first pixel after reset is free.
  logic mode_q;
  logic offer_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_waiting_q <= 1'b0;
    end else begin
      offer_waiting_q <= in_valid_i && !in_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      mode_q <= in_correct_i;
    end
  end

  always_comb begin
    if (CORRECT < 2) begin
      assume (in_correct_i == 1'(CORRECT));
    end else if (rst_ni && in_valid_i && (offer_waiting_q || !in_pixel.tag.view_first)) begin
      assume (in_correct_i == mode_q);
    end
  end

  // ENVIRONMENT AND BOUNDS
  // After a mode change a view with charge sharing can follow uncorrected pixels that fill the
  // pipeline ahead of it, so its first pixel may meet three output stall runs while it issues.
  localparam int unsigned WAIT_BASE = (CORRECT < 2) ? 1 : 2;
  localparam int unsigned WAIT_STALLS = (CORRECT < 2) ? 2 : 3;

  pmd_stage_progress_formal #(
      .CFG           (CFG),
      .tag_t         (tag_t),
      .STALL_MAX     (STALL_MAX),
      .WAIT_BASE     (WAIT_BASE),
      .WAIT_STALLS   (WAIT_STALLS),
      .LATENCY_BASE  (4),
      .LATENCY_STALLS(4),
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
