// Calibration epochs, load admission and commit at view boundaries.
module pmd_view_seq
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG        = PMD_CFG_DEFAULT,
    parameter type      gain_set_t = logic
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // load request and staging
    input  logic                                             load_request_i,
    input  pmd_params_t                                      staged_params_i,
    input  logic        [CFG.MATERIALS-1:0][OUT_SHIFT_W-1:0] staged_out_shift_i,
    input  gain_set_t                                        staged_gains_i,
    output logic                                             load_start_o,

    // loader
    input logic                         load_busy_i,
    input logic                         load_done_i,
    input logic                         load_error_i,
    input logic                         load_lost_i,
    input pmd_select_t                  load_tables_i,
    input logic                         load_map_mask_valid_i,
    input logic        [CFG.GROUPS-1:0] load_map_mask_i,

    // quiesced list
    input  logic hold_request_i,
    output logic hold_granted_o,

    // ingress
    input  logic header_accept_i,
    input  logic view_active_i,
    output logic header_epoch_o,
    output logic header_new_calibration_o,
    output logic header_drift_clear_o,
    output logic hold_header_o,

    // pixels in flight
    input logic                             pixel_in_i,
    input logic                             pixel_in_epoch_i,
    input logic                             pixel_out_i,
    input logic                             pixel_out_epoch_i,
    input logic                             pixel_merge_i,
    input logic                             pixel_merge_epoch_i,
    input logic signed [FLIGHT_DELTA_W-1:0] pixel_merge_delta_i,

    // epoch records
    output pmd_params_t [1:0]                                     params_o,
    output pmd_select_t [1:0]                                     select_o,
    output logic        [1:0][CFG.MATERIALS-1:0][OUT_SHIFT_W-1:0] out_shift_o,
    output gain_set_t   [1:0]                                     gains_o,
    output logic        [1:0][   CFG.GROUPS-1:0]                  group_mask_o,
    output logic                                                  active_epoch_o,

    // status
    output logic calibrated_o,
    output logic commit_pending_o,
    output logic start_held_o,
    output logic in_flight_o,
    output logic ev_commit_o
);

  // SIZES
  localparam int unsigned MATERIALS = CFG.MATERIALS;
  localparam int unsigned GROUPS = CFG.GROUPS;
  // One view counts at most its PIXELS_MAX pixels and the ROW_MAX / 2 - 1 blocks formed past its
  // end. The spare bit covers the views behind it, which the pipeline depth keeps far smaller.
  localparam int unsigned FLIGHT_W = $clog2(CFG.PIXELS_MAX + CFG.ROW_MAX) + 1;
  localparam int unsigned STEP_W = FLIGHT_DELTA_W + 1;  // one cycle's change, +2 to -4

  // EPOCH RECORDS
  pmd_params_t [1:0]                                 params_q;
  pmd_select_t [1:0]                                 select_q;
  logic        [1:0][MATERIALS-1:0][OUT_SHIFT_W-1:0] out_shift_q;
  gain_set_t   [1:0]                                 gains_q;
  logic        [1:0][   GROUPS-1:0]                  mask_q;

  // CONTROL STATE
  logic                                              epoch_q;
  logic                                              calibrated_q;
  logic                                              pending_q;
  logic                                              held_q;
  logic                                              new_calibration_q;
  logic                                              drift_clear_q;  // AIR since the last header
  logic                                              hold_seen_q;
  logic                                              granted_q;
  logic                                              commit_q;
  logic        [1:0][ FLIGHT_W-1:0]                  in_flight_q;

  logic                                              shadow;
  logic                                              start;
  logic                                              commit;
  logic                                              shadow_drained;

  assign shadow = !epoch_q;
  assign shadow_drained = in_flight_q[shadow] == '0;
  assign start = held_q && !load_busy_i && !load_done_i && !pending_q && shadow_drained;
  assign commit = pending_q && (header_accept_i || !view_active_i);

  // LOAD ADMISSION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= load_request_i || (held_q && !start);
    end
  end

  // COMMIT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q           <= 1'b0;
      calibrated_q      <= 1'b0;
      pending_q         <= 1'b0;
      new_calibration_q <= 1'b0;
      commit_q          <= 1'b0;
    end else begin
      commit_q <= commit;
      if (load_done_i) begin
        pending_q <= 1'b1;
      end else if (commit) begin
        pending_q <= 1'b0;
      end

      if (commit) begin
        epoch_q           <= shadow;
        calibrated_q      <= 1'b1;
        new_calibration_q <= !header_accept_i;
      end else if (header_accept_i) begin
        new_calibration_q <= 1'b0;
      end

      if (load_lost_i) begin
        calibrated_q <= 1'b0;
      end
    end
  end

  // DRIFT CLEAR
  // A commit in the edge of a header counts for that header, through the output below.
  logic air_commit;

  assign air_commit = commit && load_tables_i.air;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drift_clear_q <= 1'b0;
    end else if (header_accept_i) begin
      drift_clear_q <= 1'b0;
    end else if (air_commit) begin
      drift_clear_q <= 1'b1;
    end
  end

  // The shadow record takes the staged values at the start of a list, because no
  // pixel of the shadow epoch is in flight then and none can enter before the commit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      params_q    <= '0;
      select_q    <= '0;
      out_shift_q <= '0;
      gains_q     <= '0;
      mask_q      <= '0;
    end else begin
      if (start) begin
        params_q[shadow]    <= staged_params_i;
        out_shift_q[shadow] <= staged_out_shift_i;
        gains_q[shadow]     <= staged_gains_i;
      end
      if (commit) begin
        select_q[shadow] <= select_q[epoch_q] ^ load_tables_i;
        mask_q[shadow]   <= load_map_mask_valid_i ? load_map_mask_i : mask_q[epoch_q];
      end
    end
  end

  // PIXELS IN FLIGHT
  // A cycle's change of each epoch is the pixel taken in, the beat sent and the merge delta of a
  // formed block, each counted for its own epoch only.
  logic signed [STEP_W-1:0] flight_step[2];

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      flight_step[e] = STEP_W'(pixel_in_i && pixel_in_epoch_i == e[0]) -
          STEP_W'(pixel_out_i && pixel_out_epoch_i == e[0]);
      if (pixel_merge_i && pixel_merge_epoch_i == e[0]) begin
        flight_step[e] = flight_step[e] + STEP_W'(pixel_merge_delta_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        in_flight_q[e] <= in_flight_q[e] + FLIGHT_W'(flight_step[e]);
      end
    end
  end

  // QUIESCED HOLD
  // The grant waits one cycle after the hold rises so that a header accepted in
  // that cycle is seen as an active view.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_seen_q <= 1'b0;
      granted_q   <= 1'b0;
    end else begin
      hold_seen_q <= hold_request_i;
      granted_q   <= hold_request_i && hold_seen_q && !view_active_i && !pending_q &&
          (in_flight_q == '0) && !pixel_in_i;
    end
  end

  // OUTPUTS
  assign load_start_o             = start;
  assign hold_granted_o           = granted_q && hold_request_i;
  assign header_epoch_o           = epoch_q ^ pending_q;
  assign header_new_calibration_o = new_calibration_q || pending_q;
  assign header_drift_clear_o     = drift_clear_q || (pending_q && load_tables_i.air);
  assign hold_header_o            = hold_request_i;
  assign params_o                 = params_q;
  assign select_o                 = select_q;
  assign out_shift_o              = out_shift_q;
  assign gains_o                  = gains_q;
  assign group_mask_o             = mask_q;
  assign active_epoch_o           = epoch_q;
  assign calibrated_o             = calibrated_q;
  assign commit_pending_o         = pending_q;
  assign start_held_o             = held_q;
  assign in_flight_o              = in_flight_q != '0;
  assign ev_commit_o              = commit_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_start_o |-> !load_busy_i && !pending_q && in_flight_q[shadow] == '0);

  a_commit_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit |-> !load_busy_i && (header_accept_i || !view_active_i));

  a_done_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_done_i |-> !pending_q);

  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_done_i && load_error_i));

  a_in_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_in_i |-> in_flight_q[pixel_in_epoch_i] != '1);

  a_out_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_out_i && !(pixel_in_i && pixel_in_epoch_i == pixel_out_epoch_i) |->
      in_flight_q[pixel_out_epoch_i] != '0);

  // next count of each epoch, two bits wider so that a wrap shows
  localparam int unsigned CHECK_W = FLIGHT_W + 2;
  localparam logic signed [CHECK_W-1:0] FLIGHT_MAX = CHECK_W'((2 ** FLIGHT_W) - 1);

  logic signed [CHECK_W-1:0] flight_next[2];
  logic signed [CHECK_W-1:0] merge_after;  // merged epoch's count with the block formed

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      flight_next[e] = signed'(CHECK_W'(in_flight_q[e])) + CHECK_W'(flight_step[e]);
    end
    merge_after = signed'(CHECK_W'(in_flight_q[pixel_merge_epoch_i])) + CHECK_W'(pixel_merge_delta_i);
  end

  a_sum_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_next[0] >= 0 && flight_next[1] >= 0);

  a_sum_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flight_next[0] <= FLIGHT_MAX && flight_next[1] <= FLIGHT_MAX);

  // The pixels that a block absorbs are in flight when it is formed. A block formed only from
  // positions past the view absorbs none and finds the view's last pixel still counted, because
  // only the view's last block absorbs it. A merge that lifted a drained epoch would let a list
  // start under a block of that epoch.
  a_merge_members_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_merge_i |-> in_flight_q[pixel_merge_epoch_i] != '0 && merge_after >= 1);

  a_merge_delta_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_merge_i |-> pixel_merge_delta_i >= -3 && pixel_merge_delta_i <= 1);

  a_shadow_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_busy_i && !pending_q |-> !(pixel_in_i && pixel_in_epoch_i == shadow) &&
      !(pixel_merge_i && pixel_merge_epoch_i == shadow));

  a_grant_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_granted_o |-> !view_active_i && !pending_q);

  a_epoch_between_views :
  assert property (@(posedge clk_i) disable iff (!rst_ni) epoch_q != $past(
      epoch_q
  ) |-> $past(
      header_accept_i || !view_active_i
  ));

  a_first_commit_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit && !calibrated_q |->
      load_tables_i.rate && load_tables_i.air && load_tables_i.bad && load_tables_i.map);

  // Neither a running list nor one that ends in an error (MODE_TABLE included) changes an
  // epoch record or leaves a commit pending.
  a_list_keeps_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (load_error_i || (load_busy_i && !load_done_i)) |=> !pending_q && $stable(epoch_q) &&
      $stable(select_q) && $stable(mask_q) && $stable(params_q) && $stable(out_shift_q) &&
      $stable(gains_q));

  a_list_keeps_calibrated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_busy_i && !load_done_i |=> calibrated_q == $past(calibrated_q && !load_lost_i));

  pmd_params_t                                 active_params;
  logic        [MATERIALS-1:0][OUT_SHIFT_W-1:0] active_out_shift;
  gain_set_t                                   active_gains;

  assign active_params    = params_q[epoch_q];
  assign active_out_shift = out_shift_q[epoch_q];
  assign active_gains     = gains_q[epoch_q];

  a_start_captures :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_start_o |=> $stable(epoch_q) && $stable(select_q) && $stable(mask_q) &&
      $stable(calibrated_q) && !pending_q && $stable(active_params) &&
      $stable(active_out_shift) && $stable(active_gains) &&
      params_q[shadow] == $past(staged_params_i) &&
      out_shift_q[shadow] == $past(staged_out_shift_i) &&
      gains_q[shadow] == $past(staged_gains_i));

  a_pending_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q && !$past(pending_q) |-> $past(load_done_i));

  logic active_pileup;
  logic next_pileup;

  assign active_pileup = select_q[epoch_q].pileup;
  assign next_pileup   = active_pileup ^ load_tables_i.pileup;

  a_pileup_select_derived :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit |=> active_pileup == $past(next_pileup));

  a_shadow_drained_while_loading :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_busy_i && !pending_q |-> in_flight_q[shadow] == '0);

  a_no_header_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_request_i |-> !header_accept_i);

  a_hold_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_request_i && granted_q |-> in_flight_q == '0 && !view_active_i);

  // A held START is captured in the cycle after the last pixel or block of the old epoch leaves.
  a_start_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_flight_q[shadow] != '0 && flight_next[shadow] == 0 && !pending_q
      ##1 held_q && !load_busy_i && !pending_q |-> load_start_o);

  // A header clears exactly when an AIR commit took effect since the header before it, its own
  // edge included. The commits are taken from ev_commit_o, which shows them a cycle late, so each
  // header is judged in the cycle after it.
  logic clear_header_q;
  logic clear_flag_q;
  logic clear_air_q;
  logic clear_seen_q;
  logic clear_air_commit;

  assign clear_air_commit = ev_commit_o && clear_air_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_header_q <= 1'b0;
      clear_flag_q   <= 1'b0;
      clear_air_q    <= 1'b0;
      clear_seen_q   <= 1'b0;
    end else begin
      clear_header_q <= header_accept_i;
      clear_flag_q   <= header_drift_clear_o;
      clear_air_q    <= load_tables_i.air;
      clear_seen_q   <= !clear_header_q && (clear_seen_q || clear_air_commit);
    end
  end

  a_drift_clear_of_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_header_q |-> clear_flag_q == (clear_seen_q || clear_air_commit));

  // an epoch drains only at an output beat, never at a merge
  for (genvar e = 0; e < 2; e++) begin : g_drain
    a_drain_by_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_flight_q[e] != '0 && flight_next[e] == 0 |-> pixel_out_i && pixel_out_epoch_i == 1'(e));
  end
`endif

endmodule
