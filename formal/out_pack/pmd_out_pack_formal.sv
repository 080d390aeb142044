// Formal harness: reorder buffer order, ownership, trailer placement, row ends and output hold.
module pmd_out_pack_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                        issue_wanted_i,
    input logic [pixel_width(CFG)-1:0] pixels_per_view_i,  // less one
    input logic                        track_i,
    input logic                        watch_i,
    input logic                        row_end_i,
    input logic                        result_wanted_i,
    input logic [  seq_width(CFG)-1:0] result_seq_i,
    input logic [          FLAG_W-1:0] flags_i,
    input logic                        epoch_i,
    input logic                        rec_valid_i,
    input logic [          VIEW_W-1:0] rec_view_i,
    input logic [                15:0] rec_received_i,
    input logic [       SUMMARY_W-1:0] rec_summary_i,
    input logic                        out_ready_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned DEPTH = CFG.LANES << 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned OUT_DATA_W = out_data_width(CFG);

  // mark bits carried in material 0
  localparam int unsigned MARK_WATCHED = 0;
  localparam int unsigned MARK_LAST = 1;
  localparam int unsigned MARK_TRACKED = 2;
  localparam int unsigned MARK_ROW_END = 3;
  localparam int unsigned MARK_EPOCH = 4;
  localparam int unsigned MARK_W = 5;

  // RESET
  // The solver takes this initial value as the first state, to hold reset in step 0.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // DESIGN UNDER PROOF
  logic                          result_valid;
  result_t                       result;
  logic                          rec_valid;
  logic                          rec_ready;
  view_record_t                  rec_data;
  logic         [OUT_DATA_W-1:0] out_data;
  logic                          out_last;
  logic                          out_valid;
  logic                          out_row_end;
  logic                          out_epoch;
  logic                          credit_return;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          pixel_done;
  logic                          pixel_done_epoch;
  /* verilator lint_on UNUSEDSIGNAL */

  pmd_out_pack #(
      .CFG          (CFG),
      .result_t     (result_t),
      .view_record_t(view_record_t)
  ) u_out_pack (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .result_valid_i    (result_valid),
      .result_i          (result),
      .rec_valid_i       (rec_valid),
      .rec_ready_o       (rec_ready),
      .rec_data_i        (rec_data),
      .out_shift_i       ('0),
      .out_data_o        (out_data),
      .out_last_o        (out_last),
      .out_valid_o       (out_valid),
      .out_ready_i       (out_ready_i),
      .out_row_end_o     (out_row_end),
      .out_epoch_o       (out_epoch),
      .credit_return_o   (credit_return),
      .pixel_done_o      (pixel_done),
      .pixel_done_epoch_o(pixel_done_epoch)
  );

  // ISSUE SIDE
  // Pixels are issued in order under the distributor's credit rule. Each view has a free length
  // from 1 to PIXELS_MAX, and each pixel a free row end. One pixel and one view of free choice are
  // watched up to their output.
  logic [COUNT_W-1:0] credit_q;
  logic [  SEQ_W-1:0] issue_seq_q;
  logic [  PIX_W-1:0] position_q;
  logic [  PIX_W-1:0] view_length_q;
  logic [  PIX_W-1:0] view_length;
  logic               tracking_q;
  logic               tracked_done_q;
  logic [  PIX_W-1:0] tracked_length_q;
  logic               watched_done_q;
  logic               issue;
  logic               issue_last;
  logic               issue_tracked;
  logic               issue_watched;
  logic               track_start;

  assign issue = issue_wanted_i && (credit_q != '0);
  assign view_length = (position_q == '0) ? pixels_per_view_i : view_length_q;
  assign issue_last = (position_q == view_length);
  assign track_start = (position_q == '0) && track_i && !tracking_q && !tracked_done_q;
  assign issue_tracked = tracking_q || track_start;
  assign issue_watched = watch_i && !watched_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q         <= COUNT_W'(DEPTH);
      issue_seq_q      <= '0;
      position_q       <= '0;
      view_length_q    <= '0;
      tracking_q       <= 1'b0;
      tracked_done_q   <= 1'b0;
      tracked_length_q <= '0;
      watched_done_q   <= 1'b0;
    end else begin
      credit_q <= credit_q - COUNT_W'(issue) + COUNT_W'(credit_return);
      if (issue) begin
        issue_seq_q   <= issue_seq_q + 1'b1;
        view_length_q <= view_length;
        position_q    <= issue_last ? '0 : position_q + 1'b1;
        if (track_start) begin
          tracking_q       <= 1'b1;
          tracked_length_q <= pixels_per_view_i;
        end
        if (issue_tracked && issue_last) begin
          tracking_q     <= 1'b0;
          tracked_done_q <= 1'b1;
        end
        if (issue_watched) begin
          watched_done_q <= 1'b1;
        end
      end
    end
  end

  // LANE SIDE
  // Results of issued pixels come back in any order, at most one a cycle.
  logic [ DEPTH-1:0] pending_q;
  logic [ DEPTH-1:0] last_q;
  logic [ DEPTH-1:0] tracked_q;
  logic [ DEPTH-1:0] watched_q;
  logic [ DEPTH-1:0] row_end_q;
  logic [MARK_W-1:0] mark;

  assign result_valid = result_wanted_i && pending_q[result_seq_i];
  assign mark = {
    epoch_i,
    row_end_q[result_seq_i],
    tracked_q[result_seq_i],
    last_q[result_seq_i],
    watched_q[result_seq_i]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      last_q    <= '0;
      tracked_q <= '0;
      watched_q <= '0;
      row_end_q <= '0;
    end else begin
      if (result_valid) begin
        pending_q[result_seq_i] <= 1'b0;
      end
      if (issue) begin
        pending_q[issue_seq_q] <= 1'b1;
        last_q[issue_seq_q]    <= issue_last;
        tracked_q[issue_seq_q] <= issue_tracked;
        watched_q[issue_seq_q] <= issue_watched;
        row_end_q[issue_seq_q] <= row_end_i;
      end
    end
  end

  // Pads are not driven and OUT_SHIFT is zero, so that the marks reach the output unchanged.
  always_comb begin
    result = '0;
    result.tag.seq = result_seq_i;
    result.tag.row_end = row_end_q[result_seq_i];
    result.tag.view_last = last_q[result_seq_i];
    result.tag.epoch = epoch_i;
    result.tag.flags = flags_i;
    result.tag.flags[FLAG_PADDED] = 1'b0;
    result.acc[0] = ACC_W'(mark);
  end

  // RECORD SIDE
  assign rec_valid = rec_valid_i;
  assign rec_data  = '{view: rec_view_i, received: rec_received_i, summary: rec_summary_i};

  // OUTPUT CHECKER
  logic [    MARK_W-1:0] beat_mark;
  logic                  beat;
  logic                  pixel_beat;
  logic                  trailer_beat;
  logic [   COUNT_W-1:0] ahead_q;  // pixels to leave before the watched one
  logic                  watching_q;
  logic                  after_last_q;
  logic                  after_tracked_q;
  logic [       PIX_W:0] tracked_beats_q;
  logic                  record_owed_q;
  logic [    VIEW_W-1:0] record_view_q;
  logic [          15:0] record_received_q;
  logic                  hold_q;
  logic [OUT_DATA_W-1:0] hold_data_q;
  logic                  hold_last_q;
  logic                  hold_row_end_q;
  logic                  hold_epoch_q;
  logic [   COUNT_W-1:0] stored_q;  // results in the buffer or the output register

  assign beat = out_valid && out_ready_i;
  assign pixel_beat = beat && !out_last;
  assign trailer_beat = beat && out_last;
  assign beat_mark = out_data[MARK_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q           <= '0;
      watching_q        <= 1'b0;
      after_last_q      <= 1'b0;
      after_tracked_q   <= 1'b0;
      tracked_beats_q   <= '0;
      record_owed_q     <= 1'b0;
      record_view_q     <= '0;
      record_received_q <= '0;
      hold_q            <= 1'b0;
      hold_data_q       <= '0;
      hold_last_q       <= 1'b0;
      hold_row_end_q    <= 1'b0;
      hold_epoch_q      <= 1'b0;
      stored_q          <= '0;
    end else begin
      hold_q         <= out_valid && !out_ready_i;
      hold_data_q    <= out_data;
      hold_last_q    <= out_last;
      hold_row_end_q <= out_row_end;
      hold_epoch_q   <= out_epoch;
      stored_q       <= stored_q + COUNT_W'(result_valid) - COUNT_W'(pixel_beat);
      if (issue && issue_watched) begin
        watching_q <= 1'b1;
        ahead_q    <= COUNT_W'(DEPTH) - credit_q - COUNT_W'(pixel_beat);
      end else if (pixel_beat && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (pixel_beat && beat_mark[MARK_WATCHED]) begin
        watching_q <= 1'b0;
      end
      if (rec_valid && rec_ready) begin
        record_owed_q     <= 1'b1;
        record_view_q     <= rec_data.view;
        record_received_q <= rec_data.received;
      end
      if (pixel_beat) begin
        after_last_q    <= beat_mark[MARK_LAST];
        after_tracked_q <= beat_mark[MARK_TRACKED];
        tracked_beats_q <= tracked_beats_q + (PIX_W + 1)'(beat_mark[MARK_TRACKED]);
      end
      if (trailer_beat) begin
        after_last_q    <= 1'b0;
        after_tracked_q <= 1'b0;
        record_owed_q   <= 1'b0;
      end
    end
  end

  // HELPER RULES
  // Issued pixels that have not been taken lie from the head up to the next issue sequence
  // number, each either at a lane or in the buffer. These rules make the proof inductive.
  logic                          out_pixel;
  logic                          out_trailer;
  logic [ MARK_W-1:0]            out_mark;
  logic [COUNT_W-1:0]            untaken;
  logic [  DEPTH-1:0]            in_window;
  logic [  DEPTH-1:0]            occupied;
  logic [  DEPTH-1:0][SEQ_W-1:0] distance;
  logic [COUNT_W-1:0]            watched_in_flight;
  logic [COUNT_W-1:0]            tracked_in_flight;
  logic [    PIX_W:0]            tracked_issued;
  logic                          trailer_next;

  // the enum constant of the packer is not reachable from here
  assign trailer_next = (u_out_pack.state_q == 1'b1);

  assign out_pixel = u_out_pack.out_valid_q && !u_out_pack.out_last_q;
  assign out_trailer = u_out_pack.out_valid_q && u_out_pack.out_last_q;
  assign out_mark = out_data[MARK_W-1:0];
  assign untaken = COUNT_W'(DEPTH) - credit_q - COUNT_W'(out_pixel);
  assign occupied = u_out_pack.occupied_q;

  always_comb begin
    for (int unsigned s = 0; s < DEPTH; s++) begin
      distance[s]  = SEQ_W'(SEQ_W'(s) - u_out_pack.head_q);
      in_window[s] = COUNT_W'(distance[s]) < untaken;
    end
  end

  assign watched_in_flight = COUNT_W'($countones(
      in_window & watched_q
  )) + COUNT_W'(out_pixel && out_mark[MARK_WATCHED]);
  assign tracked_in_flight = COUNT_W'($countones(
      in_window & tracked_q
  )) + COUNT_W'(out_pixel && out_mark[MARK_TRACKED]);
  assign tracked_issued = tracking_q ? (PIX_W + 1)'(position_q)
      : tracked_done_q ? (PIX_W + 1)'(tracked_length_q) + 1'b1 : '0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      // window and ownership
      assert (32'(out_pixel) + 32'(credit_q) <= DEPTH);
      assert (SEQ_W'(issue_seq_q - u_out_pack.head_q) == SEQ_W'(untaken));
      assert (stored_q == COUNT_W'($countones(occupied)) + COUNT_W'(out_pixel));
      for (int unsigned s = 0; s < DEPTH; s++) begin
        assert (in_window[s] == (pending_q[s] || occupied[s]));
        assert (!(pending_q[s] && occupied[s]));
        if (occupied[s]) begin
          assert (u_out_pack.entry_q[s].view_last == last_q[s]);
          assert (u_out_pack.entry_q[s].row_end == row_end_q[s]);
          assert (u_out_pack.entry_q[s].beat.material[0] == OUT_W'({
              u_out_pack.entry_q[s].epoch, row_end_q[s], tracked_q[s], last_q[s], watched_q[s]}));
        end
      end
      if (out_pixel) begin
        assert (out_data[OUT_W-1:MARK_W] == '0);
        assert (out_row_end == out_mark[MARK_ROW_END]);
        assert (out_epoch == out_mark[MARK_EPOCH]);
      end
      if (out_trailer) begin
        assert (!out_row_end);
      end

      // output state
      assert (record_owed_q == out_trailer);
      if (out_trailer) begin
        assert (after_last_q);
        assert (!trailer_next);
        assert (out_data[VIEW_W-1:0] == record_view_q);
        assert (out_data[VIEW_W+15:VIEW_W] == record_received_q);
      end
      if (out_pixel) begin
        assert (!after_last_q);
      end
      if (trailer_next) begin
        assert ((out_pixel && out_mark[MARK_LAST]) || (!u_out_pack.out_valid_q && after_last_q));
      end else begin
        assert (!(out_pixel && out_mark[MARK_LAST]));
        assert (!after_last_q || out_trailer);
      end

      // watched pixel
      assert (!watching_q || watched_done_q);
      assert (watched_in_flight == COUNT_W'(watching_q));
      if (watching_q && out_pixel && out_mark[MARK_WATCHED]) begin
        assert (ahead_q == '0);
      end
      for (int unsigned s = 0; s < DEPTH; s++) begin
        if (watching_q && in_window[s] && watched_q[s]) begin
          assert (ahead_q == COUNT_W'(distance[s]) + COUNT_W'(out_pixel));
        end
      end

      // tracked view
      assert (position_q <= view_length_q || position_q == '0);
      assert (!(tracking_q && tracked_done_q));
      if (tracking_q) begin
        assert (position_q != '0 && view_length_q == tracked_length_q);
      end
      assert (tracked_beats_q + (PIX_W + 1)'(tracked_in_flight) == tracked_issued);
      if (after_tracked_q && after_last_q) begin
        assert (tracked_done_q && tracked_in_flight == '0);
      end
      if (out_pixel && out_mark[MARK_TRACKED] && out_mark[MARK_LAST]) begin
        assert (tracked_done_q && tracked_in_flight == COUNT_W'(1));
      end
      for (int unsigned s = 0; s < DEPTH; s++) begin
        if (in_window[s] && tracked_q[s] && last_q[s]) begin
          assert (tracked_done_q);
          for (int unsigned t = 0; t < DEPTH; t++) begin
            if (in_window[t] && tracked_q[t]) begin
              assert (distance[t] <= distance[s]);
            end
          end
        end
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      // no result overwrites an occupied entry
      if (result_valid) begin
        assert (!u_out_pack.occupied_q[result_seq_i]);
      end

      // a credit comes back only for a pixel that has left
      assert (credit_q <= COUNT_W'(DEPTH));
      assert (COUNT_W'(DEPTH) - credit_q == COUNT_W'($countones(pending_q)) + stored_q);
      if (issue) begin
        assert (!pending_q[issue_seq_q]);
      end

      // pixel beats leave once each, in issue order
      if (pixel_beat) begin
        assert (stored_q != '0);
        assert (beat_mark[MARK_WATCHED] == (watching_q && ahead_q == '0));
        assert (!after_last_q);
        assert (out_data[OUT_W-1:MARK_W] == '0);
        assert (out_row_end == beat_mark[MARK_ROW_END]);
        assert (out_epoch == beat_mark[MARK_EPOCH]);
      end

      // a trailer follows the last pixel of its view, with its own record
      if (trailer_beat) begin
        assert (after_last_q);
        assert (!out_row_end);
        assert (out_data[VIEW_W-1:0] == record_view_q);
        assert (out_data[VIEW_W+15:VIEW_W] == record_received_q);
        if (after_tracked_q) begin
          assert (tracked_beats_q == (PIX_W + 1)'(tracked_length_q) + 1'b1);
        end
      end
      if (out_valid && out_last) begin
        assert (record_owed_q);
      end
      if (rec_valid && rec_ready) begin
        assert (!record_owed_q || trailer_beat);
      end

      // output held under backpressure
      if (hold_q) begin
        assert (out_valid);
        assert (out_data == hold_data_q);
        assert (out_last == hold_last_q);
        assert (out_row_end == hold_row_end_q);
        assert (out_epoch == hold_epoch_q);
      end
    end
  end

endmodule
