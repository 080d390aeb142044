// Formal harness: input wait and latency of the bad-pixel replacer.
module pmd_badpix_progress_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG       = PMD_CFG_DEFAULT,
    parameter int unsigned STALL_MAX = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                                            in_valid_i,
    input logic        [pixel_width(CFG)+6+FLAG_W-1:0]     in_tag_i,  // all of the tag but seq
    input logic        [              CFG.BINS-1:0][X_W-1:0] in_x_i,
    input logic                                            out_ready_i,
    input logic                                            watch_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  // DESIGN UNDER PROOF
  line_pixel_t  in_pixel;
  logic         in_ready;
  logic         out_valid;
  line_pixel_t  out_pixel;
  logic [SEQ_W-1:0] in_seq;

  always_comb begin
    in_pixel         = '0;
    in_pixel.tag     = {in_seq, in_tag_i};
    in_pixel.x       = in_x_i;
  end

  pmd_badpix #(
      .CFG         (CFG),
      .line_pixel_t(line_pixel_t)
  ) u_badpix (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_pixel),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_pixel)
  );

  // NEIGHBOUR WAIT
  // A bad pixel inside a row waits in the centre until its right neighbour is offered, which the
  // stage upstream decides, so those cycles are not counted.
  logic neighbour_wait;

  assign neighbour_wait = u_badpix.center_valid_q && u_badpix.center_replace &&
      !u_badpix.center_q.tag.row_end && !u_badpix.look_valid_q;

  // ENVIRONMENT AND BOUNDS
  pmd_stage_progress_formal #(
      .CFG           (CFG),
      .tag_t         (tag_t),
      .STALL_MAX     (STALL_MAX),
      .WAIT_BASE     (0),
      .WAIT_STALLS   (1),
      .LATENCY_BASE  (3),
      .LATENCY_STALLS(3)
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
      .pause_valid_i(neighbour_wait),
      .pause_seq_i  (u_badpix.center_q.tag.seq)
  );

endmodule
