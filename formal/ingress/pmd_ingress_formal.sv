// Formal harness: view accounting of the ingress against a view tracker of its own.
`include "pmd_ingress_env.svh"

module pmd_ingress_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    `PMD_INGRESS_INPUTS
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned DATA_W = BINS * COUNT_W;
  localparam int unsigned RECEIVED_W = 16;
  localparam int unsigned HEADER_W = 64;
  localparam bit TWO_BEAT_HEADER = (BINS < 4);
  localparam logic [PIX_W:0] PIXELS_MAX = (PIX_W + 1)'(CFG.PIXELS_MAX);

  // DESIGN UNDER PROOF
  // Its status and event outputs are outside this proof.
  `PMD_INGRESS_OUTPUTS_T

  ingress_outputs_t dut;

  `PMD_INGRESS_UNIT(pmd_ingress, u_ingress, dut)

  // The record is checked where it enters the record FIFO, because the FIFO lets it leave at any
  // time after the close.
  logic         record_push;
  view_record_t record_pushed;

  assign record_push   = u_ingress.rec_push;
  assign record_pushed = u_ingress.rec_d;

  // ENVIRONMENT
  // The registers only ever hold legal view sizes, and every other input is free in every cycle.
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
    assume (pixels_per_view_i >= 1 && pixels_per_view_i <= PIXELS_MAX);
    assume (row_pixels_i >= 1 && row_pixels_i <= PIXELS_MAX);
  end

  // LINK EVENTS
  logic [HEADER_W-1:0] header_word;
  logic [  VIEW_W-1:0] beat_view;
  logic [  FLUX_W-1:0] beat_flux;
  logic                header_presented;
  logic                header_taken;
  logic                pixel_presented;
  logic                pixel_taken;

  assign header_word = HEADER_W'(s_axis_tdata_i);
  assign beat_view = header_word[VIEW_W-1:0];
  assign beat_flux = TWO_BEAT_HEADER ? header_word[FLUX_W-1:0] : header_word[VIEW_W+:FLUX_W];
  assign header_presented = s_axis_tvalid_i && s_axis_tuser_i && admit_i;
  assign header_taken = s_axis_tvalid_i && dut.s_axis_tready && s_axis_tuser_i;
  assign pixel_presented = s_axis_tvalid_i && !s_axis_tuser_i && admit_i;
  assign pixel_taken = s_axis_tvalid_i && dut.s_axis_tready && !s_axis_tuser_i;

  // VIEW TRACKER
  logic                            open_q;  // header taken, record not yet pushed
  logic                            flux_wait_q;
  logic                            closing_q;  // pads to the count, then the record
  logic         [         PIX_W:0] view_pixels_q;
  logic         [         PIX_W:0] kept_q;  // pixel beats taken into the view
  logic         [         PIX_W:0] offered_q;  // pixels and pads offered at the output
  logic         [       PIX_W-1:0] column_q;
  logic         [       PIX_W-1:0] row_last_q;
  logic         [ROW_PIXELS_W-1:0] row_pixels_q;
  logic                            row_wide_q;  // wide with a neighbour mode on
  logic         [  RECEIVED_W-1:0] received_q;
  logic                            cut_seen_q;
  logic                            pad_seen_q;
  logic         [      VIEW_W-1:0] view_q;
  logic         [      FLUX_W-1:0] flux_q;
  logic                            epoch_q;
  logic         [   TIMEOUT_W-1:0] idle_q;
  logic                            kept_last_q;  // a pixel beat was taken into the view last cycle
  logic         [      DATA_W-1:0] kept_data_q;
  logic                            pad_allowed_q;  // the view was closing last cycle

  // DRIFT FIELDS OF THE VIEW
  localparam int unsigned LEFT_COLUMN_MAX = (1 << DRIFT_COLUMNS_W) - 1;  // the ingress count saturates

  logic                       drift_clear_q;
  logic [DRIFT_COLUMNS_W-1:0] drift_left_q;
  logic [DRIFT_COLUMNS_W-1:0] drift_right_q;

  // OUTPUT PORT HISTORY
  logic                            pix_stalled_q;
  raw_pixel_t                      pix_data_q;
  logic                            rec_stalled_q;
  view_record_t                    rec_data_q;

  // BEAT CLASSES
  logic         [   TIMEOUT_W-1:0] idle_run;
  logic                            idle_expired;
  logic                            in_view;
  logic                            flux_taken;
  logic                            kept;
  logic                            cut;
  logic                            flux_abort;
  logic                            close_request;
  logic                            offer;
  logic                            offer_pad;
  logic         [         PIX_W:0] offered_total;
  logic                            pad_total;

  // consecutive cycles with TVALID low, this one included
  assign idle_run = (idle_q == '1) ? idle_q : idle_q + 1'b1;
  assign idle_expired = !s_axis_tvalid_i && (idle_run >= close_timeout_i);

  assign in_view = open_q && !flux_wait_q && !closing_q;
  assign flux_taken = TWO_BEAT_HEADER && open_q && flux_wait_q && pixel_taken;
  assign kept = in_view && pixel_taken && (kept_q < view_pixels_q);
  assign cut = in_view && pixel_taken && (kept_q >= view_pixels_q);
  assign flux_abort = TWO_BEAT_HEADER && open_q && flux_wait_q &&
      (header_presented || idle_expired);
  assign close_request = in_view &&
      ((header_presented && (kept_q < view_pixels_q)) || idle_expired);

  assign offer = dut.pix_valid && !pix_stalled_q;
  assign offer_pad = offer && dut.pix_data.tag.flags[FLAG_PADDED];
  assign offered_total = offered_q + (PIX_W + 1)'(offer);
  assign pad_total = pad_seen_q || offer_pad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      flux_wait_q   <= 1'b0;
      closing_q     <= 1'b0;
      view_pixels_q <= '0;
      kept_q        <= '0;
      offered_q     <= '0;
      column_q      <= '0;
      row_last_q    <= '0;
      row_pixels_q  <= '0;
      row_wide_q    <= 1'b0;
      received_q    <= '0;
      cut_seen_q    <= 1'b0;
      pad_seen_q    <= 1'b0;
      view_q        <= '0;
      flux_q        <= '0;
      epoch_q       <= 1'b0;
      idle_q        <= '0;
      kept_last_q   <= 1'b0;
      kept_data_q   <= '0;
      pad_allowed_q <= 1'b0;
      drift_clear_q <= 1'b0;
      drift_left_q  <= '0;
      drift_right_q <= '0;
      pix_stalled_q <= 1'b0;
      pix_data_q    <= '0;
      rec_stalled_q <= 1'b0;
      rec_data_q    <= '0;
    end else begin
      // idle run
      idle_q <= s_axis_tvalid_i ? '0 : idle_run;

      // close
      if (record_push) begin
        open_q    <= 1'b0;
        closing_q <= 1'b0;
      end
      if (close_request) begin
        closing_q <= 1'b1;
      end

      // flux
      if (flux_taken) begin
        flux_wait_q <= 1'b0;
        flux_q      <= (beat_flux == '0) ? FLUX_W'(1) : beat_flux;
      end
      if (flux_abort) begin
        flux_wait_q <= 1'b0;
        closing_q   <= 1'b1;
        flux_q      <= FLUX_W'(1);
      end

      // pixel beats
      if (kept) begin
        kept_q <= kept_q + 1'b1;
      end
      if ((kept || cut) && (received_q != '1)) begin
        received_q <= received_q + 1'b1;
      end
      if (cut) begin
        cut_seen_q <= 1'b1;
      end
      kept_last_q   <= kept;
      kept_data_q   <= s_axis_tdata_i;
      pad_allowed_q <= closing_q;

      // output beats
      if (offer) begin
        offered_q  <= offered_q + 1'b1;
        column_q   <= (column_q == row_last_q) ? '0 : column_q + 1'b1;
        pad_seen_q <= pad_seen_q || offer_pad;
      end

      // header, after the close of the view before it
      if (header_taken) begin
        open_q        <= 1'b1;
        flux_wait_q   <= TWO_BEAT_HEADER;
        closing_q     <= 1'b0;
        view_pixels_q <= pixels_per_view_i;
        kept_q        <= '0;
        offered_q     <= '0;
        column_q      <= '0;
        row_last_q    <= PIX_W'(row_pixels_i - 1'b1);
        row_pixels_q  <= ROW_PIXELS_W'(row_pixels_i);
        row_wide_q    <= 32'(row_pixels_i) > CFG.ROW_MAX && header_row_modes_i;
        received_q    <= '0;
        cut_seen_q    <= 1'b0;
        pad_seen_q    <= 1'b0;
        view_q        <= beat_view;
        epoch_q       <= header_epoch_i;
        drift_clear_q <= header_drift_clear_i;
        drift_left_q  <= header_drift_left_i;
        drift_right_q <= header_drift_right_i;
        if (!TWO_BEAT_HEADER) begin
          flux_q <= (beat_flux == '0) ? FLUX_W'(1) : beat_flux;
        end
      end

      // port history
      pix_stalled_q <= dut.pix_valid && !pix_ready_i;
      pix_data_q    <= dut.pix_data;
      rec_stalled_q <= dut.rec_valid && !rec_ready_i;
      rec_data_q    <= dut.rec_data;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && started_q) begin
      // handshakes
      if (pix_stalled_q) begin
        assert (dut.pix_valid && dut.pix_data == pix_data_q);
      end
      if (rec_stalled_q) begin
        assert (dut.rec_valid && dut.rec_data == rec_data_q);
      end
      assert (!dut.s_axis_tready || (s_axis_tvalid_i && admit_i));
      assert (!(s_axis_tvalid_i && s_axis_tuser_i && hold_header_i && dut.s_axis_tready));
      assert (dut.header_accept == header_taken);

      // dropped and flux beats are taken at once
      if (pixel_presented && (!open_q || closing_q || flux_wait_q || kept_q >= view_pixels_q)) begin
        assert (dut.s_axis_tready);
      end

      // a header closes the view before it
      if (header_taken && open_q) begin
        assert (record_push);
      end

      // one record a header, after exactly PPV pixels and pads
      if (record_push) begin
        assert (open_q && !flux_wait_q);
        assert (u_ingress.rec_room);
        assert (offered_total == view_pixels_q);
        assert (record_pushed.view == view_q);
        assert (record_pushed.received == received_q);
        assert (record_pushed.summary[SUM_TRUNCATED] == pad_total);
        assert (record_pushed.summary[SUM_OVERLONG] == cut_seen_q);
        assert (record_pushed.summary[SUM_ROW_WIDE] == row_wide_q);
      end

      // only pixels taken into the view leave, in order, and pads only while closing
      if (kept_last_q) begin
        assert (offer && !offer_pad);
      end
      if (offer) begin
        assert (open_q && !flux_wait_q);
        assert (offered_q < view_pixels_q);
        assert (dut.pix_data.tag.index == offered_q[PIX_W-1:0]);
        assert (dut.pix_data.tag.view_first == (offered_q == '0));
        assert (dut.pix_data.tag.view_last == (offered_total == view_pixels_q));
        assert (dut.pix_data.tag.row_end == ((column_q == row_last_q) ||
                                             (offered_total == view_pixels_q)));
        assert (dut.pix_data.tag.epoch == epoch_q);
        assert (dut.pix_data.tag.seq == '0);
        assert (dut.pix_data.flux == flux_q);
        assert (dut.pix_data.row_pixels == row_pixels_q);
        assert (dut.pix_data.air_reference == (32'(column_q) < 32'(drift_left_q) ||
                                           32'(column_q) + 32'(drift_right_q) > 32'(row_last_q)));
        assert (dut.pix_data.drift_clear == (drift_clear_q && offered_q == '0));
        if (offer_pad) begin
          assert (pad_allowed_q);
          assert (dut.pix_data.tag.flags == FLAG_W'(1 << FLAG_PADDED));
          assert (dut.pix_data.count == '0);
        end else begin
          assert (kept_last_q && !pad_seen_q);
          assert (dut.pix_data.tag.flags == '0);
          assert (dut.pix_data.count == kept_data_q);
        end
      end
    end
  end

  // REACHED CASES
  // Each case must be reachable from reset, so that no property above holds only vacuously.
  always_comb begin
    if (rst_ni && started_q) begin
      cover (header_taken && record_push);
      cover (record_push && pad_total && kept_q != '0);
      cover (record_push && pad_total && kept_q == '0);
      cover (record_push && cut_seen_q);
      cover (record_push && !pad_total && !s_axis_tvalid_i);
      cover (pixel_taken && !open_q);
      cover (pixel_taken && closing_q);
      cover (offer && !offer_pad && dut.pix_data.tag.row_end && !dut.pix_data.tag.view_last);
      cover (pix_stalled_q && dut.pix_data.tag.flags[FLAG_PADDED]);
      cover (rec_stalled_q && u_ingress.u_record_fifo.count_q == 3'd4);
      cover (s_axis_tvalid_i && s_axis_tuser_i && !dut.s_axis_tready && !closing_q && open_q &&
             !flux_wait_q && !hold_header_i && admit_i);
    end
  end

  // INDUCTION INVARIANTS
  // These tie the ingress registers to the tracker, so that the induction step starts only from
  // states that the reset can reach. Each is proven with the properties above.
  logic [PIX_W-1:0] column_next;

  assign column_next = !offer ? column_q : (column_q == row_last_q) ? '0 : column_q + 1'b1;

  always_comb begin
    if (rst_ni && started_q) begin
      assert (u_ingress.view_open_q == open_q);
      assert (u_ingress.flux_wait_q == flux_wait_q);
      assert (u_ingress.closing_q == closing_q);
      assert (!(closing_q || flux_wait_q) || open_q);
      assert (!(closing_q && flux_wait_q));
      assert (u_ingress.idle_count_q == idle_q);
      assert (u_ingress.view_q == view_q);
      assert (u_ingress.flux_q == flux_q);
      assert (u_ingress.epoch_q == epoch_q);
      assert (u_ingress.received_q == received_q);
      assert (u_ingress.overlong_q == cut_seen_q);
      assert (u_ingress.row_last_q == row_last_q);
      assert (u_ingress.row_pixels_q == row_pixels_q);
      assert (u_ingress.row_wide_q == row_wide_q);
      assert (u_ingress.drift_clear_q == drift_clear_q);
      assert (u_ingress.drift_left_q == drift_left_q);
      assert (u_ingress.drift_right_q == drift_right_q);
      assert (view_pixels_q <= PIXELS_MAX);
      assert (offered_total <= view_pixels_q);
      assert (u_ingress.remaining_q == view_pixels_q - offered_total);
      assert (u_ingress.index_q == offered_total[PIX_W-1:0]);
      assert (u_ingress.truncated_q == (pad_total || (closing_q && u_ingress.remaining_q != '0)));
      if (!open_q) begin
        assert (offered_total == view_pixels_q);
      end else begin
        assert (view_pixels_q != '0);
        assert (column_q <= row_last_q);
        assert (u_ingress.column_q == row_last_q - column_next);
        assert (32'(u_ingress.left_column_q) ==
                ((32'(column_next) < LEFT_COLUMN_MAX) ? 32'(column_next) : LEFT_COLUMN_MAX));
        assert (!pad_seen_q || closing_q);
        if (!closing_q) begin
          assert (kept_q == offered_total);
        end
      end
      if (dut.pix_valid) begin
        assert (offered_total != '0);
        assert (dut.pix_data.tag.view_last == (offered_total == view_pixels_q));
      end
      if (flux_wait_q) begin
        assert (offered_total == '0 && !dut.pix_valid);
      end
      if (offer_pad) begin
        assert (closing_q);
      end
      assert (u_ingress.u_record_fifo.count_q <= 3'd4);
      assert (u_ingress.u_record_fifo.write_ptr_q ==
              2'(u_ingress.u_record_fifo.read_ptr_q + u_ingress.u_record_fifo.count_q));
    end
  end

endmodule
