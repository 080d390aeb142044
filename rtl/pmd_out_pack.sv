// Reorder buffer and packer that hands pixel and trailer beats to the compressor in order.
module pmd_out_pack
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT,
    parameter type result_t = struct packed {
      struct packed {
        logic [seq_width(CFG)-1:0]   seq;
        logic [pixel_width(CFG)-1:0] index;
        logic                        row_end;
        logic                        view_first;
        logic                        view_last;
        logic                        epoch;
        logic [FLAG_W-1:0]           flags;
      } tag;
      logic [CFG.MATERIALS-1:0][ACC_W-1:0] acc;
    },
    parameter type view_record_t = struct packed {
      logic [VIEW_W-1:0]    view;
      logic [15:0]          received;
      logic [SUMMARY_W-1:0] summary;
    },
    localparam int unsigned MATERIALS = CFG.MATERIALS,
    localparam int unsigned OUT_DATA_W = out_data_width(CFG)
) (
    input logic clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // lane results
    input logic    result_valid_i,
    input result_t result_i,

    // view records
    input  logic         rec_valid_i,
    output logic         rec_ready_o,
    input  view_record_t rec_data_i,

    input logic [1:0][MATERIALS-1:0][OUT_SHIFT_W-1:0] out_shift_i,

    // plain beats to the compressor
    output logic [OUT_DATA_W-1:0] out_data_o,
    output logic                  out_last_o,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic                  out_row_end_o,  // pixel at a row end of the output geometry
    output logic                  out_epoch_o,

    // pixel departures
    output logic credit_return_o,
    output logic pixel_done_o,
    output logic pixel_done_epoch_o
);

  // SIZES
  localparam int unsigned SEQ_W = seq_width(CFG);
  localparam int unsigned DEPTH = CFG.LANES << 1;
  localparam int unsigned RECEIVED_W = 16;
  localparam int unsigned ACC_BIT_W = $clog2(ACC_W);
  localparam logic [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic [OUT_W-1:0] OUT_MIN = {1'b1, {(OUT_W - 1) {1'b0}}};
  localparam logic [FLAG_W-1:0] PADDED_FLAGS = FLAG_W'(1) << FLAG_PADDED;

  typedef struct packed {
    logic [FLAG_W-1:0]               flags;
    logic [MATERIALS-1:0][OUT_W-1:0] material;
  } pixel_beat_t;

  typedef struct packed {
    logic [SUMMARY_W-1:0]  summary;
    logic [RECEIVED_W-1:0] received;
    logic [VIEW_W-1:0]     view;
  } trailer_beat_t;

  typedef struct packed {
    pixel_beat_t beat;
    logic        row_end;
    logic        view_last;
    logic        epoch;
  } entry_t;

  typedef enum logic {
    EMIT_PIXELS,
    EMIT_TRAILER
  } emit_state_e;

  // ROUNDING
  // rnd(v, s) adds half an output LSB, which is the same as adding bit s-1 after the shift.
  function automatic logic [ACC_W-1:0] round_shift(logic [ACC_W-1:0] value,
                                                   logic [OUT_SHIFT_W-1:0] shift);
    logic [ACC_W-1:0] shifted;
    logic             half;
    shifted = ACC_W'($signed(value) >>> shift);
    half = (shift != '0) && value[ACC_BIT_W'(shift-1'b1)];
    return shifted + ACC_W'(half);
  endfunction

  // Results are rounded and saturated on arrival so that the buffer keeps 16-bit materials. This
  // is safe because an epoch's OUT_SHIFT is rewritten only after all of its pixels have left.
  logic   [MATERIALS-1:0][OUT_SHIFT_W-1:0] shift;
  logic   [MATERIALS-1:0][      ACC_W-1:0] rounded;
  logic   [MATERIALS-1:0]                  fits;
  entry_t                                  incoming;

  always_comb begin
    shift = out_shift_i[result_i.tag.epoch];
    incoming.row_end = result_i.tag.row_end;
    incoming.view_last = result_i.tag.view_last;
    incoming.epoch = result_i.tag.epoch;
    for (int unsigned m = 0; m < MATERIALS; m++) begin
      rounded[m] = round_shift(result_i.acc[m], shift[m]);
      fits[m] = (rounded[m][ACC_W-1:OUT_W-1] == '0) || (rounded[m][ACC_W-1:OUT_W-1] == '1);
      if (fits[m]) begin
        incoming.beat.material[m] = rounded[m][OUT_W-1:0];
      end else if (rounded[m][ACC_W-1]) begin
        incoming.beat.material[m] = OUT_MIN;
      end else begin
        incoming.beat.material[m] = OUT_MAX;
      end
    end
    incoming.beat.flags = result_i.tag.flags | (FLAG_W'(!(&fits)) << FLAG_CLIPPED);

    if (result_i.tag.flags[FLAG_PADDED]) begin
      incoming.beat.material = '0;
      incoming.beat.flags = PADDED_FLAGS;
    end
  end

  // REORDER BUFFER
  entry_t [DEPTH-1:0] entry_q;
  logic   [DEPTH-1:0] occupied_q;
  logic   [SEQ_W-1:0] head_q;
  entry_t             head_entry;

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      entry_q[result_i.tag.seq] <= incoming;
    end
  end

  assign head_entry = entry_q[head_q];

  // BEAT SELECTION
  emit_state_e   state_q;
  logic          out_valid_q;
  logic          out_last_q;
  logic          out_row_end_q;
  logic          out_epoch_q;
  logic          view_flagged_q;  // some pixel of the view had a quality flag
  logic          out_free;
  logic          take_pixel;
  logic          take_trailer;
  trailer_beat_t trailer;

  assign out_free = !out_valid_q || out_ready_i;
  assign take_pixel = (state_q == EMIT_PIXELS) && occupied_q[head_q] && out_free;
  assign take_trailer = (state_q == EMIT_TRAILER) && rec_valid_i && out_free;
  assign rec_ready_o = (state_q == EMIT_TRAILER) && out_free;

  assign trailer.view = rec_data_i.view;
  assign trailer.received = rec_data_i.received;
  assign trailer.summary = rec_data_i.summary | (SUMMARY_W'(view_flagged_q) << SUM_PIXEL_FLAGS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q     <= '0;
      head_q         <= '0;
      state_q        <= EMIT_PIXELS;
      view_flagged_q <= 1'b0;
      out_valid_q    <= 1'b0;
      out_last_q     <= 1'b0;
      out_row_end_q  <= 1'b0;
      out_epoch_q    <= 1'b0;
    end else begin
      if (result_valid_i) begin
        occupied_q[result_i.tag.seq] <= 1'b1;
      end
      if (take_pixel) begin
        occupied_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
        if (|(head_entry.beat.flags & FLAG_QUALITY_MASK)) begin
          view_flagged_q <= 1'b1;
        end
        if (head_entry.view_last) begin
          state_q <= EMIT_TRAILER;
        end
      end
      if (take_trailer) begin
        view_flagged_q <= 1'b0;
        state_q <= EMIT_PIXELS;
      end

      if (take_pixel || take_trailer) begin
        out_valid_q <= 1'b1;
        out_last_q    <= take_trailer;
        out_row_end_q <= take_pixel && head_entry.row_end;
        out_epoch_q   <= head_entry.epoch;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  logic [OUT_DATA_W-1:0] out_data_q;

  always_ff @(posedge clk_i) begin
    if (take_pixel) begin
      out_data_q <= OUT_DATA_W'(head_entry.beat);
    end else if (take_trailer) begin
      out_data_q <= OUT_DATA_W'(trailer);
    end
  end

  // OUTPUTS
  assign out_data_o = out_data_q;
  assign out_last_o = out_last_q;
  assign out_valid_o = out_valid_q;
  assign out_row_end_o = out_row_end_q;
  assign out_epoch_o = out_epoch_q;
  assign pixel_done_o = out_valid_q && out_ready_i && !out_last_q;
  assign pixel_done_epoch_o = out_epoch_q;
  assign credit_return_o = pixel_done_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned PIX_W = pixel_width(CFG);

  logic [1:0] trailers_owed_q;  // records taken whose trailer has not left
  pixel_beat_t out_pixel;
  logic [$clog2(DEPTH+1)-1:0] stored_q;  // results taken in, pixel beats not yet sent
  logic [DEPTH-1:0][PIX_W-1:0] entry_index_q;
  logic [SEQ_W-1:0] out_seq_q;  // sequence number of the pixel beat on the output
  logic [PIX_W-1:0] out_index_q;
  logic out_view_last_q;
  logic sent_any_q;
  logic [SEQ_W-1:0] sent_seq_q;
  logic [PIX_W:0] view_beats_q;  // pixel beats of the current view sent
  logic view_ended_q;  // the last pixel beat sent ended its view
  logic trailer_beat;

  assign trailer_beat = out_valid_o && out_ready_i && out_last_o;

  always_ff @(posedge clk_i) begin
    if (result_valid_i) begin
      entry_index_q[result_i.tag.seq] <= result_i.tag.index;
    end
    if (take_pixel) begin
      out_seq_q       <= head_q;
      out_index_q     <= entry_index_q[head_q];
      out_view_last_q <= head_entry.view_last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q     <= '0;
      sent_any_q   <= 1'b0;
      sent_seq_q   <= '0;
      view_beats_q <= '0;
      view_ended_q <= 1'b0;
    end else begin
      stored_q <= stored_q + $bits(stored_q)'(result_valid_i) - $bits(stored_q)'(pixel_done_o);
      if (pixel_done_o) begin
        sent_any_q   <= 1'b1;
        sent_seq_q   <= out_seq_q;
        view_beats_q <= view_beats_q + 1'b1;
        view_ended_q <= out_view_last_q;
      end
      if (trailer_beat) begin
        view_beats_q <= '0;
        view_ended_q <= 1'b0;
      end
    end
  end

  assign out_pixel = pixel_beat_t'(out_data_o[$bits(pixel_beat_t)-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trailers_owed_q <= '0;
    end else begin
      trailers_owed_q <= trailers_owed_q + 2'(rec_valid_i && rec_ready_o)
          - 2'(trailer_beat);
    end
  end

  a_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid_i |-> !occupied_q[result_i.tag.seq]);

  a_credits_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      occupied_q
  ) + (out_valid_q && !out_last_q) <= DEPTH);

  a_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !out_valid_o);

  a_out_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ) && $stable(
      out_last_o
  ) && $stable(
      out_row_end_o
  ) && $stable(
      out_epoch_o
  ));

  a_record_makes_trailer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_i && rec_ready_o |=> out_valid_o && out_last_o);

  a_one_trailer_per_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trailers_owed_q <= 2'd1);

  a_trailer_has_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_last_o |-> trailers_owed_q == 2'd1);

  a_pixel_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pixel_done_o && sent_any_q |-> out_seq_q == sent_seq_q + 1'b1);

  a_result_leaves_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(stored_q) == $countones(
      occupied_q
  ) + 32'(out_valid_q && !out_last_q));

  a_pixel_in_view_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pixel_done_o |-> !view_ended_q && (PIX_W + 1)'(out_index_q) == view_beats_q);

  a_trailer_after_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    trailer_beat |-> view_ended_q && view_beats_q != '0);

  a_padded_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_last_o && out_pixel.flags[FLAG_PADDED]
      |-> out_pixel.flags == PADDED_FLAGS && out_pixel.material == '0);

  a_row_end_at_view_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && !out_last_o && out_view_last_q |-> out_row_end_o);

  a_trailer_no_row_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_valid_o && out_last_o |-> !out_row_end_o);
`endif

endmodule
