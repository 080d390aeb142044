// Formal harness: calibration epochs of the view sequencer, with a free loader held to its contract.
module pmd_view_seq_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT,
    parameter bit LOADER_CONTRACT = 1'b1  // assume the loader's rules, for a free loader
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the register file
    input logic                                             load_request_i,
    input pmd_params_t                                      staged_params_i,
    input logic        [CFG.MATERIALS-1:0][OUT_SHIFT_W-1:0] staged_out_shift_i,
    input logic                                             staged_gains_i,

    // free loader outputs, held to the loader's contract below
    input logic                               busy_i,
    input logic                               done_i,
    input logic                               error_i,
    input logic                               lost_i,
    input pmd_select_t                        tables_i,
    input logic        [      CFG.GROUPS-1:0] map_mask_i,
    input logic                               hold_request_i,
    input logic                               write_valid_i,
    input pmd_table_e                         write_table_i,
    input logic                               write_copy_i,
    input logic        [group_width(CFG)-1:0] write_group_i,

    // free choices of the ingress and the pipeline
    input logic                             header_wanted_i,
    input logic                             pixel_in_wanted_i,
    input logic                             pixel_last_i,
    input logic                             pixel_out_wanted_i,
    input logic                             pixel_out_epoch_i,
    input logic                             pixel_merge_wanted_i,
    input logic                             pixel_merge_epoch_i,
    input logic signed [FLIGHT_DELTA_W-1:0] pixel_merge_delta_i,

    // to the loader
    output logic                         start_o,
    output pmd_select_t                  active_select_o,
    output logic        [CFG.GROUPS-1:0] active_mask_o,
    output logic                         calibrated_o,
    output logic                         hold_granted_o
);

  localparam int unsigned GROUPS = CFG.GROUPS;
  localparam int unsigned MATERIALS = CFG.MATERIALS;
  localparam int unsigned FLIGHT_W = $clog2(CFG.PIXELS_MAX + CFG.ROW_MAX) + 1;
  localparam int unsigned CHECK_W = FLIGHT_W + 2;

  // DESIGN UNDER PROOF
  logic                                                  view_q;
  logic                                                  view_epoch_q;
  logic        [1:0][     FLIGHT_W-1:0]                  flight_q;
  logic                                                  view_ends;
  logic                                                  start;
  logic                                                  hold_granted;
  logic                                                  header_accept;
  logic                                                  view_active;
  logic                                                  header_epoch;
  logic                                                  header_drift_clear;
  logic                                                  pixel_in;
  logic                                                  pixel_out;
  logic                                                  pixel_merge;
  pmd_select_t [1:0]                                     select;
  logic        [1:0][       GROUPS-1:0]                  group_mask;
  logic                                                  active_epoch;
  logic                                                  calibrated;
  logic                                                  pending;
  logic                                                  start_held;
  pmd_params_t [1:0]                                     params;
  logic        [1:0][    MATERIALS-1:0][OUT_SHIFT_W-1:0] out_shift;
  logic        [1:0]                                     gains;
  // outputs outside this proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                  new_calibration;
  logic                                                  hold_header;
  logic                                                  in_flight;
  logic                                                  ev_commit;
  /* verilator lint_on UNUSEDSIGNAL */

  pmd_view_seq #(
      .CFG(CFG)
  ) u_view_seq (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .load_request_i          (load_request_i),
      .staged_params_i         (staged_params_i),
      .staged_out_shift_i      (staged_out_shift_i),
      .staged_gains_i          (staged_gains_i),
      .load_start_o            (start),
      .load_busy_i             (busy_i),
      .load_done_i             (done_i),
      .load_error_i            (error_i),
      .load_lost_i             (lost_i),
      .load_tables_i           (tables_i),
      .load_map_mask_valid_i   (tables_i.map),
      .load_map_mask_i         (map_mask_i),
      .hold_request_i          (hold_request_i),
      .hold_granted_o          (hold_granted),
      .header_accept_i         (header_accept),
      .view_active_i           (view_active),
      .header_epoch_o          (header_epoch),
      .header_new_calibration_o(new_calibration),
      .header_drift_clear_o    (header_drift_clear),
      .hold_header_o           (hold_header),
      .pixel_in_i              (pixel_in),
      .pixel_in_epoch_i        (view_epoch_q),
      .pixel_out_i             (pixel_out),
      .pixel_out_epoch_i       (pixel_out_epoch_i),
      .pixel_merge_i           (pixel_merge),
      .pixel_merge_epoch_i     (pixel_merge_epoch_i),
      .pixel_merge_delta_i     (pixel_merge_delta_i),
      .params_o                (params),
      .select_o                (select),
      .out_shift_o             (out_shift),
      .gains_o                 (gains),
      .group_mask_o            (group_mask),
      .active_epoch_o          (active_epoch),
      .calibrated_o            (calibrated),
      .commit_pending_o        (pending),
      .start_held_o            (start_held),
      .in_flight_o             (in_flight),
      .ev_commit_o             (ev_commit)
  );

  // INGRESS AND PIPELINE
  // A header is taken only while no header hold is set, the block is calibrated and no
  // view is active, or in the cycle that hands on the last pixel of the active view.
  // Pixels enter only during a view and carry its epoch, and leave in any order. A block
  // of either epoch may be formed while its epoch has something in flight, from members that
  // are in flight. The count in flight stays below the counter's range, as the pipeline
  // holds far fewer.

  assign view_ends = pixel_in && pixel_last_i;
  assign pixel_in = pixel_in_wanted_i && view_q && (flight_q[view_epoch_q] != '1);
  assign header_accept = header_wanted_i && !hold_request_i && calibrated && (!view_q || view_ends);
  assign view_active = view_q || header_accept;
  assign pixel_out = pixel_out_wanted_i && (flight_q[pixel_out_epoch_i] != '0);

  logic signed [CHECK_W-1:0] merge_after;  // merged epoch's count with the block formed
  logic signed [CHECK_W-1:0] merge_next;  // and with this cycle's pixel in and beat out

  assign merge_after = signed'(CHECK_W'(flight_q[pixel_merge_epoch_i])) +
      CHECK_W'(pixel_merge_delta_i);
  assign merge_next = merge_after + CHECK_W'(pixel_in && view_epoch_q == pixel_merge_epoch_i) -
      CHECK_W'(pixel_out && pixel_out_epoch_i == pixel_merge_epoch_i);
  assign pixel_merge = pixel_merge_wanted_i && flight_q[pixel_merge_epoch_i] != '0 &&
      merge_after >= 1 && merge_next <= CHECK_W'((2 ** FLIGHT_W) - 1);

  always_comb begin
    assume (pixel_merge_delta_i >= -3 && pixel_merge_delta_i <= 1);
  end

  logic [1:0][FLIGHT_W-1:0] flight_next;

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      flight_next[e] = flight_q[e] + FLIGHT_W'(pixel_in && view_epoch_q == e[0]) -
          FLIGHT_W'(pixel_out && pixel_out_epoch_i == e[0]);
      if (pixel_merge && pixel_merge_epoch_i == e[0]) begin
        flight_next[e] = flight_next[e] + FLIGHT_W'(pixel_merge_delta_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_q       <= 1'b0;
      view_epoch_q <= 1'b0;
      flight_q     <= '0;
    end else begin
      if (header_accept) begin
        view_q       <= 1'b1;
        view_epoch_q <= header_epoch;
      end else if (view_ends) begin
        view_q <= 1'b0;
      end
      for (int unsigned e = 0; e < 2; e++) begin
        flight_q[e] <= flight_next[e];
      end
    end
  end

  // HISTORY
  // The solver takes this initial value as the first state, to hold reset in step 0.
  /* verilator lint_off PROCASSINIT */
  logic                     started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  pmd_select_t              active_select;
  logic        [GROUPS-1:0] active_mask;

  assign active_select = select[active_epoch];
  assign active_mask   = group_mask[active_epoch];

  pmd_select_t              active_select_q;
  logic        [GROUPS-1:0] active_mask_q;
  logic                     calibrated_q;
  logic                     epoch_q;
  logic                     between_q;  // no view was in progress
  logic                     committed_q;
  logic                     last_out_q;  // the old epoch's last pixel or block left
  logic                     merge_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_select_q <= '0;
      active_mask_q   <= '0;
      calibrated_q    <= 1'b0;
      epoch_q         <= 1'b0;
      between_q       <= 1'b0;
      committed_q     <= 1'b0;
      last_out_q      <= 1'b0;
      merge_q         <= 1'b0;
    end else begin
      active_select_q <= active_select;
      active_mask_q <= active_mask;
      calibrated_q <= calibrated;
      epoch_q <= active_epoch;
      between_q <= header_accept || !view_active;
      committed_q <= committed_q || (active_epoch != epoch_q);
      last_out_q <= flight_q[!active_epoch] != '0 && flight_next[!active_epoch] == '0 && !pending;
      merge_q <= pixel_merge;
    end
  end

  // LOADER CONTRACT
  // These are the rules that the loader proof shows for its outputs.
  localparam bit CONTRACT_ON = LOADER_CONTRACT;
  localparam bit CONTRACT_ASSUMED = 1'b1;

  `include "pmd_loader_contract.svh"

  assign contract_start        = start;
  assign contract_busy         = busy_i;
  assign contract_done         = done_i;
  assign contract_error        = error_i;
  assign contract_lost         = lost_i;
  assign contract_tables       = tables_i;
  assign contract_hold_request = hold_request_i;
  assign contract_hold_granted = hold_granted;
  assign contract_write_valid  = write_valid_i;
  assign contract_write_table  = write_table_i;
  assign contract_write_copy   = write_copy_i;
  assign contract_write_index  = write_group_i;
  assign contract_select       = active_select;
  assign contract_mask         = active_mask;
  assign contract_calibrated   = calibrated;

  // RECORD HISTORY
  pmd_select_t [1:0]                                 select_q;
  logic        [1:0][   GROUPS-1:0]                  mask_q;
  pmd_params_t [1:0]                                 params_q;
  logic        [1:0][MATERIALS-1:0][OUT_SHIFT_W-1:0] out_shift_q;
  logic        [1:0]                                 gains_q;
  pmd_params_t                                       staged_params_q;
  logic        [MATERIALS-1:0][OUT_SHIFT_W-1:0]      staged_out_shift_q;
  logic                                              staged_gains_q;
  logic                                              pending_q;
  logic                                              lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q           <= '0;
      mask_q             <= '0;
      params_q           <= '0;
      out_shift_q        <= '0;
      gains_q            <= '0;
      staged_params_q    <= '0;
      staged_out_shift_q <= '0;
      staged_gains_q     <= 1'b0;
      pending_q          <= 1'b0;
      lost_q             <= 1'b0;
    end else begin
      select_q           <= select;
      mask_q             <= group_mask;
      params_q           <= params;
      out_shift_q        <= out_shift;
      gains_q            <= gains;
      staged_params_q    <= staged_params_i;
      staged_out_shift_q <= staged_out_shift_i;
      staged_gains_q     <= staged_gains_i;
      pending_q          <= pending;
      lost_q             <= lost_i;
    end
  end

  // LIST RECORD
  // The epoch, both records and CALIBRATED as they were when the running list started, and
  // the staged values that it captured.
  logic                                         running_q;  // started, no result yet
  logic                                         refused_q;  // its error was in the last cycle
  logic                                         epoch_start_q;
  pmd_select_t [1:0]                            select_start_q;
  logic        [1:0][   GROUPS-1:0]             mask_start_q;
  pmd_params_t                                  params_start_q;  // of the active epoch
  logic        [MATERIALS-1:0][OUT_SHIFT_W-1:0] out_shift_start_q;
  logic                                         gains_start_q;
  pmd_params_t                                  params_staged_q;
  logic        [MATERIALS-1:0][OUT_SHIFT_W-1:0] out_shift_staged_q;
  logic                                         gains_staged_q;
  logic                                         calibrated_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q          <= 1'b0;
      refused_q          <= 1'b0;
      epoch_start_q      <= 1'b0;
      select_start_q     <= '0;
      mask_start_q       <= '0;
      params_start_q     <= '0;
      out_shift_start_q  <= '0;
      gains_start_q      <= 1'b0;
      params_staged_q    <= '0;
      out_shift_staged_q <= '0;
      gains_staged_q     <= 1'b0;
      calibrated_start_q <= 1'b0;
    end else begin
      refused_q <= running_q && error_i;
      if (start) begin
        running_q          <= 1'b1;
        epoch_start_q      <= active_epoch;
        select_start_q     <= select;
        mask_start_q       <= group_mask;
        params_start_q     <= params[active_epoch];
        out_shift_start_q  <= out_shift[active_epoch];
        gains_start_q      <= gains[active_epoch];
        params_staged_q    <= staged_params_i;
        out_shift_staged_q <= staged_out_shift_i;
        gains_staged_q     <= staged_gains_i;
        calibrated_start_q <= calibrated;
      end else if (done_i || error_i) begin
        running_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  assign start_o         = start;
  assign active_select_o = active_select;
  assign active_mask_o   = active_mask;
  assign calibrated_o    = calibrated;
  assign hold_granted_o  = hold_granted;

  // PROPERTIES
  logic [1:0] live;  // an epoch that is active or has a pixel in flight

  assign live[0] = (active_epoch == 1'b0) || (flight_q[0] != '0);
  assign live[1] = (active_epoch == 1'b1) || (flight_q[1] != '0);

  always_comb begin
    if (rst_ni && started_q) begin
      // the loader's own assumptions on the sequencer
      if (start) begin
        assert (!busy_i);
      end
      if (busy_i && (busy_q || start_q)) begin
        assert (active_select == active_select_q && active_mask == active_mask_q);
        assert (calibrated == calibrated_q);
      end
      if (hold_granted) begin
        assert (hold_request_i);
      end

      // no table copy of a live epoch is written
      if (write_valid_i && write_table_i != TABLE_COEF) begin
        for (int unsigned e = 0; e < 2; e++) begin
          if (live[e]) begin
            assert (select[e][(write_table_i == TABLE_PILEUP) ? 3'd4 : write_table_i] != write_copy_i);
          end
        end
      end

      // a group that a live map references is written only in the quiesced write pass
      if (write_valid_i && write_table_i == TABLE_COEF) begin
        for (int unsigned e = 0; e < 2; e++) begin
          if (live[e] && (write_group & group_mask[e]) != '0) begin
            assert (hold_request_i && granted_q && !view_active && flight_q == '0);
          end
        end
      end

      // the active epoch changes only between views, and the active view belongs to it
      if (active_epoch != epoch_q) begin
        assert (between_q);
      end
      if (view_q) begin
        assert (view_epoch_q == active_epoch);
      end

      // a commit without a calibrated set loads every table
      if (active_epoch != epoch_q && (!calibrated_q || !committed_q)) begin
        assert (tables_q.rate && tables_q.air && tables_q.bad && tables_q.map);
      end

      // a held START is captured as soon as the old epoch has drained
      assert (start == (start_held && !busy_i && !pending && flight_q[!active_epoch] == '0));
      if (last_out_q && start_held && !busy_i && !pending) begin
        assert (start);
      end

      // A list changes nothing while it runs or when it fails. A START gives the new epoch's
      // record the staged values and changes nothing else.
      if (busy_q && !done_q) begin
        assert (active_epoch == epoch_q && select == select_q && group_mask == mask_q);
        assert (params == params_q && out_shift == out_shift_q && gains == gains_q);
        assert (calibrated == (calibrated_q && !lost_q));
        assert (!pending);
      end
      if (start_q) begin
        assert (active_epoch == epoch_q && select == select_q && group_mask == mask_q);
        assert (params[active_epoch] == params_q[active_epoch]);
        assert (out_shift[active_epoch] == out_shift_q[active_epoch]);
        assert (gains[active_epoch] == gains_q[active_epoch]);
        assert (params[!active_epoch] == staged_params_q);
        assert (out_shift[!active_epoch] == staged_out_shift_q);
        assert (gains[!active_epoch] == staged_gains_q);
        assert (calibrated == calibrated_q && !pending);
      end
      if (pending && !pending_q) begin
        assert (done_q);
      end

      // a refused list, MODE_TABLE among its errors, leaves everything as at its start
      if (running_q || refused_q) begin
        assert (active_epoch == epoch_start_q && !pending);
        assert (select == select_start_q && group_mask == mask_start_q);
        assert (params[active_epoch] == params_start_q);
        assert (out_shift[active_epoch] == out_shift_start_q);
        assert (gains[active_epoch] == gains_start_q);
        assert (params[!active_epoch] == params_staged_q);
        assert (out_shift[!active_epoch] == out_shift_staged_q);
        assert (gains[!active_epoch] == gains_staged_q);
      end
      if (running_q) begin
        assert (calibrated == calibrated_start_q);
      end
      if (refused_q) begin
        assert (calibrated == (calibrated_start_q && !lost_q));
      end
    end
  end

  // HELPER INVARIANTS
  always_comb begin
    if (rst_ni && started_q) begin
      assert (flight_q == u_view_seq.in_flight_q);
      if (busy_i) begin
        assert (!pending && flight_q[!active_epoch] == '0);
      end
      if (pending && !calibrated) begin
        assert (tables_i.rate && tables_i.air && tables_i.bad && tables_i.map);
      end
      if (hold_request_i && granted_q) begin
        assert (!view_q && flight_q == '0);
      end
      if (u_view_seq.granted_q && hold_request_i) begin
        assert (!view_q && flight_q == '0 && !pending);
      end
      if (calibrated || view_q) begin
        assert (committed_q || active_epoch != epoch_q);
      end
      if (busy_i) begin
        assert (running_q);
      end
    end
  end

  // DRIFT CLEAR
  // A header's clear is checked in the next cycle, where a commit at the header's own edge has
  // become visible. Commits seen in the cycle after a header belong to that header.
  logic air_commit_seen;  // a commit that loaded AIR took effect at the last edge
  logic air_since_q;  // such commits since the cycle after the last header
  logic air_at_header_q;
  logic header_q;
  logic header_clear_q;

  assign air_commit_seen = active_epoch != epoch_q && tables_q.air;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      air_since_q     <= 1'b0;
      air_at_header_q <= 1'b0;
      header_q        <= 1'b0;
      header_clear_q  <= 1'b0;
    end else begin
      header_q <= header_accept;
      if (header_accept) begin
        air_since_q     <= 1'b0;
        air_at_header_q <= air_since_q || (air_commit_seen && !header_q);
        header_clear_q  <= header_drift_clear;
      end else begin
        air_since_q <= air_since_q || (air_commit_seen && !header_q);
      end
    end
  end

  always_comb begin
    if (rst_ni && started_q) begin
      if (header_q) begin
        assert (header_clear_q == (air_at_header_q || air_commit_seen));
      end
      assert (u_view_seq.drift_clear_q == (air_since_q || (air_commit_seen && !header_q)));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni && started_q) begin
      cover (header_q && header_clear_q && air_commit_seen);
      cover (header_q && header_clear_q && !air_commit_seen);
      cover (header_q && !header_clear_q && committed_q && active_epoch != epoch_q);
      cover (committed_q && active_epoch != epoch_q && view_q);
      cover (hold_granted && flight_q == '0);
      cover (start && committed_q);
      cover (write_valid_i && write_table_i == TABLE_COEF && (write_group & active_mask) != '0);
      for (int unsigned c = 0; c < 2; c++) begin
        cover (write_valid_i && write_table_i == TABLE_PILEUP && write_copy_i == c[0] &&
            flight_q[active_epoch] != '0 && committed_q);
      end
      cover (refused_q && calibrated && view_q);
      cover (pixel_merge && pixel_merge_delta_i == -3 && pixel_out &&
          pixel_out_epoch_i == pixel_merge_epoch_i);
      cover (pixel_merge && pixel_merge_delta_i == 1 && pixel_merge_epoch_i != active_epoch);
      cover (last_out_q && merge_q);
    end
  end

endmodule
