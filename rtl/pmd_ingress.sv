// Input stream parser and view checker: headers, pixel tags, pad, cut, orphans and view records.
module pmd_ingress
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG           = PMD_CFG_DEFAULT,
    parameter type      raw_pixel_t   = logic,
    parameter type      view_record_t = logic
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // counter frames
    input  logic [CFG.BINS*COUNT_W-1:0] s_axis_tdata_i,
    input  logic                        s_axis_tuser_i,
    input  logic                        s_axis_tvalid_i,
    output logic                        s_axis_tready_o,

    // view control
    input  logic                       admit_i,
    input  logic [ pixel_width(CFG):0] pixels_per_view_i,
    input  logic [ pixel_width(CFG):0] row_pixels_i,
    input  logic [      TIMEOUT_W-1:0] close_timeout_i,
    input  logic                       header_epoch_i,
    input  logic                       header_new_calibration_i,
    input  logic                       header_row_modes_i,
    input  logic                       header_drift_clear_i,
    input  logic [DRIFT_COLUMNS_W-1:0] header_drift_left_i,
    input  logic [DRIFT_COLUMNS_W-1:0] header_drift_right_i,
    input  logic                       hold_header_i,
    output logic                       header_accept_o,
    output logic                       view_active_o,

    // pixels to the rate corrector
    output logic       pix_valid_o,
    input  logic       pix_ready_i,
    output raw_pixel_t pix_data_o,

    // view records to the packer
    output logic         rec_valid_o,
    input  logic         rec_ready_i,
    output view_record_t rec_data_o,

    // events
    output logic ev_view_o,
    output logic ev_orphan_o,
    output logic ev_cut_o,
    output logic ev_gap_o,
    output logic ev_truncated_o,
    output logic ev_overlong_o,
    output logic ev_flux_fault_o,
    output logic ev_row_wide_o
);

  localparam int unsigned PIX_W = pixel_width(CFG);
  localparam int unsigned ROW_PIXELS_W = column_width(CFG) + 1;
  localparam int unsigned RECEIVED_W = 16;
  localparam int unsigned HEADER_W = 64;
  localparam bit TWO_BEAT_HEADER = (CFG.BINS < 4);

  // BEAT DECODE
  logic [HEADER_W-1:0] header_word;
  logic [  VIEW_W-1:0] beat_view;
  logic [  FLUX_W-1:0] beat_flux;

  // the flux sits above the view number at BINS 4 and up, and in the next beat below
  assign header_word = HEADER_W'(s_axis_tdata_i);
  assign beat_view   = header_word[VIEW_W-1:0];
  assign beat_flux   = TWO_BEAT_HEADER ? header_word[FLUX_W-1:0] : header_word[VIEW_W+:FLUX_W];

  // VIEW STATE
  logic                             view_open_q;  // header accepted, record not yet pushed
  logic                             flux_wait_q;  // two-beat header waiting for its flux beat
  logic                             closing_q;  // pads to the count, then the record
  logic                             view_active_q;
  logic                             seen_header_q;
  logic       [         VIEW_W-1:0] view_q;
  logic       [         FLUX_W-1:0] flux_q;
  logic                             epoch_q;
  logic                             wide_q;  // ROW_PIXELS above ROW_MAX
  logic                             row_wide_q;  // wide with a neighbour mode on
  logic       [            PIX_W:0] remaining_q;  // pixels still owed to the view
  logic       [          PIX_W-1:0] index_q;
  logic       [          PIX_W-1:0] column_q;  // pixels left in the row after this one
  logic       [          PIX_W-1:0] row_last_q;
  logic       [   ROW_PIXELS_W-1:0] row_pixels_q;
  logic       [     RECEIVED_W-1:0] received_q;
  logic                             truncated_q;
  logic                             overlong_q;
  logic                             gap_q;
  logic                             flux_fault_q;
  logic                             new_calibration_q;
  logic                             drift_clear_q;
  logic       [DRIFT_COLUMNS_W-1:0] drift_left_q;
  logic       [DRIFT_COLUMNS_W-1:0] drift_right_q;
  logic       [DRIFT_COLUMNS_W-1:0] left_column_q;  // column from the row start, saturating
  logic       [      TIMEOUT_W-1:0] idle_count_q;

  // OUTPUT REGISTER
  logic                          pix_valid_q;
  raw_pixel_t                    pix_data_q;
  raw_pixel_t                    pix_data_d;
  logic                          out_free;
  logic                          last_pending;

  assign out_free = !pix_valid_q || pix_ready_i;
  // a header waits while the previous view's last pixel sits stalled in the output register
  assign last_pending = pix_valid_q && pix_data_q.tag.view_last && !pix_ready_i;

  // RECORD FIFO
  logic                         rec_push;
  logic                         rec_room;
  view_record_t                 rec_d;

  // CLASSIFY
  logic                         view_full;
  logic                         header_beat;
  logic                         pixel_beat;
  logic                         header_wants;
  logic                         header_accept;
  logic                         flux_take;
  logic                         flux_abort;
  logic                         pad_start;
  logic                         idle_fire;
  logic                         close_fire;
  logic                         pixel_admit;
  logic                         cut_take;
  logic                         orphan_take;
  logic                         pad_emit;
  logic                         emit;
  logic                         gap;
  logic                         flux_zero;
  logic                         wide;
  logic         [TIMEOUT_W-1:0] idle_next;
  logic                         air_reference;
  logic                         reference_left;
  logic                         reference_right;

  assign view_full = (remaining_q == '0);
  assign header_beat = s_axis_tvalid_i && s_axis_tuser_i && admit_i;
  assign pixel_beat = s_axis_tvalid_i && !s_axis_tuser_i && admit_i;

  assign header_wants = header_beat && !hold_header_i && !flux_wait_q && !last_pending;
  assign close_fire = view_open_q && !flux_wait_q && view_full && rec_room &&
      (closing_q || header_wants);
  assign header_accept = header_wants && (!view_open_q || close_fire);

  assign flux_take = TWO_BEAT_HEADER && flux_wait_q && pixel_beat;
  assign flux_abort = TWO_BEAT_HEADER && flux_wait_q && (header_beat || idle_fire);

  // a short view is padded even under a header hold, because the hold waits for the view to end
  assign pad_start = header_beat && view_open_q && !flux_wait_q && !closing_q && !view_full;

  // at or above, so that a timeout lowered under an idle view still closes it
  assign idle_next = (idle_count_q == '1) ? idle_count_q : idle_count_q + 1'b1;
  assign idle_fire = view_open_q && !closing_q && !s_axis_tvalid_i &&
      (idle_next >= close_timeout_i);

  assign pixel_admit = pixel_beat && view_open_q && !flux_wait_q && !closing_q && !view_full &&
      out_free;
  assign cut_take = pixel_beat && view_open_q && !flux_wait_q && !closing_q && view_full;
  assign orphan_take = pixel_beat && (!view_open_q || closing_q);
  assign pad_emit = view_open_q && closing_q && !view_full && out_free;
  assign emit = pixel_admit || pad_emit;

  assign gap = seen_header_q && (beat_view != view_q + 1'b1);
  assign flux_zero = (beat_flux == '0);
  assign wide = 32'(row_pixels_i) > CFG.ROW_MAX;

  // HANDSHAKE
  // Ready stays low without a beat, so that it never depends on TUSER while TVALID is low.
  always_comb begin
    s_axis_tready_o = 1'b0;
    if (admit_i && s_axis_tvalid_i) begin
      if (s_axis_tuser_i) begin
        s_axis_tready_o = header_wants && (!view_open_q || close_fire);
      end else if (flux_wait_q || !view_open_q || closing_q || view_full) begin
        s_axis_tready_o = 1'b1;
      end else begin
        s_axis_tready_o = out_free;
      end
    end
  end

  assign header_accept_o = header_accept;
  assign view_active_o   = view_active_q || header_accept;

  // REFERENCE COLUMNS
  // column_q counts the pixels left in the row, so c >= W - DRIFT.RIGHT is column_q < RIGHT, and
  // the left count only has to reach DRIFT.LEFT.
  assign reference_left = left_column_q < drift_left_q;
  assign reference_right = column_q < PIX_W'(drift_right_q);
  assign air_reference = reference_left || reference_right;

  // NEXT PIXEL
  // tag.seq is left 0, because the binning unit numbers the beats at its output.
  always_comb begin
    pix_data_d                = '0;
    pix_data_d.tag.index      = index_q;
    pix_data_d.tag.row_end    = (column_q == '0) || (remaining_q == 1);
    pix_data_d.tag.view_first = (index_q == '0);
    pix_data_d.tag.view_last  = (remaining_q == 1);
    pix_data_d.tag.epoch      = epoch_q;
    pix_data_d.tag.wide       = wide_q;
    pix_data_d.tag.flags      = '0;
    pix_data_d.flux           = flux_q;
    pix_data_d.row_pixels     = row_pixels_q;
    pix_data_d.air_reference      = air_reference;
    pix_data_d.drift_clear    = drift_clear_q && (index_q == '0);
    if (pad_emit) begin
      pix_data_d.tag.flags[FLAG_PADDED] = 1'b1;
      pix_data_d.count                  = '0;
    end else begin
      pix_data_d.count = s_axis_tdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pix_valid_q <= 1'b0;
    end else if (out_free) begin
      pix_valid_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      pix_data_q <= pix_data_d;
    end
  end

  assign pix_valid_o = pix_valid_q;
  assign pix_data_o  = pix_data_q;

  // VIEW CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_open_q       <= 1'b0;
      flux_wait_q       <= 1'b0;
      closing_q         <= 1'b0;
      view_active_q     <= 1'b0;
      seen_header_q     <= 1'b0;
      view_q            <= '0;
      flux_q            <= '0;
      epoch_q           <= 1'b0;
      wide_q            <= 1'b0;
      row_wide_q        <= 1'b0;
      remaining_q       <= '0;
      index_q           <= '0;
      column_q          <= '0;
      row_last_q        <= '0;
      row_pixels_q      <= '0;
      received_q        <= '0;
      truncated_q       <= 1'b0;
      overlong_q        <= 1'b0;
      gap_q             <= 1'b0;
      flux_fault_q      <= 1'b0;
      new_calibration_q <= 1'b0;
      drift_clear_q     <= 1'b0;
      drift_left_q      <= '0;
      drift_right_q     <= '0;
      left_column_q     <= '0;
      idle_count_q      <= '0;
    end else begin
      // idle timer
      if (s_axis_tvalid_i) begin
        idle_count_q <= '0;
      end else begin
        idle_count_q <= idle_next;
      end

      // close
      if (close_fire) begin
        view_open_q <= 1'b0;
        closing_q   <= 1'b0;
      end

      // start padding
      if (pad_start || (idle_fire && !flux_wait_q)) begin
        closing_q <= 1'b1;
        if (!view_full) begin
          truncated_q <= 1'b1;
        end
      end

      // flux beat or abandoned two-beat header
      if (flux_take) begin
        flux_wait_q  <= 1'b0;
        flux_q       <= flux_zero ? FLUX_W'(1) : beat_flux;
        flux_fault_q <= flux_zero;
      end
      if (flux_abort) begin
        flux_wait_q  <= 1'b0;
        closing_q    <= 1'b1;
        truncated_q  <= 1'b1;
        flux_fault_q <= 1'b1;
        flux_q       <= FLUX_W'(1);
      end

      // header
      if (header_accept) begin
        view_open_q       <= 1'b1;
        flux_wait_q       <= TWO_BEAT_HEADER;
        seen_header_q     <= 1'b1;
        view_q            <= beat_view;
        epoch_q           <= header_epoch_i;
        wide_q            <= wide;
        row_wide_q        <= wide && header_row_modes_i;
        remaining_q       <= pixels_per_view_i;
        index_q           <= '0;
        row_last_q        <= PIX_W'(row_pixels_i - 1'b1);
        column_q          <= PIX_W'(row_pixels_i - 1'b1);
        row_pixels_q      <= ROW_PIXELS_W'(row_pixels_i);
        received_q        <= '0;
        truncated_q       <= 1'b0;
        overlong_q        <= 1'b0;
        gap_q             <= gap;
        new_calibration_q <= header_new_calibration_i;
        drift_clear_q     <= header_drift_clear_i;
        drift_left_q      <= header_drift_left_i;
        drift_right_q     <= header_drift_right_i;
        left_column_q     <= '0;
        if (!TWO_BEAT_HEADER) begin
          flux_q       <= flux_zero ? FLUX_W'(1) : beat_flux;
          flux_fault_q <= flux_zero;
        end else begin
          flux_fault_q <= 1'b0;
        end
      end

      // pixel and pad emission
      if (emit) begin
        remaining_q <= remaining_q - 1'b1;
        index_q     <= index_q + 1'b1;
        column_q    <= (column_q == '0) ? row_last_q : column_q - 1'b1;
        if (column_q == '0) begin
          left_column_q <= '0;
        end else if (left_column_q != '1) begin
          left_column_q <= left_column_q + 1'b1;
        end
      end

      // received count
      if ((pixel_admit || cut_take) && (received_q != '1)) begin
        received_q <= received_q + 1'b1;
      end
      if (cut_take) begin
        overlong_q <= 1'b1;
      end

      // active until the last pixel is handed on
      if (header_accept) begin
        view_active_q <= 1'b1;
      end else if (pix_valid_q && pix_ready_i && pix_data_q.tag.view_last) begin
        view_active_q <= 1'b0;
      end
    end
  end

  // VIEW RECORDS
  always_comb begin
    rec_d                              = '0;
    rec_d.view                         = view_q;
    rec_d.received                     = received_q;
    rec_d.summary[SUM_TRUNCATED]       = truncated_q;
    rec_d.summary[SUM_OVERLONG]        = overlong_q;
    rec_d.summary[SUM_SEQ_GAP]         = gap_q;
    rec_d.summary[SUM_FLUX_FAULT]      = flux_fault_q;
    rec_d.summary[SUM_NEW_CALIBRATION] = new_calibration_q;
    rec_d.summary[SUM_ROW_WIDE]        = row_wide_q;
  end

  assign rec_push = close_fire;

  pmd_fifo #(
      .data_t(view_record_t),
      .DEPTH (4)
  ) u_record_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rec_push),
      .in_ready_o (rec_room),
      .in_data_i  (rec_d),
      .out_valid_o(rec_valid_o),
      .out_ready_i(rec_ready_i),
      .out_data_o (rec_data_o)
  );

  // EVENTS
  // The events leave unregistered, so that the counters and interrupt bits that they drive
  // change at the edge that ends the handshake, as a register read expects.
  assign ev_view_o       = header_accept;
  assign ev_orphan_o     = orphan_take;
  assign ev_cut_o        = cut_take;
  assign ev_gap_o        = header_accept && gap;
  assign ev_truncated_o  = close_fire && truncated_q;
  assign ev_overlong_o   = close_fire && overlong_q;
  assign ev_flux_fault_o = (header_accept && !TWO_BEAT_HEADER && flux_zero) ||
      (flux_take && flux_zero) || flux_abort;
  assign ev_row_wide_o   = header_accept && wide && header_row_modes_i;

  // ASSERTIONS
`ifndef SYNTHESIS
  pixel_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pix_valid_o && !pix_ready_i |=> pix_valid_o && $stable(
      pix_data_o
  ))
  else $error("pixel changed while stalled");

  record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_data_o
  ))
  else $error("view record changed while stalled");

  remaining_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(remaining_q) <= CFG.PIXELS_MAX)
  else $error("remaining count %0d above PIXELS_MAX", remaining_q);

  column_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) view_open_q |-> column_q <= row_last_q)
  else $error("column counter above the row length");

  row_wide_needs_wide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_wide_q |-> wide_q)
  else $error("ROW_WIDE marked on a view whose rows fit ROW_MAX");

  states_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (closing_q || flux_wait_q) |-> view_open_q && !(closing_q && flux_wait_q))
  else $error("closing or flux wait without an open view");

  no_emit_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) emit |-> view_open_q && !flux_wait_q)
  else $error("pixel emitted outside a view");

  no_pixel_when_inactive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !view_active_q |-> !pix_valid_q)
  else $error("pixel pending with no active view");

  header_closes_full_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_accept && view_open_q |-> view_full && rec_push)
  else $error("header accepted before its view was complete");

  record_never_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_push |-> rec_room)
  else $error("view record pushed into a full FIFO");

  beat_classified_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {pixel_admit, cut_take, orphan_take, flux_take}
  ))
  else $error("pixel beat taken two ways");

  pixel_beat_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tvalid_i && s_axis_tready_o && !s_axis_tuser_i |->
      pixel_admit || cut_take || orphan_take || flux_take)
  else $error("pixel beat accepted but not used");

  // VIEW ACCOUNTING
  // These counters follow each view from its header apart from the view registers above.
  logic                       record_owed;
  logic [            PIX_W:0] view_pixels;
  logic [            PIX_W:0] view_emitted;
  logic [     RECEIVED_W-1:0] view_beats;  // kept and cut beats
  logic [            PIX_W:0] view_row_pixels;
  logic                       pixel_stalled;
  logic                       link_pixel;
  logic                       beat_kept;
  logic                       pixel_offered;
  logic [            PIX_W:0] view_column;  // column of the next pixel, counted up
  logic                       view_clear;
  logic [DRIFT_COLUMNS_W-1:0] view_left;
  logic [DRIFT_COLUMNS_W-1:0] view_right;

  assign link_pixel = s_axis_tvalid_i && s_axis_tready_o && !s_axis_tuser_i;
  assign beat_kept = view_open_q && !flux_wait_q && !closing_q &&
      (32'(view_beats) < 32'(view_pixels));
  assign pixel_offered = pix_valid_o && !pixel_stalled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_owed     <= 1'b0;
      view_pixels     <= '0;
      view_emitted    <= '0;
      view_beats      <= '0;
      view_row_pixels <= '0;
      pixel_stalled   <= 1'b0;
      view_column     <= '0;
      view_clear      <= 1'b0;
      view_left       <= '0;
      view_right      <= '0;
    end else begin
      if (rec_push) begin
        record_owed <= 1'b0;
      end
      if (emit) begin
        view_emitted <= view_emitted + 1'b1;
        view_column  <= (view_column + 1'b1 == view_row_pixels) ? '0 : view_column + 1'b1;
      end
      if (link_pixel && view_open_q && !flux_wait_q && !closing_q && (view_beats != '1)) begin
        view_beats <= view_beats + 1'b1;
      end
      if (header_accept) begin
        record_owed     <= 1'b1;
        view_pixels     <= pixels_per_view_i;
        view_emitted    <= '0;
        view_beats      <= '0;
        view_row_pixels <= row_pixels_i;
        view_column     <= '0;
        view_clear      <= header_drift_clear_i;
        view_left       <= header_drift_left_i;
        view_right      <= header_drift_right_i;
      end
      pixel_stalled <= pix_valid_o && !pix_ready_i;
    end
  end

  record_follows_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_push |-> record_owed)
  else $error("view record without a header");

  header_follows_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_accept && record_owed |-> rec_push)
  else $error("header accepted before the record of the view before it");

  emission_within_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit |-> record_owed && !flux_wait_q && (view_emitted < view_pixels))
  else $error("pixel or pad emitted outside an open view or beyond its count");

  pixel_offered_in_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pixel_offered |-> record_owed)
  else $error("pixel offered after its view was closed");

  record_after_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_push |-> view_emitted == view_pixels)
  else $error("view record after %0d of %0d pixels", $sampled(view_emitted), $sampled(view_pixels));

  kept_beat_emitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_pixel && beat_kept |=> pixel_offered && !pix_data_o.tag.flags[FLAG_PADDED] &&
      (pix_data_o.count == $past(
      s_axis_tdata_i
  )))
  else $error("pixel beat of the view not emitted as taken");

  dropped_beat_not_emitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      link_pixel && !beat_kept |=> !pixel_offered || pix_data_o.tag.flags[FLAG_PADDED])
  else $error("cut, orphan or flux beat emitted as a pixel");

  dropped_beat_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tvalid_i && !s_axis_tuser_i && admit_i && !beat_kept |-> s_axis_tready_o)
  else $error("cut, orphan or flux beat held on the link");

  pixel_in_view_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit |-> (32'(pix_data_d.tag.index) == 32'(view_emitted)) &&
      (pix_data_d.tag.view_first == (view_emitted == '0)) &&
      (pix_data_d.tag.view_last == (view_emitted + 1'b1 == view_pixels)))
  else $error("pixel %0d of its view tagged out of order", $sampled(view_emitted));

  pixel_row_pixels :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit |-> pix_data_d.row_pixels == ROW_PIXELS_W'(view_row_pixels))
  else
    $error("pixel carries ROW_PIXELS %0d, its header %0d", pix_data_d.row_pixels, view_row_pixels);

  pixel_reference_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit |-> pix_data_d.air_reference == (32'(view_column) < 32'(view_left) ||
      32'(view_column) + 32'(view_right) >= 32'(view_row_pixels)))
  else $error("pixel at column %0d marked reference %0d", view_column, pix_data_d.air_reference);

  pixel_drift_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit |-> pix_data_d.drift_clear == (view_clear && view_emitted == '0))
  else
    $error("pixel %0d of its view carries drift clear %0d", view_emitted, pix_data_d.drift_clear);

  drift_clear_first_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pix_valid_o && pix_data_o.drift_clear |-> pix_data_o.tag.view_first)
  else $error("drift clear on pixel %0d of a view", pix_data_o.tag.index);

  record_counts_own_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_push |-> rec_d.received == view_beats)
  else $error("record counts %0d of %0d beats", $sampled(rec_d.received), $sampled(view_beats));

  ready_only_when_admitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tready_o |-> s_axis_tvalid_i && admit_i)
  else $error("input ready without a beat or with the ingress disabled");

  header_held_by_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tvalid_i && s_axis_tuser_i && hold_header_i |-> !s_axis_tready_o)
  else $error("header accepted during a header hold");

  // PROGRESS
  // A pixel beat waits only for the output register. A beat held for any other reason sees its
  // handshake or a pixel handed on within two cycles more than the longest output stall so far,
  // not counting the cycles in which a header hold or a low admit keeps it. The proof bounds
  // both stalls at 3 cycles.
  logic [31:0] pix_stall_run_q;
  logic [31:0] rec_stall_run_q;
  logic [31:0] stall_max_q;
  logic [31:0] stall_seen;
  logic [31:0] pixel_wait_q;
  logic [31:0] beat_gap_q;
  logic        pix_stalled;
  logic        rec_stalled;
  logic        beat_waiting;
  logic        pixel_waiting;
  logic        beat_gap_counted;
  logic        handed_on;

  assign pix_stalled = pix_valid_o && !pix_ready_i;
  assign rec_stalled = rec_valid_o && !rec_ready_i;
  assign beat_waiting = s_axis_tvalid_i && !s_axis_tready_o;
  assign pixel_waiting = beat_waiting && admit_i && !s_axis_tuser_i;
  assign beat_gap_counted = beat_waiting && admit_i && !(s_axis_tuser_i && hold_header_i);
  assign handed_on = pix_valid_o && pix_ready_i;

  always_comb begin
    stall_seen = stall_max_q;
    if (pix_stalled && pix_stall_run_q >= stall_seen) begin
      stall_seen = pix_stall_run_q + 1;
    end
    if (rec_stalled && rec_stall_run_q >= stall_seen) begin
      stall_seen = rec_stall_run_q + 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pix_stall_run_q <= '0;
      rec_stall_run_q <= '0;
      stall_max_q     <= '0;
      pixel_wait_q    <= '0;
      beat_gap_q      <= '0;
    end else begin
      pix_stall_run_q <= pix_stalled ? pix_stall_run_q + 1 : '0;
      rec_stall_run_q <= rec_stalled ? rec_stall_run_q + 1 : '0;
      stall_max_q     <= stall_seen;
      pixel_wait_q    <= pixel_waiting ? pixel_wait_q + 1 : '0;
      if (!beat_waiting || !admit_i || handed_on) begin
        beat_gap_q <= '0;
      end else if (beat_gap_counted) begin
        beat_gap_q <= beat_gap_q + 1;
      end
    end
  end

  pixel_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_waiting |-> pixel_wait_q < pix_stall_run_q + 1)
  else $error("pixel beat held for %0d cycles", pixel_wait_q + 1);

  beat_gap_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_gap_counted && !handed_on |-> beat_gap_q < stall_seen + 2)
  else $error("beat held %0d cycles with nothing handed on", beat_gap_q + 1);
`endif

endmodule
