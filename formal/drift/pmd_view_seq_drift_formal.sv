// Formal harness: the drift clear that the view sequencer hands to each header.
module pmd_view_seq_drift_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                                             load_request_i,
    input pmd_params_t                                      staged_params_i,
    input logic        [CFG.MATERIALS-1:0][OUT_SHIFT_W-1:0] staged_out_shift_i,
    input logic                                             staged_gains_i,
    input logic                                             busy_i,
    input logic                                             done_i,
    input logic                                             error_i,
    input logic                                             lost_i,
    input pmd_select_t                                      tables_i,
    input logic                                             map_mask_valid_i,
    input logic        [                  CFG.GROUPS-1:0]   map_mask_i,
    input logic                                             hold_request_i,
    input logic                                             header_accept_i,
    input logic                                             view_active_i,
    input logic                                             pixel_in_i,
    input logic                                             pixel_in_epoch_i,
    input logic                                             pixel_out_i,
    input logic                                             pixel_out_epoch_i,
    input logic                                             pixel_merge_i,
    input logic                                             pixel_merge_epoch_i,
    input logic signed [              FLIGHT_DELTA_W-1:0]   pixel_merge_delta_i
);

  // DESIGN UNDER PROOF
  logic header_drift_clear;
  logic ev_commit;

  pmd_view_seq #(
      .CFG(CFG)
  ) u_view_seq (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .load_request_i          (load_request_i),
      .staged_params_i         (staged_params_i),
      .staged_out_shift_i      (staged_out_shift_i),
      .staged_gains_i          (staged_gains_i),
      .load_start_o            (),
      .load_busy_i             (busy_i),
      .load_done_i             (done_i),
      .load_error_i            (error_i),
      .load_lost_i             (lost_i),
      .load_tables_i           (tables_i),
      .load_map_mask_valid_i   (map_mask_valid_i),
      .load_map_mask_i         (map_mask_i),
      .hold_request_i          (hold_request_i),
      .hold_granted_o          (),
      .header_accept_i         (header_accept_i),
      .view_active_i           (view_active_i),
      .header_epoch_o          (),
      .header_new_calibration_o(),
      .header_drift_clear_o    (header_drift_clear),
      .hold_header_o           (),
      .pixel_in_i              (pixel_in_i),
      .pixel_in_epoch_i        (pixel_in_epoch_i),
      .pixel_out_i             (pixel_out_i),
      .pixel_out_epoch_i       (pixel_out_epoch_i),
      .pixel_merge_i           (pixel_merge_i),
      .pixel_merge_epoch_i     (pixel_merge_epoch_i),
      .pixel_merge_delta_i     (pixel_merge_delta_i),
      .params_o                (),
      .select_o                (),
      .out_shift_o             (),
      .gains_o                 (),
      .group_mask_o            (),
      .active_epoch_o          (),
      .calibrated_o            (),
      .commit_pending_o        (),
      .start_held_o            (),
      .in_flight_o             (),
      .ev_commit_o             (ev_commit)
  );

  // RESET
  // The solver takes this initial value as the first state, to hold reset in step 0 only.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  // AIR COMMITS SINCE THE LAST HEADER
  // A commit shows at ev_commit one cycle late, so each header is judged in the cycle after it.
  logic header_q;
  logic clear_q;
  logic air_q;
  logic air_commit;
  logic seen_q;  // AIR commit after the last header, up to two edges ago
  logic seen;

  assign air_commit = ev_commit && air_q;
  assign seen = !header_q && (seen_q || air_commit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_q <= 1'b0;
      clear_q  <= 1'b0;
      air_q    <= 1'b0;
      seen_q   <= 1'b0;
    end else begin
      header_q <= header_accept_i;
      clear_q  <= header_drift_clear;
      air_q    <= tables_i.air;
      seen_q   <= seen;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // a header clears exactly when an AIR commit took effect since the header before it,
      // its own edge included
      if (header_q) begin
        assert (clear_q == (seen_q || air_commit));
      end
      assert (u_view_seq.drift_clear_q == seen);
    end
  end

  // REACHED CASES
  always_comb begin
    if (rst_ni) begin
      cover (header_q && clear_q && !air_commit);
      cover (header_q && clear_q && air_commit && !seen_q);
      cover (header_q && !clear_q && ev_commit);
    end
  end

endmodule
