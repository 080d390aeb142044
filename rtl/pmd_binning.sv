// Block formation of 2x2 binning, with the sequence numbers of every output beat.
module pmd_binning
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG            = PMD_CFG_DEFAULT,
    parameter type      window_pixel_t = logic
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic          in_valid_i,
    output logic          in_ready_o,
    input  window_pixel_t in_data_i,

    output logic          out_valid_o,
    input  logic          out_ready_i,
    output window_pixel_t out_data_o,

    input pmd_params_t [1:0] params_i,

    output logic                             merge_valid_o,
    output logic                             merge_epoch_o,
    output logic signed [FLIGHT_DELTA_W-1:0] merge_delta_o
);

  // SIZES
  localparam int unsigned BINS = CFG.BINS;
  localparam int unsigned PIX_W = pixel_width(CFG);
  localparam int unsigned PAIRS = CFG.ROW_MAX >> 1;  // column pairs of the longest row
  localparam int unsigned PAIR_W = clog2_min1(PAIRS);
  localparam int unsigned PAIR_COUNT_W = CORR_W + 1;  // sum of two counts
  localparam int unsigned PAIR_DIFF_W = DIFF_W - 1;  // sum of two differences
  localparam int unsigned PAIR_MEMBER_W = 2;  // members of a pair, 0 to 2
  localparam int unsigned PLACES = 4;  // beats from the sum stage to the output register
  localparam int unsigned SKID_DEPTH = PLACES - 1;
  localparam int unsigned PLACE_W = 3;

  typedef enum logic {
    STATE_TAKE  = 1'b0,  // input pixels
    STATE_FLUSH = 1'b1   // last block row, after the view's last pixel
  } state_e;

  // partial sums over the members of one row of a block
  typedef struct packed {
    logic [BINS-1:0][PAIR_COUNT_W-1:0] count;
    logic [BINS-1:0][PAIR_DIFF_W-1:0]  edge_diff;
    logic [BINS-1:0][PAIR_DIFF_W-1:0]  corner_diff;
    logic [PAIR_MEMBER_W-1:0]          good;
    logic [PAIR_MEMBER_W-1:0]          entered;      // members that are pixels of the view
    logic [BINS-1:0]                   starved;      // bin starved in every good member
    logic                              saturated;    // some good member saturated
    logic                              padded;       // every member padded
  } partial_t;

  // block issued into the sum stage
  typedef struct packed {
    partial_t         lower;        // members of the odd row
    logic             upper;        // even row from the row RAM, no member otherwise
    logic [PIX_W-1:0] index;
    logic             row_end;
    logic             view_last;
    logic             last_held;    // leaves the view's last pixel counted
    logic             last_taken;   // absorbs the view's last pixel
    logic             air_reference;
    logic             drift_clear;
  } issue_t;

  typedef struct packed {
    window_pixel_t                    pixel;
    logic                             merge;  // a block of a binned view
    logic signed [FLIGHT_DELTA_W-1:0] delta;
  } beat_t;

  // a row with no member, which adds nothing to a block
  function automatic partial_t partial_empty();
    partial_t result;
    result         = '0;
    result.starved = '1;
    result.padded  = 1'b1;
    return result;
  endfunction

  function automatic partial_t partial_sum(partial_t first, partial_t second);
    partial_t result;
    result.good      = first.good + second.good;
    result.entered   = first.entered + second.entered;
    result.starved   = first.starved & second.starved;
    result.saturated = first.saturated || second.saturated;
    result.padded    = first.padded && second.padded;
    for (int unsigned b = 0; b < BINS; b++) begin
      result.count[b]       = first.count[b] + second.count[b];
      result.edge_diff[b]   = first.edge_diff[b] + second.edge_diff[b];
      result.corner_diff[b] = first.corner_diff[b] + second.corner_diff[b];
    end
    return result;
  endfunction

  // INPUT POSITION
  // Column and row parity and the column pair follow from the tags of the pixels before. The
  // last pixel of a view is at a row end wherever it sits, so a pair also ends there.
  state_e              state_q;
  logic                column_odd_q;
  logic                row_odd_q;
  logic   [PAIR_W-1:0] pair_q;
  logic   [PAIR_W-1:0] pair_last_q;  // BW - 1 of the view
  logic                handshake;
  logic                in_binned;
  logic                in_first;
  logic                in_column_odd;
  logic                in_row_odd;
  logic   [PAIR_W-1:0] in_pair;
  logic   [PAIR_W-1:0] in_pair_last;
  logic                in_pair_end;
  logic                in_closes;  // the pixel closes a block, if its view is binned
  logic                in_block;
  logic                in_write;
  logic                in_flush;

  assign handshake = in_valid_i && in_ready_o;
  assign in_binned = params_i[in_data_i.tag.epoch].modes[MODE_BINNING] && !in_data_i.tag.wide;
  assign in_first = in_data_i.tag.view_first;
  assign in_column_odd = !in_first && column_odd_q;
  assign in_row_odd = !in_first && row_odd_q;
  assign in_pair = in_first ? '0 : pair_q;
  assign in_pair_last = in_first ? PAIR_W'((in_data_i.row_pixels - 1'b1) >> 1) : pair_last_q;
  assign in_pair_end = in_column_odd || in_data_i.tag.row_end;
  assign in_closes = in_row_odd && in_pair_end;
  assign in_block = in_binned && in_closes;
  assign in_write = in_binned && !in_row_odd && in_pair_end;
  assign in_flush = in_binned && in_data_i.tag.view_last && !(in_row_odd && in_pair == in_pair_last);

  // PAIR ACCUMULATOR
  partial_t acc_q;
  partial_t in_member;
  partial_t in_partial;  // the pair up to and including the input pixel
  logic     in_good;

  assign in_good = !in_data_i.tag.bad && !in_data_i.tag.flags[FLAG_PADDED];
  assign in_partial = in_column_odd ? partial_sum(acc_q, in_member) : in_member;

  always_comb begin
    in_member           = '0;
    in_member.good      = PAIR_MEMBER_W'(in_good);
    in_member.entered   = PAIR_MEMBER_W'(1);
    in_member.saturated = in_good && in_data_i.tag.flags[FLAG_SATURATED];
    in_member.padded    = in_data_i.tag.flags[FLAG_PADDED];
    for (int unsigned b = 0; b < BINS; b++) begin
      in_member.starved[b] = !in_good || in_data_i.starved[b];
      if (in_good) begin
        in_member.count[b]       = PAIR_COUNT_W'(in_data_i.count[b][CORR_W-1:0]);
        in_member.edge_diff[b]   = in_data_i.edge_diff[b][PAIR_DIFF_W-1:0];
        in_member.corner_diff[b] = in_data_i.corner_diff[b][PAIR_DIFF_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (handshake && in_binned && !in_pair_end) begin
      acc_q <= in_partial;
    end
  end

  // ISSUE
  // A block or an unbinned pixel issues only while a place is free among the sum and block
  // stages, the skid and the output register, counted from registers alone. An unbinned pixel
  // also waits for both stages to drain, because it lands in the cycle of its handshake. The data is not
  // looked at without a valid pixel, since the output register before the unit has no reset.
  logic                 issue_valid_q;
  logic                 block_valid_q;
  logic   [PLACE_W-1:0] stored_q;  // beats in the skid and the output register
  logic   [  PIX_W-1:0] block_index_q;  // index of the next block of the view
  logic   [ PAIR_W-1:0] flush_pair_q;
  logic   [ PAIR_W-1:0] flush_upper_last_q;  // last block column with an even row in the RAM
  logic                 flush_owed_q;  // blocks past the view follow the last pixel's block
  logic                 slot_free;
  logic                 flush_issue;
  logic                 flush_upper;
  logic                 flush_end;
  logic                 input_issue;
  logic                 issue;
  issue_t               issue_d;

  assign slot_free = PLACE_W'(issue_valid_q) + PLACE_W'(block_valid_q) + stored_q <
      PLACE_W'(PLACES);
  assign in_ready_o = state_q == STATE_TAKE && ((in_valid_i && in_binned) ?
      (!in_closes || slot_free) : (!issue_valid_q && !block_valid_q && slot_free));
  assign flush_issue = state_q == STATE_FLUSH && slot_free;
  assign flush_upper = flush_pair_q <= flush_upper_last_q;
  assign flush_end = flush_pair_q == pair_last_q;
  assign input_issue = handshake && in_block;
  assign issue = flush_issue || input_issue;

  logic issue_reference;
  logic issue_drift_clear;

  // A view whose last row ends before its last block owes blocks made only of positions past
  // it. Its last pixel is then absorbed by the view's last block instead of the block that
  // holds it, so that the epoch keeps a count in flight until that block leaves, however short
  // the path after the unit.
  always_comb begin
    issue_d             = '0;
    issue_d.index       = block_index_q;
    issue_d.air_reference   = issue_reference;
    issue_d.drift_clear = issue_drift_clear;
    if (state_q == STATE_FLUSH) begin
      issue_d.lower      = partial_empty();
      issue_d.upper      = flush_upper;
      issue_d.row_end    = flush_end;
      issue_d.view_last  = flush_end;
      issue_d.last_held  = flush_owed_q && flush_pair_q == flush_upper_last_q;
      issue_d.last_taken = flush_owed_q && flush_end;
    end else begin
      issue_d.lower     = in_partial;
      issue_d.upper     = 1'b1;
      issue_d.row_end   = in_pair == in_pair_last;
      issue_d.view_last = in_pair == in_pair_last && in_data_i.tag.view_last;
    end
  end

  // VIEW STATE
  logic              epoch_q;
  logic              correct_q;
  logic [FLUX_W-1:0] flux_q;

  // DRIFT FIELDS
  // A block issues only after its view's first pixel, so the view registers hold its geometry.
  logic                       drift_clear_q;  // the view's first pixel clears
  logic [DRIFT_COLUMNS_W-1:0] drift_left;
  logic [DRIFT_COLUMNS_W-1:0] drift_right;
  logic [         PAIR_W-1:0] issue_column;
  logic [         PAIR_W-1:0] issue_from_end;  // block columns after this one

  assign drift_left = params_i[epoch_q].drift_left;
  assign drift_right = params_i[epoch_q].drift_right;
  assign issue_column = (state_q == STATE_FLUSH) ? flush_pair_q : in_pair;
  assign issue_from_end = pair_last_q - issue_column;
  assign issue_reference   = 32'(issue_column) < 32'(drift_left) ||
      32'(issue_from_end) < 32'(drift_right);
  assign issue_drift_clear = drift_clear_q && (block_index_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= STATE_TAKE;
      column_odd_q       <= 1'b0;
      row_odd_q          <= 1'b0;
      pair_q             <= '0;
      pair_last_q        <= '0;
      epoch_q            <= 1'b0;
      correct_q          <= 1'b0;
      drift_clear_q      <= 1'b0;
      block_index_q      <= '0;
      flush_pair_q       <= '0;
      flush_upper_last_q <= '0;
      flush_owed_q       <= 1'b0;
    end else begin
      if (handshake && in_binned) begin
        if (in_data_i.tag.row_end) begin
          column_odd_q <= 1'b0;
          pair_q       <= '0;
          row_odd_q    <= !in_row_odd;
        end else begin
          column_odd_q <= !in_column_odd;
          pair_q       <= in_column_odd ? in_pair + 1'b1 : in_pair;
          row_odd_q    <= in_row_odd;
        end
        if (in_first) begin
          pair_last_q   <= in_pair_last;
          epoch_q       <= in_data_i.tag.epoch;
          correct_q     <= in_data_i.correct;
          drift_clear_q <= in_data_i.drift_clear;
        end
        if (in_flush) begin
          state_q            <= STATE_FLUSH;
          flush_pair_q       <= in_row_odd ? in_pair + 1'b1 : '0;
          flush_upper_last_q <= in_row_odd ? in_pair_last : in_pair;
          flush_owed_q       <= !in_row_odd && in_pair != in_pair_last;
        end
      end

      if (issue) begin
        block_index_q <= block_index_q + 1'b1;
      end else if (handshake && in_binned && in_first) begin
        block_index_q <= '0;
      end

      if (flush_issue) begin
        if (flush_end) begin
          state_q <= STATE_TAKE;
        end else begin
          flush_pair_q <= flush_pair_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (handshake && in_binned && in_first) begin
      flux_q <= in_data_i.flux;
    end
  end

  // ROW RAM
  // Entry C holds the pair (2R, 2C), written when the pair closes. An odd row reads the entry
  // when its own pair closes, so that the read data meets the pair in the sum stage without a
  // register between them. Reads and writes both happen at the handshake or the flush step, so
  // the single port is never asked twice in a cycle.
  logic                  ram_read;
  logic                  ram_write;
  logic     [PAIR_W-1:0] ram_addr;
  partial_t              ram_rdata;

  assign ram_read  = input_issue || (flush_issue && flush_upper);
  assign ram_write = handshake && in_write;
  assign ram_addr  = (state_q == STATE_FLUSH) ? flush_pair_q : in_pair;

  pmd_ram_1p #(
      .DEPTH(PAIRS),
      .WIDTH($bits(partial_t))
  ) u_row_ram (
      .clk_i  (clk_i),
      .en_i   (ram_read || ram_write),
      .we_i   (ram_write),
      .addr_i (ram_addr),
      .wdata_i(in_partial),
      .rdata_o(ram_rdata)
  );

  // SUM STAGE
  // The register loads in every cycle so that its wide enable is not the issue logic. A block
  // with no even row (a flush step past the view) is chosen after the adders, so that the RAM
  // data goes straight into them.
  issue_t                  issue_q;
  partial_t                upper;
  beat_t                   sum_beat;
  beat_t                   past_beat;
  logic     [    BINS-1:0] block_starved;
  logic     [MEMBER_W-1:0] block_good;
  logic     [MEMBER_W-1:0] block_entered;
  logic                    block_padded;
  beat_t                   block_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else begin
      issue_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    issue_q <= issue_d;
  end

  assign upper = ram_rdata;

  assign block_good    = MEMBER_W'(upper.good) + MEMBER_W'(issue_q.lower.good);
  assign block_entered = MEMBER_W'(upper.entered) + MEMBER_W'(issue_q.lower.entered);
  assign block_padded  = upper.padded && issue_q.lower.padded;
  assign block_starved = (block_good != '0) ? (upper.starved & issue_q.lower.starved) : '0;

  // in-flight change
  logic signed [FLIGHT_DELTA_W-1:0] sum_delta;

  assign sum_delta = FLIGHT_DELTA_W'(1) + FLIGHT_DELTA_W'(issue_q.last_held) -
      FLIGHT_DELTA_W'(block_entered);

  always_comb begin
    sum_beat                      = '0;
    sum_beat.merge                = 1'b1;
    sum_beat.delta                = sum_delta;
    sum_beat.pixel.tag.index      = issue_q.index;
    sum_beat.pixel.tag.row_end    = issue_q.row_end;
    sum_beat.pixel.tag.view_first = issue_q.index == '0;
    sum_beat.pixel.tag.view_last  = issue_q.view_last;
    sum_beat.pixel.tag.epoch      = epoch_q;
    sum_beat.pixel.tag.bad        = block_good == '0 && !block_padded;
    sum_beat.pixel.flux           = flux_q;
    sum_beat.pixel.air_reference      = issue_q.air_reference;
    sum_beat.pixel.drift_clear    = issue_q.drift_clear;
    sum_beat.pixel.binned         = 1'b1;
    sum_beat.pixel.correct        = correct_q;
    sum_beat.pixel.members        = block_good;
    sum_beat.pixel.starved        = block_starved;
    if (block_padded) begin
      sum_beat.pixel.tag.flags[FLAG_PADDED] = 1'b1;
    end else begin
      sum_beat.pixel.tag.flags[FLAG_SATURATED] = upper.saturated || issue_q.lower.saturated;
      sum_beat.pixel.tag.flags[FLAG_REPLACED]  = block_good != '0 && block_good != MEMBER_W'(4);
      sum_beat.pixel.tag.flags[FLAG_STARVED]   = block_starved != '0;
    end
    for (int unsigned b = 0; b < BINS; b++) begin
      sum_beat.pixel.count[b] = WINDOW_COUNT_W'(upper.count[b]) +
          WINDOW_COUNT_W'(issue_q.lower.count[b]);
      sum_beat.pixel.edge_diff[b] = DIFF_W'($signed(upper.edge_diff[b])) +
          DIFF_W'($signed(issue_q.lower.edge_diff[b]));
      sum_beat.pixel.corner_diff[b] = DIFF_W'($signed(upper.corner_diff[b])) +
          DIFF_W'($signed(issue_q.lower.corner_diff[b]));
    end
  end

  always_comb begin
    past_beat                              = '0;
    past_beat.merge                        = 1'b1;
    past_beat.delta                        = FLIGHT_DELTA_W'(!issue_q.last_taken);
    past_beat.pixel.tag.index              = issue_q.index;
    past_beat.pixel.tag.row_end            = issue_q.row_end;
    past_beat.pixel.tag.view_first         = issue_q.index == '0;
    past_beat.pixel.tag.view_last          = issue_q.view_last;
    past_beat.pixel.tag.epoch              = epoch_q;
    past_beat.pixel.tag.flags[FLAG_PADDED] = 1'b1;
    past_beat.pixel.flux                   = flux_q;
    past_beat.pixel.air_reference              = issue_q.air_reference;
    past_beat.pixel.drift_clear            = issue_q.drift_clear;
    past_beat.pixel.binned                 = 1'b1;
    past_beat.pixel.correct                = correct_q;
  end

  assign block_beat = issue_q.upper ? sum_beat : past_beat;

  // BLOCK REGISTER
  // The sums are registered before they land, so that the RAM read, the add and the landing
  // muxes do not meet in one cycle.
  beat_t block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_q <= 1'b0;
    end else begin
      block_valid_q <= issue_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    block_q <= block_beat;
  end

  // LANDING
  // A beat lands in the output register when that is free and the skid is empty, and in the
  // skid otherwise. A block lands two cycles after its issue, an unbinned pixel in the cycle of
  // its handshake.
  logic  land;
  beat_t land_beat;
  beat_t bypass_beat;

  always_comb begin
    bypass_beat       = '0;
    bypass_beat.pixel = in_data_i;
  end

  assign land      = block_valid_q || (handshake && !in_binned);
  assign land_beat = block_valid_q ? block_q : bypass_beat;

  // SKID
  logic  out_valid_q;
  logic  out_free;
  logic  out_take;
  logic  skid_push;
  logic  skid_ready;
  logic  skid_valid;
  beat_t skid_beat;

  assign out_free  = !out_valid_q || out_ready_i;
  assign out_take  = out_valid_q && out_ready_i;
  assign skid_push = land && (skid_valid || !out_free);

  pmd_fifo #(
      .data_t(beat_t),
      .DEPTH (SKID_DEPTH)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (skid_push),
      .in_ready_o (skid_ready),
      .in_data_i  (land_beat),
      .out_valid_o(skid_valid),
      .out_ready_i(out_free),
      .out_data_o (skid_beat)
  );

  // OUTPUT REGISTER
  beat_t                                  out_q;
  logic  [$bits(out_q.pixel.tag.seq)-1:0] seq_q;
  logic                                   out_load;

  assign out_load = out_free && (skid_valid || land);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      stored_q    <= '0;
      seq_q       <= '0;
    end else begin
      if (out_load) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
      if (land && !out_take) begin
        stored_q <= stored_q + 1'b1;
      end else if (!land && out_take) begin
        stored_q <= stored_q - 1'b1;
      end
      if (out_take) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_q <= skid_valid ? skid_beat : land_beat;
    end
  end

  always_comb begin
    out_data_o         = out_q.pixel;
    out_data_o.tag.seq = seq_q;
  end

  assign out_valid_o   = out_valid_q;
  assign merge_valid_o = out_take && out_q.merge;
  assign merge_epoch_o = out_q.pixel.tag.epoch;
  assign merge_delta_o = out_q.delta;

  // ASSERTIONS
`ifndef SYNTHESIS
  input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ))
  else $error("input pixel changed before its handshake");

  output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ) && $stable(
      out_q
  ))
  else $error("output beat changed before its handshake");

  handshake_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_ready_o, out_valid_o}))
  else $error("handshake unknown");

  places_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(issue_valid_q) + 32'(block_valid_q) + 32'(stored_q) <= PLACES)
  else
    $error(
        "%0d beats from the sum stage to the output",
        32'(issue_valid_q) + 32'(block_valid_q) + 32'(stored_q)
    );

  stored_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stored_q != '0) == out_valid_q)
  else $error("output register empty with %0d beats stored", stored_q);

  skid_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_push |-> skid_ready)
  else $error("beat landed in a full skid");

  one_landing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(block_valid_q && handshake && !in_binned))
  else $error("unbinned pixel landed together with a block");

  block_reads_even_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && issue_d.upper |-> ram_read)
  else $error("block %0d issued without its row RAM read", issue_d.index);

  ram_access_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ram_read && ram_write))
  else $error("row RAM read and written in one cycle");

  flush_holds_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == STATE_FLUSH |-> !in_ready_o)
  else $error("input taken during the flush");

  merge_with_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take |-> merge_valid_o == out_data_o.binned)
  else $error("merge %0d on a beat with binned %0d", merge_valid_o, out_data_o.binned);

  merge_delta_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_valid_o |-> merge_delta_o >= -3 && merge_delta_o <= 1)
  else $error("in-flight change %0d out of range", merge_delta_o);

  // OUTPUT ORDER
  // Blocks and unbinned pixels alike leave with consecutive indices from 0 within each view.
  logic             order_seen_q;
  logic             order_last_q;
  logic             order_binned_q;
  logic [PIX_W-1:0] order_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_seen_q <= 1'b0;
    end else if (out_take) begin
      order_seen_q   <= 1'b1;
      order_last_q   <= out_data_o.tag.view_last;
      order_binned_q <= out_data_o.binned;
      order_index_q  <= out_data_o.tag.index;
    end
  end

  output_view_starts_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && out_data_o.tag.view_first |-> out_data_o.tag.index == '0)
  else $error("view started at beat %0d", out_data_o.tag.index);

  output_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && order_seen_q |-> (order_last_q ? out_data_o.tag.view_first :
      !out_data_o.tag.view_first && out_data_o.tag.index == order_index_q + 1'b1 &&
      out_data_o.binned == order_binned_q))
  else $error("beat %0d left out of order", out_data_o.tag.index);

  // BLOCK COUNT
  // The input side counts BW blocks for every block row that a binned view starts, and the
  // view's physical pixels, and keeps both until the view's last block leaves. The last block
  // must then have index BW * BH - 1 and the blocks' members that entered must add up to the
  // pixels. Every view but the newest one inside the unit has a beat in one of the places, so at
  // most PLACES + 1 views are tracked at a time.
  localparam int unsigned VIEW_RING = PLACES + 2;

  int unsigned count_width_q;  // BW of the input view
  logic        count_row_odd_q;
  int unsigned count_blocks_q;
  int unsigned count_pixels_q;
  int unsigned count_width;
  logic        count_row_odd;
  int unsigned count_blocks;
  int unsigned count_pixels;
  int unsigned ring_blocks_q                                                     [VIEW_RING];
  int unsigned ring_pixels_q                                                     [VIEW_RING];
  int unsigned views_in_q;
  int unsigned views_out_q;
  int unsigned out_entered_q;  // members of the output view that entered, so far
  int unsigned out_entered;

  assign count_width   = in_first ? (int'(in_data_i.row_pixels) + 1) >> 1 : count_width_q;
  assign count_row_odd = in_first ? 1'b0 : count_row_odd_q;
  assign count_blocks  = in_first ? count_width : count_blocks_q;
  assign count_pixels  = (in_first ? 0 : count_pixels_q) + 1;
  assign out_entered   = (out_data_o.tag.view_first ? 0 : out_entered_q) + 1 - int'(merge_delta_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      views_in_q  <= 0;
      views_out_q <= 0;
    end else begin
      if (handshake && in_binned) begin
        count_width_q  <= count_width;
        count_blocks_q <= count_blocks;
        count_pixels_q <= count_pixels;
        if (in_data_i.tag.row_end) begin
          count_row_odd_q <= !count_row_odd;
          if (count_row_odd) begin
            count_blocks_q <= count_blocks + count_width;
          end
        end else begin
          count_row_odd_q <= count_row_odd;
        end
        if (in_data_i.tag.view_last) begin
          ring_blocks_q[views_in_q%VIEW_RING] <= count_blocks;
          ring_pixels_q[views_in_q%VIEW_RING] <= count_pixels;
          views_in_q <= views_in_q + 1;
        end
      end
      if (merge_valid_o) begin
        out_entered_q <= out_entered;
        if (out_data_o.tag.view_last) begin
          views_out_q <= views_out_q + 1;
        end
      end
    end
  end

  views_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) views_in_q - views_out_q < VIEW_RING)
  else $error("%0d binned views inside the unit", views_in_q - views_out_q);

  last_block_has_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_valid_o && out_data_o.tag.view_last |-> views_out_q != views_in_q)
  else $error("last block of a view whose last pixel never entered");

  last_block_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_valid_o && out_data_o.tag.view_last |->
      int'(out_data_o.tag.index) + 1 == ring_blocks_q[views_out_q%VIEW_RING])
  else
    $error(
        "view ended at block %0d of %0d", out_data_o.tag.index, ring_blocks_q[views_out_q%VIEW_RING]
    );

  block_members_entered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_valid_o && out_data_o.tag.view_last |->
      out_entered == ring_pixels_q[views_out_q%VIEW_RING])
  else
    $error(
        "blocks took %0d members of a view of %0d pixels",
        out_entered,
        ring_pixels_q[views_out_q%VIEW_RING]
    );

  // WRITTEN ENTRIES
  // Binned views are numbered from 1 as they enter, and every RAM entry records the view that
  // wrote it, 0 for none since reset.
  int unsigned view_number_q;
  int unsigned issue_view;
  int unsigned writer_q      [PAIRS];

  assign issue_view = (handshake && in_binned && in_first) ? view_number_q + 1 : view_number_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_number_q <= 0;
      for (int unsigned c = 0; c < PAIRS; c++) begin
        writer_q[c] <= 0;
      end
    end else begin
      view_number_q <= issue_view;
      if (ram_write) begin
        writer_q[ram_addr] <= issue_view;
      end
    end
  end

  ram_read_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_read |-> issue_view != 0 && writer_q[ram_addr] == issue_view)
  else $error("row RAM entry %0d read before view %0d wrote it", ram_addr, issue_view);

  // PROGRESS
  // The check follows the beats from their issue (a block, a flush step or an unbinned pixel)
  // to the output, where they leave in order and one for one. With R the longest output stall
  // so far, an issue waits only while the four places are full. The output register then holds
  // a beat loaded two or more cycles before, which leaves within R cycles and frees a place. An
  // unbinned pixel also waits 2 cycles for the two stages to drain, at the same time, so an
  // issue waits at most the larger of 2 and R cycles. An issued beat has at most three beats
  // ahead of it, the first in the output register. That one leaves within R cycles and each
  // later beat within R + 1 cycles of the one before, which gives 3 + 4 * R.
  logic issue_wanted;
  logic issue_taken;

  assign issue_wanted = state_q == STATE_FLUSH || (in_valid_i && (!in_binned || in_closes));
  assign issue_taken  = issue || (handshake && !in_binned);

  pmd_progress_check #(
      .WAIT_BASE     (2),
      .WAIT_STALLS   (1),
      .LATENCY_BASE  (3),
      .LATENCY_STALLS(4),
      .TRACK_DEPTH   (8)
  ) u_progress_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_wanted),
      .in_ready_i (issue_taken),
      .out_valid_i(out_valid_o),
      .out_ready_i(out_ready_i),
      .exempt_i   (1'b0)
  );

  // INPUT WAIT
  // A pixel waits longest behind a view's last pixel, while the flush issues up to PAIRS blocks.
  // With R the longest output stall so far, the first flush block issues within the larger of 1
  // and R cycles of the last pixel, since all four places are full only if the output register
  // was loaded two or more cycles before it. Each later block issues one cycle after a beat
  // leaves, within R + 1 cycles of the one before. An unbinned pixel then waits up to the larger
  // of 2 and R cycles more for the two stages to drain and a place to free. The sum is at most
  // PAIRS + 2 + (PAIRS + 1) x R.
  localparam int unsigned INPUT_WAIT_BASE = PAIRS + 2;
  localparam int unsigned INPUT_WAIT_STALLS = PAIRS + 1;

  int unsigned stall_run_q;
  int unsigned stall_max_q;
  int unsigned stall_seen;
  int unsigned wait_run_q;
  int unsigned wait_allowance_q;  // INPUT_WAIT_STALLS times the longest stall run so far
  int unsigned wait_allowance;

  assign stall_seen = (out_valid_o && !out_ready_i && stall_run_q >= stall_max_q) ?
      stall_run_q + 1 : stall_max_q;
  assign wait_allowance = wait_allowance_q + ((stall_seen != stall_max_q) ? INPUT_WAIT_STALLS : 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_run_q      <= 0;
      stall_max_q      <= 0;
      wait_run_q       <= 0;
      wait_allowance_q <= 0;
    end else begin
      stall_run_q      <= (out_valid_o && !out_ready_i) ? stall_run_q + 1 : 0;
      stall_max_q      <= stall_seen;
      wait_run_q       <= (in_valid_i && !in_ready_o) ? wait_run_q + 1 : 0;
      wait_allowance_q <= wait_allowance;
    end
  end

  input_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |-> wait_run_q < INPUT_WAIT_BASE + wait_allowance)
  else $error("input held for %0d cycles with output stalls of %0d", wait_run_q + 1, stall_seen);

  // DUE BEATS
  // Every beat is entered in the cycle in which it becomes due, from the input stream and the
  // block geometry alone: an unbinned pixel at its handshake, a block at the handshake of the
  // pixel in an odd row that closes its column pair, and every block still open at the handshake
  // of the view's last pixel. Beats become due in output order, so the oldest entry is the next
  // beat to leave.
  localparam int unsigned DUE_RING = PAIRS + 2 * PLACES;
  localparam int unsigned LATENCY_BASE = PAIRS + 3;
  localparam int unsigned LATENCY_STALLS = PAIRS + 4;

  typedef struct packed {
    window_pixel_t pixel;      // as it entered, for an unbinned pixel
    int unsigned   index;
    int unsigned   members;    // pixels of the view that the block absorbs
    int unsigned   taken;      // pixels of the epoch taken up to the view's last pixel
    int unsigned   cycle;      // cycle in which the beat became due
    logic          epoch;
    logic          binned;
    logic          row_end;
    logic          view_last;
  } due_beat_t;

  // frame positions of block (R, C) inside the row width and before the given pixel count
  function automatic int unsigned block_members(int unsigned width, int unsigned block_row,
                                                int unsigned block_column, int unsigned pixels);
    int unsigned result;
    result = 0;
    for (int unsigned i = 0; i < 2; i++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        if (2 * block_column + j < width &&
            (2 * block_row + i) * width + 2 * block_column + j < pixels) begin
          result++;
        end
      end
    end
    return result;
  endfunction

  logic due_open_q;  // a view has entered and its last pixel has not
  logic due_epoch_q;
  logic due_binned_q;
  int unsigned due_width_q;
  int unsigned due_column_q;
  int unsigned due_row_q;
  int unsigned due_pixel_q;  // position of the next pixel in the frame
  logic due_epoch;
  logic due_binned;
  int unsigned due_width;
  int unsigned due_pairs;  // BW
  int unsigned due_column;
  int unsigned due_row;
  int unsigned due_pixel;
  logic due_row_end;
  int unsigned due_block_first;  // block columns that the pixel makes due
  int unsigned due_block_end;
  logic due_owed;  // the view's last block has no member that is a pixel of the view
  int unsigned cycle_q;
  int unsigned due_count_q;  // beats due since reset
  int unsigned left_count_q;  // beats left since reset
  due_beat_t due_ring_q[DUE_RING];
  due_beat_t due_head;
  logic due_waiting;

  assign due_epoch = due_open_q ? due_epoch_q : in_data_i.tag.epoch;
  assign due_binned  = due_open_q ? due_binned_q :
      params_i[in_data_i.tag.epoch].modes[MODE_BINNING] && !in_data_i.tag.wide;
  assign due_width = due_open_q ? due_width_q : int'(in_data_i.row_pixels);
  assign due_pairs = (due_width + 1) / 2;
  assign due_column = due_open_q ? due_column_q : 0;
  assign due_row = due_open_q ? due_row_q : 0;
  assign due_pixel = due_open_q ? due_pixel_q : 0;
  assign due_row_end = in_data_i.tag.view_last || due_column + 1 == due_width;
  assign due_owed = in_data_i.tag.view_last && block_members(
      due_width, due_row / 2, due_pairs - 1, due_pixel + 1
  ) == 0;
  assign due_head = due_ring_q[left_count_q%DUE_RING];
  assign due_waiting = due_count_q != left_count_q;

  // The last pixel of a view that owes blocks past its end is absorbed by the view's last block.
  function automatic int unsigned block_absorbed(int unsigned block_column);
    int unsigned result;
    result = block_members(due_width, due_row / 2, block_column, due_pixel + 1);
    if (due_owed && block_column == due_column / 2) begin
      result--;
    end
    if (due_owed && block_column + 1 == due_pairs) begin
      result++;
    end
    return result;
  endfunction

  always_comb begin
    due_block_first = 0;
    due_block_end   = 0;
    if (in_data_i.tag.view_last) begin
      due_block_first = (due_row % 2 == 1) ? due_column / 2 : 0;
      due_block_end   = due_pairs;
    end else if (due_row % 2 == 1 && (due_column % 2 == 1 || due_row_end)) begin
      due_block_first = due_column / 2;
      due_block_end   = due_column / 2 + 1;
    end
  end

  // IN-FLIGHT COUNT
  // Per epoch, +1 for every pixel taken, the merge delta of every block and -1 for every beat out.
  int unsigned taken_q[2];  // pixels of each epoch taken since reset
  int flight_q[2];
  int unsigned taken[2];
  int flight[2];
  int flight_low;
  int flight_end;  // count of the head beat's epoch after this cycle
  int flight_later;  // pixels of that epoch taken after its view's last pixel
  int unsigned owed_q[2];  // binned views with every pixel taken and their last block inside

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      taken[e]  = taken_q[e] + ((handshake && due_epoch == 1'(e)) ? 1 : 0);
      flight[e] = flight_q[e] + ((handshake && due_epoch == 1'(e)) ? 1 : 0);
      if (merge_valid_o && merge_epoch_o == 1'(e)) begin
        flight[e] = flight[e] + int'(merge_delta_o);
      end
      if (out_take && out_data_o.tag.epoch == 1'(e)) begin
        flight[e] = flight[e] - 1;
      end
    end
    flight_low   = (flight_q[0] < flight_q[1]) ? flight_q[0] : flight_q[1];
    flight_end   = flight[due_head.epoch];
    flight_later = int'(taken[due_head.epoch] - due_head.taken);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_open_q   <= 1'b0;
      cycle_q      <= 0;
      due_count_q  <= 0;
      left_count_q <= 0;
      for (int unsigned e = 0; e < 2; e++) begin
        taken_q[e]  <= 0;
        flight_q[e] <= 0;
        owed_q[e]   <= 0;
      end
    end else begin
      if (handshake) begin
        due_open_q   <= !in_data_i.tag.view_last;
        due_epoch_q  <= due_epoch;
        due_binned_q <= due_binned;
        due_width_q  <= due_width;
        due_column_q <= due_row_end ? 0 : due_column + 1;
        due_row_q    <= due_row_end ? due_row + 1 : due_row;
        due_pixel_q  <= due_pixel + 1;
        if (!due_binned) begin
          due_ring_q[due_count_q%DUE_RING] <= '{
              pixel: in_data_i,
              index: due_pixel,
              members: 0,
              taken: taken[due_epoch],
              cycle: cycle_q,
              epoch: due_epoch,
              binned: 1'b0,
              row_end: in_data_i.tag.row_end,
              view_last: in_data_i.tag.view_last
          };
          due_count_q <= due_count_q + 1;
        end else begin
          for (int unsigned c = due_block_first; c < due_block_end; c++) begin
            due_ring_q[(due_count_q+c-due_block_first)%DUE_RING] <= '{
                pixel: '0,
                index: due_row / 2 * due_pairs + c,
                members: block_absorbed(c),
                taken: taken[due_epoch],
                cycle: cycle_q,
                epoch: due_epoch,
                binned: 1'b1,
                row_end: c + 1 == due_pairs,
                view_last: in_data_i.tag.view_last && c + 1 == due_pairs
            };
          end
          due_count_q <= due_count_q + due_block_end - due_block_first;
        end
      end
      cycle_q <= cycle_q + 1;
      if (out_take) begin
        left_count_q <= left_count_q + 1;
      end
      taken_q  <= taken;
      flight_q <= flight;
      for (int unsigned e = 0; e < 2; e++) begin
        owed_q[e] <= owed_q[e] +
            ((handshake && due_binned && in_data_i.tag.view_last && due_epoch == 1'(e)) ? 1 : 0) -
            ((merge_valid_o && out_data_o.tag.view_last && merge_epoch_o == 1'(e)) ? 1 : 0);
      end
    end
  end

  due_beats_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) due_count_q - left_count_q <= DUE_RING)
  else $error("%0d beats due and not yet left", due_count_q - left_count_q);

  beat_not_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take |-> due_waiting)
  else $error("beat %0d left before it was due", out_data_o.tag.index);

  beat_epoch_of_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && due_waiting |-> out_data_o.tag.epoch == due_head.epoch)
  else
    $error(
        "beat %0d left with epoch %0d of a view of epoch %0d",
        out_data_o.tag.index,
        out_data_o.tag.epoch,
        due_head.epoch
    );

  beat_binned_of_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && due_waiting |-> out_data_o.binned == due_head.binned)
  else
    $error(
        "beat %0d left with binned %0d in a view with binned %0d",
        out_data_o.tag.index,
        out_data_o.binned,
        due_head.binned
    );

  beat_index_of_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && due_waiting |-> int'(out_data_o.tag.index) == due_head.index &&
      out_data_o.tag.view_first == (due_head.index == 0) &&
      out_data_o.tag.view_last == due_head.view_last)
  else
    $error(
        "beat %0d (first %0d, last %0d) left in place of beat %0d (last %0d)",
        out_data_o.tag.index,
        out_data_o.tag.view_first,
        out_data_o.tag.view_last,
        due_head.index,
        due_head.view_last
    );

  unbinned_tag_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && due_waiting && !due_head.binned |->
      {out_data_o.tag.index, out_data_o.tag.row_end, out_data_o.tag.view_first,
       out_data_o.tag.view_last, out_data_o.tag.epoch, out_data_o.tag.wide, out_data_o.tag.bad,
       out_data_o.tag.flags} ==
      {due_head.pixel.tag.index, due_head.pixel.tag.row_end, due_head.pixel.tag.view_first,
       due_head.pixel.tag.view_last, due_head.pixel.tag.epoch, due_head.pixel.tag.wide,
       due_head.pixel.tag.bad, due_head.pixel.tag.flags})
  else $error("pixel %0d left with a tag other than its own", due_head.index);

  block_row_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && due_waiting && due_head.binned |-> out_data_o.tag.row_end == due_head.row_end)
  else $error("block %0d left with row end %0d", due_head.index, out_data_o.tag.row_end);

  block_members_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && due_waiting && due_head.binned |->
      1 - int'(merge_delta_o) == int'(due_head.members))
  else
    $error(
        "block %0d took %0d members of %0d",
        due_head.index,
        1 - int'(merge_delta_o),
        due_head.members
    );

  flight_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_low >= 0)
  else $error("in-flight counts %0d and %0d", flight_q[0], flight_q[1]);

  // Every binned view whose last pixel is inside keeps at least one pixel counted until its last
  // block leaves, from the unit's structure alone.
  for (genvar e = 0; e < 2; e++) begin : g_owed
    owed_views_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) flight_q[e] >= int'(owed_q[e]))
    else $error("epoch %0d in flight %0d with %0d views ending inside", e, flight_q[e], owed_q[e]);
  end

  last_held_in_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && (issue_d.last_held || issue_d.last_taken) |->
      state_q == STATE_FLUSH && issue_d.upper == issue_d.last_held &&
      !(issue_d.last_held && issue_d.last_taken))
  else $error("block %0d holds or takes the view's last pixel out of place", issue_d.index);

  // When a view's last beat leaves, only the pixels of its epoch taken after its last pixel are
  // still counted.
  flight_at_view_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && due_waiting && due_head.view_last |-> flight_end == flight_later)
  else
    $error(
        "in-flight count %0d of epoch %0d at the end of a view, %0d pixels taken since",
        flight_end,
        due_head.epoch,
        flight_later
    );

  // DRIFT REFERENCE AND CLEAR
  // The output side counts the block column of every binned beat and keeps BW and the first
  // pixel's clear of each binned view from its input. Unbinned pixels keep the bits they came with.
  int unsigned drift_views_in_q;
  int unsigned drift_views_out_q;
  int unsigned drift_width_q     [VIEW_RING];
  logic        drift_clear_ring_q[VIEW_RING];
  int unsigned out_column_q;
  int unsigned out_column;
  int unsigned out_width;
  logic        out_clear;
  int unsigned out_left;
  int unsigned out_right;

  assign out_column = out_data_o.tag.view_first ? 0 : out_column_q;
  assign out_width  = drift_width_q[drift_views_out_q%VIEW_RING];
  assign out_clear  = drift_clear_ring_q[drift_views_out_q%VIEW_RING];
  assign out_left   = int'(params_i[out_data_o.tag.epoch].drift_left);
  assign out_right  = int'(params_i[out_data_o.tag.epoch].drift_right);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drift_views_in_q  <= 0;
      drift_views_out_q <= 0;
      out_column_q      <= 0;
    end else begin
      if (handshake && in_binned) begin
        if (in_first) begin
          drift_width_q[drift_views_in_q%VIEW_RING]      <= (int'(in_data_i.row_pixels) + 1) >> 1;
          drift_clear_ring_q[drift_views_in_q%VIEW_RING] <= in_data_i.drift_clear;
        end
        if (in_data_i.tag.view_last) begin
          drift_views_in_q <= drift_views_in_q + 1;
        end
      end
      if (merge_valid_o) begin
        out_column_q <= out_data_o.tag.row_end ? 0 : out_column + 1;
        if (out_data_o.tag.view_last) begin
          drift_views_out_q <= drift_views_out_q + 1;
        end
      end
    end
  end

  block_reference_column :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_valid_o |-> out_data_o.air_reference == (out_column < out_left ||
      out_column + out_right >= out_width))
  else
    $error(
        "block %0d at column %0d of %0d marked reference %0d",
        out_data_o.tag.index,
        out_column,
        out_width,
        out_data_o.air_reference
    );

  block_drift_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_valid_o |-> out_data_o.drift_clear == (out_data_o.tag.view_first && out_clear))
  else $error("block %0d carries drift clear %0d", out_data_o.tag.index, out_data_o.drift_clear);

  unbinned_drift_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && due_waiting && !due_head.binned |->
      out_data_o.air_reference == due_head.pixel.air_reference &&
      out_data_o.drift_clear == due_head.pixel.drift_clear)
  else $error("pixel %0d left with drift bits other than its own", due_head.index);

  // The last of the PAIRS blocks that a last pixel in an even row makes due waits longest. That
  // pixel needs no place, so four beats can be ahead of the flush, the first loaded into the
  // output register two or more cycles before the pixel. With R the longest output stall so far,
  // that beat leaves within R - 1 cycles of the pixel, and each of the PAIRS + 3 beats after it
  // within R + 1 cycles of the one before, since a flush block issues as soon as a place frees.
  // This gives PAIRS + 2 + (PAIRS + 4) x R. With no stall the flush issues a block in every cycle
  // from the one after the pixel, and each leaves 3 cycles after its issue, which gives PAIRS + 3.
  latency_after_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      due_waiting |-> cycle_q - due_head.cycle <= LATENCY_BASE + LATENCY_STALLS * stall_seen)
  else
    $error(
        "beat %0d not left %0d cycles after due with output stalls of %0d",
        due_head.index,
        cycle_q - due_head.cycle,
        stall_seen
    );

`endif

endmodule
