// Formal harness: drift updates, clears, copies and the first pixel's wait in the log stage.
module pmd_log_norm_drift_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG       = PMD_CFG_DEFAULT,
    parameter int unsigned STALL_MAX = 3,
    parameter int unsigned CORRECT   = 2  // 0 off, 1 on, 2 chosen view by view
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
    input logic                                            in_binned_i,
    input logic        [              MEMBER_W-1:0]        in_members_i,
    input logic        [              CFG.BINS-1:0]        in_starved_i,
    input logic        [              CFG.BINS-1:0][WINDOW_COUNT_W-1:0] in_count_i,
    input logic        [              CFG.BINS-1:0][DIFF_W-1:0] in_edge_diff_i,
    input logic        [              CFG.BINS-1:0][DIFF_W-1:0] in_corner_diff_i,
    input logic                                            out_ready_i,
    input pmd_params_t [                       1:0]        params_i,
    input logic        [1:0][1:0][CFG.BINS-1:0][GAIN_W-1:0] gains_i,
    input pmd_select_t [                       1:0]        select_i,
    input logic                                            table_write_valid_i,
    input logic [$bits(pmd_table_e)+1+table_addr_width(CFG)+table_data_width(CFG)-1:0] table_write_i,
    input logic                                            watch_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned BIN_W = clog2_min1(BINS);
  localparam int unsigned COUNT_W = 4;  // pixels or starts owed, at most 15 inside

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
    in_pixel               = '0;
    in_pixel.tag           = {in_seq, in_tag_i};
    in_pixel.flux          = in_flux_i;
    in_pixel.correct       = in_correct_i;
    in_pixel.air_reference = in_air_reference_i;
    in_pixel.drift_clear   = in_drift_clear_i && in_pixel.tag.view_first;
    in_pixel.binned        = in_binned_i;
    in_pixel.members       = in_binned_i ? in_members_i : MEMBER_W'(1);
    in_pixel.starved       = in_starved_i;
    in_pixel.count         = in_count_i;
    in_pixel.edge_diff     = in_edge_diff_i;
    in_pixel.corner_diff   = in_corner_diff_i;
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
      .table_write_i      (table_write),
      .drift_offset_o     (),
      .drift_estimate_o   ()
  );

  // RESET, STALLS AND SEQUENCE
  pmd_stage_progress_formal #(
      .CFG      (CFG),
      .tag_t    (tag_t),
      .STALL_MAX(STALL_MAX),
      .CHECKS   (3'b000)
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
      .watch_i      (1'b0),
      .pause_valid_i(1'b0),
      .pause_seq_i  ('0)
  );

  // INTERNAL NAMES
  logic             advance;
  logic             subtract_valid;
  logic             subtract_last;
  logic             subtract_first;
  logic [SEQ_W-1:0] subtract_seq;
  logic             hold;
  logic             update_valid;
  logic [BIN_W-1:0] update_bin;
  logic             start_valid;
  logic             start_ready;
  logic             start_clear;
  logic             start_copy;
  logic             start;

  assign advance        = u_log_norm.advance;
  assign subtract_valid = u_log_norm.subtract_valid_q;
  assign subtract_last  = u_log_norm.subtract_last;
  assign subtract_first = u_log_norm.subtract_first;
  assign subtract_seq   = u_log_norm.subtract_pixel_q.seq;
  assign hold           = u_log_norm.hold;
  assign update_valid   = u_log_norm.u_air_drift.update_valid_i;
  assign update_bin     = u_log_norm.u_air_drift.update_bin_i;
  assign start_valid    = u_log_norm.u_air_drift.start_valid_i;
  assign start_ready    = u_log_norm.u_air_drift.start_ready_o;
  assign start_clear    = u_log_norm.u_air_drift.start_clear_i;
  assign start_copy     = u_log_norm.u_air_drift.start_copy_i;
  assign start          = start_valid && start_ready;

  // ENVIRONMENT
  // The whole pixel is held until taken, and the charge-sharing mode holds within a view. An
  // epoch's parameters hold while a pixel of it waits or is inside. Blocks carry the members
  // and flags that the binning unit gives them.
  logic                  in_taken;
  logic                  out_taken;
  logic                  waiting_q;
  window_pixel_t         held_q;
  logic                  mode_q;
  pmd_params_t   [1:0]   params_q;
  logic          [1:0][COUNT_W-1:0] flight_q;

  assign in_taken  = in_valid_i && in_ready;
  assign out_taken = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
      flight_q  <= '0;
    end else begin
      waiting_q <= in_valid_i && !in_ready;
      for (int unsigned e = 0; e < 2; e++) begin
        flight_q[e] <= flight_q[e] + COUNT_W'(in_taken && in_pixel.tag.epoch == 1'(e)) -
            COUNT_W'(out_taken && out_pixel.tag.epoch == 1'(e));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    held_q   <= in_pixel;
    params_q <= params_i;
    if (in_valid_i) begin
      mode_q <= in_correct_i;
    end
  end

  always_comb begin
    if (rst_ni && waiting_q) begin
      assume (in_valid_i && in_pixel == held_q);
    end
    if (CORRECT < 2) begin
      assume (in_correct_i == 1'(CORRECT));
    end else if (rst_ni && in_valid_i && (waiting_q || !in_pixel.tag.view_first)) begin
      assume (in_correct_i == mode_q);
    end
    if (in_binned_i) begin
      assume (in_members_i <= MEMBER_W'(4));
      if (in_members_i != '0) begin
        assume (!in_pixel.tag.bad && !in_pixel.tag.flags[FLAG_PADDED]);
      end else begin
        assume (in_pixel.tag.bad != in_pixel.tag.flags[FLAG_PADDED]);
      end
    end
    for (int unsigned e = 0; e < 2; e++) begin
      if (rst_ni && (flight_q[e] != '0 || (waiting_q && held_q.tag.epoch == 1'(e)))) begin
        assume (params_i[e] == params_q[e]);
      end
    end
  end

  // PIXELS AND STARTS OWED
  // Pixels leave the subtract stage in the order taken, and a view's first pixel marks a start
  // when it clears or its epoch has drift on.
  logic               marks;
  logic               eligible;
  logic [COUNT_W-1:0] inside_q;  // taken, last bin not yet out of the subtract stage
  logic [COUNT_W-1:0] owed_q;  // starts marked by pixels offered, not yet handed over
  logic               finished;
  logic               offer;  // first cycle of a pixel at the input

  assign marks = in_pixel.tag.view_first &&
      (in_pixel.drift_clear || params_i[in_pixel.tag.epoch].modes[MODE_DRIFT]);
  assign eligible = in_pixel.air_reference && params_i[in_pixel.tag.epoch].modes[MODE_DRIFT] &&
      !in_pixel.tag.bad && !in_pixel.tag.flags[FLAG_PADDED] &&
      !in_pixel.tag.flags[FLAG_SATURATED] &&
      !(in_pixel.binned && in_pixel.members != MEMBER_W'(4));
  assign finished = advance && subtract_valid && subtract_last;
  assign offer = in_valid_i && !waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= '0;
      owed_q   <= '0;
    end else begin
      inside_q <= inside_q + COUNT_W'(in_taken) - COUNT_W'(finished);
      owed_q   <= owed_q + COUNT_W'(offer && marks) - COUNT_W'(start);
    end
  end

  // WATCHED PIXEL
  // Chosen freely as it is offered, because its flux-reference slot may leave the log datapath
  // before the pixel is taken, and followed until its last bin leaves the subtract stage.
  logic                watching_q;
  logic [   SEQ_W-1:0] watched_seq_q;
  logic                watched_first_q;
  logic                watched_marks_q;
  logic                watched_clear_q;
  logic                watched_drift_q;
  logic                watched_eligible_q;
  logic                watched_correct_q;
  logic [CFG.BINS-1:0] watched_starved_q;
  logic [CFG.BINS-1:0] watched_updated_q;
  logic [ COUNT_W-1:0] pixels_ahead_q;
  logic [ COUNT_W-1:0] starts_ahead_q;
  logic                watched_started_q;
  logic                watched_here;
  logic                watched_start;

  assign watched_here  = watching_q && pixels_ahead_q == '0 && subtract_valid;
  assign watched_start = watching_q && starts_ahead_q == '0 && start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q        <= 1'b0;
      pixels_ahead_q    <= '0;
      starts_ahead_q    <= '0;
      watched_started_q <= 1'b0;
      watched_updated_q <= '0;
    end else if (!watching_q) begin
      if (offer && watch_i) begin
        watching_q         <= 1'b1;
        watched_seq_q      <= in_seq;
        watched_first_q    <= in_pixel.tag.view_first;
        watched_marks_q    <= marks;
        watched_clear_q    <= in_pixel.drift_clear;
        watched_drift_q    <= params_i[in_pixel.tag.epoch].modes[MODE_DRIFT];
        watched_eligible_q <= eligible;
        watched_correct_q  <= in_pixel.correct;
        watched_starved_q  <= in_pixel.starved;
        watched_updated_q  <= '0;
        watched_started_q  <= 1'b0;
        pixels_ahead_q     <= inside_q - COUNT_W'(finished);
        starts_ahead_q     <= owed_q - COUNT_W'(start);
      end
    end else begin
      if (finished && pixels_ahead_q != '0) begin
        pixels_ahead_q <= pixels_ahead_q - 1'b1;
      end
      if (start && starts_ahead_q != '0) begin
        starts_ahead_q <= starts_ahead_q - 1'b1;
      end
      if (watched_start) begin
        watched_started_q <= 1'b1;
      end
      if (watched_here && update_valid) begin
        watched_updated_q[update_bin] <= 1'b1;
      end
      if (watched_here && finished) begin
        watching_q <= 1'b0;
      end
    end
  end

  // PROPERTIES
  logic [1:0] hold_run_q;
  logic             update_q;
  logic [BIN_W-1:0] update_bin_q;
  logic       start_waiting_q;
  logic       start_clear_q;
  logic       start_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_run_q      <= '0;
      update_q        <= 1'b0;
      update_bin_q    <= '0;
      start_waiting_q <= 1'b0;
      start_clear_q   <= 1'b0;
      start_copy_q    <= 1'b0;
    end else begin
      hold_run_q      <= hold ? hold_run_q + 1'b1 : '0;
      update_q        <= update_valid;
      update_bin_q    <= update_bin;
      start_waiting_q <= start_valid && !start_ready;
      start_clear_q   <= start_clear;
      start_copy_q    <= start_copy;
    end
  end

  always_comb begin
    if (rst_ni && u_progress.started_q) begin
      // the drift unit's environment
      assert (!(update_valid && start_valid));
      if (update_valid && update_q) begin
        assert (update_bin != update_bin_q);
      end
      if (start_waiting_q) begin
        assert (start_valid && start_clear == start_clear_q && start_copy == start_copy_q);
      end

      // every start is marked by a view's first pixel, and bins leave in the order taken
      if (start) begin
        assert (owed_q != '0);
      end
      if (watched_here) begin
        assert (subtract_seq == watched_seq_q);
      end

      // the watched pixel's start is its own, after every update of the pixels before it
      if (watched_start) begin
        assert (watched_marks_q && !watched_started_q);
        assert (start_clear == watched_clear_q && start_copy == watched_drift_q);
        assert (pixels_ahead_q == '0);
      end
      if (watched_here && subtract_first && advance) begin
        assert (watched_first_q && starts_ahead_q == '0 && watched_started_q == watched_marks_q);
      end

      // only reference bins that no rule keeps out update, after the pixel's own start
      if (watched_here && update_valid) begin
        assert (watched_eligible_q && !watched_starved_q[update_bin]);
        assert (!watched_updated_q[update_bin]);
        assert (watched_started_q || !watched_marks_q);
      end
      if (watching_q && pixels_ahead_q != '0) begin
        assert (!watched_started_q);
      end

      // without charge sharing every such bin updates once
      if (watched_here && finished && !watched_correct_q) begin
        assert ((watched_updated_q | (update_valid ? CFG.BINS'(1) << update_bin : '0)) ==
                (watched_eligible_q ? ~watched_starved_q : '0));
      end

      // the first bin of a view waits at most two cycles for its start
      if (hold) begin
        assert (hold_run_q < 2'd2);
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (rst_ni && u_progress.started_q) begin
      cover (hold && hold_run_q == 2'd1);
      cover (watched_start && start_clear && start_copy && watched_updated_q == '0);
      cover (watched_here && finished && watched_updated_q != '0 && watched_started_q);
    end
  end

endmodule
