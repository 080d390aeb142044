// Formal harness: block order, block count, members, in-flight count and progress of the binning unit.
module pmd_binning_flow_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG            = PMD_CFG_DEFAULT,
    parameter int unsigned STALL_MAX      = 3,
    parameter int unsigned WAIT_BASE      = (CFG.ROW_MAX >> 1) + 2,
    parameter int unsigned WAIT_STALLS    = (CFG.ROW_MAX >> 1) + 1,
    parameter int unsigned LATENCY_BASE   = (CFG.ROW_MAX >> 1) + 3,
    parameter int unsigned LATENCY_STALLS = (CFG.ROW_MAX >> 1) + 4,
    parameter logic [3:0]  CHECKS         = 4'b1111,  // latency, input wait, members and order
    parameter logic        CHECK_OWED     = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                             in_valid_i,
    input logic                             in_view_last_i,
    input logic                             in_row_end_i,     // rows of a wide view
    input logic [column_width(CFG):0]       in_row_pixels_i,  // sampled at view_first
    input logic                             in_epoch_i,
    input logic                             in_wide_i,
    input logic [FLAG_W-1:0]                in_flags_i,
    input logic                             in_bad_i,
    input logic                             out_ready_i,
    input logic [1:0]                       binning_i,        // MODES.BINNING of each epoch
    input logic                             watch_view_i,
    input logic                             watch_pixel_i,
    input logic                             watch_beat_i,
    input logic [pixel_width(CFG):0]        watch_offset_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned ROW_MAX = CFG.ROW_MAX;
  localparam int unsigned COLUMN_W = column_width(CFG);
  localparam int unsigned WIDTH_W = COLUMN_W + 1;
  localparam int unsigned COUNT_W = PIX_W + 1;  // pixels or blocks of one view
  localparam int unsigned ORDER_W = 6;  // beats due and not yet left stay far below 2^ORDER_W
  localparam int unsigned VIEWS_W = 3;
  localparam int unsigned FLIGHT_W = 7;
  localparam int unsigned AGE_W = 7;
  localparam int unsigned RUN_W = 4;

  // Data words and the parameters but the binning bit stay 0, because no property below reads
  // them.
  function automatic window_pixel_t free_pixel();
    return '0;
  endfunction

  function automatic pmd_params_t [1:0] free_params();
    return '0;
  endfunction

  `include "pmd_binning_env.svh"

  // BLOCKS CLOSED
  logic [COUNT_W-1:0] closed_q;  // blocks closed by the view's pixels so far
  logic [COUNT_W-1:0] blocks_q;  // BW for every block row that the view has started
  logic [COUNT_W-1:0] closed;
  logic [COUNT_W-1:0] blocks;
  logic [AGE_W-1:0]   wait_run_q;

  assign closed = view_first ? '0 : closed_q;
  assign blocks = view_first ? '0 : blocks_q;

  // BLOCKS DUE
  // A binned pixel in an odd row closes the block of its column pair at an odd column or at its
  // row end, and the view's last pixel makes every block of the view that is still open due. An
  // unbinned pixel is due at its own handshake.
  logic                in_binned;
  logic [COLUMN_W-1:0] frame_pairs;  // BW of the input view
  logic [COUNT_W-1:0]  frame_blocks;  // BW * BH once the pixel has entered, if it is the last
  logic                in_closes;
  logic [COUNT_W-1:0]  new_due;

  assign in_binned    = binning_i[epoch] && !wide;
  assign frame_pairs  = COLUMN_W'((row_pixels + 1'b1) >> 1);
  assign frame_blocks = blocks + ((column == '0 && !row[0]) ? COUNT_W'(frame_pairs) : '0);
  assign in_closes    = row[0] && (column[0] || row_end);

  always_comb begin
    new_due = '0;
    if (in_taken) begin
      if (!in_binned) begin
        new_due = COUNT_W'(1);
      end else if (in_view_last_i) begin
        new_due = frame_blocks - closed;
      end else if (in_closes) begin
        new_due = COUNT_W'(1);
      end
    end
  end

  // COUNTS
  logic [ORDER_W-1:0] due_q;  // beats due, modulo 2^ORDER_W
  logic [ORDER_W-1:0] out_order_q;  // beats taken, modulo 2^ORDER_W
  logic [ORDER_W-1:0] outstanding;
  logic [VIEWS_W-1:0] views_q;  // views entered and not yet ended at the output
  logic               out_view_end;

  assign outstanding  = due_q - out_order_q;
  assign out_view_end = out_taken && out_pixel.tag.view_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q    <= '0;
      blocks_q    <= '0;
      wait_run_q  <= '0;
      due_q       <= '0;
      out_order_q <= '0;
      views_q     <= '0;
    end else begin
      if (in_taken) begin
        closed_q <= closed + COUNT_W'(in_binned && in_closes);
        blocks_q <= frame_blocks;
      end
      wait_run_q <= in_waiting ? wait_run_q + 1'b1 : '0;
      due_q      <= due_q + ORDER_W'(new_due);
      if (out_taken) begin
        out_order_q <= out_order_q + 1'b1;
      end
      views_q <= views_q + VIEWS_W'(in_taken && view_first) - VIEWS_W'(out_view_end);
    end
  end

  // WATCHED VIEW
  // The harness follows one view from its first pixel to its last beat. Its beats are those
  // that leave once every view before it has ended at the output.
  logic                watching_q;
  logic [VIEWS_W-1:0]  ahead_q;  // views before it still to end at the output
  logic                watched_epoch_q;
  logic                watched_binned_q;
  logic [WIDTH_W-1:0]  watched_width_q;
  logic [COLUMN_W-1:0] watched_pairs_q;  // BW
  logic [COUNT_W-1:0]  watched_pixels_q;  // pixels entered so far, PPV once ended
  logic                watched_ended_q;  // its last pixel has entered
  logic [COUNT_W-1:0]  watched_blocks_q;  // BW * BH, once ended
  logic [FLIGHT_W-1:0] later_q;  // pixels of its epoch taken after its last pixel
  logic [COUNT_W-1:0]  expect_q;  // index of its next beat
  logic [COUNT_W:0]    block_base_q;  // position of the first member of the next block, if binned
  logic [COLUMN_W-1:0] block_column_q;
  logic [COUNT_W-1:0]  entered_sum_q;
  logic                pixel_watching_q;
  tag_t                pixel_q;
  logic                watch_start;
  logic                watched_out;
  logic                watched_last_out;
  logic [MEMBER_W-1:0] entered;
  logic [MEMBER_W-1:0] entered_expected;
  logic [FLIGHT_W-1:0] later;

  assign watch_start = !watching_q && in_taken && view_first && watch_view_i;
  assign watched_out = watching_q && ahead_q == '0 && out_taken;
  assign watched_last_out = watched_out && out_pixel.tag.view_last;
  assign entered = MEMBER_W'(1) - MEMBER_W'(merge_delta);
  assign later = later_q + FLIGHT_W'(in_taken && epoch == watched_epoch_q && watched_ended_q);

  // Members of a block that are pixels of the view: in the frame's columns and, once the view
  // has ended, before its last pixel.
  always_comb begin
    logic [COUNT_W+1:0] position;
    logic [WIDTH_W:0]   member_column;
    entered_expected = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        member_column = (WIDTH_W + 1)'({block_column_q, 1'(j)});
        position = (COUNT_W + 2)'(block_base_q) + (COUNT_W + 2)'(member_column) +
            ((i == 1) ? (COUNT_W + 2)'(watched_width_q) : '0);
        if (member_column < (WIDTH_W + 1)'(watched_width_q) &&
            (!watched_ended_q || position < (COUNT_W + 2)'(watched_pixels_q))) begin
          entered_expected = entered_expected + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q       <= 1'b0;
      ahead_q          <= '0;
      watched_epoch_q  <= 1'b0;
      watched_binned_q <= 1'b0;
      watched_width_q  <= '0;
      watched_pairs_q  <= '0;
      watched_pixels_q <= '0;
      watched_ended_q  <= 1'b0;
      watched_blocks_q <= '0;
      later_q          <= '0;
      expect_q         <= '0;
      block_base_q     <= '0;
      block_column_q   <= '0;
      entered_sum_q    <= '0;
      pixel_watching_q <= 1'b0;
      pixel_q          <= '0;
    end else if (watch_start) begin
      watching_q       <= 1'b1;
      ahead_q          <= views_q - VIEWS_W'(out_view_end);
      watched_epoch_q  <= in_epoch_i;
      watched_binned_q <= in_binned;
      watched_width_q  <= in_row_pixels_i;
      watched_pairs_q  <= frame_pairs;
      watched_pixels_q <= COUNT_W'(1);
      watched_ended_q  <= in_view_last_i;
      watched_blocks_q <= frame_blocks;
      later_q          <= '0;
      expect_q         <= '0;
      block_base_q     <= '0;
      block_column_q   <= '0;
      entered_sum_q    <= '0;
      pixel_watching_q <= watch_pixel_i;
      pixel_q          <= in_pixel.tag;
    end else if (watching_q) begin
      if (in_taken && !watched_ended_q) begin
        watched_pixels_q <= watched_pixels_q + 1'b1;
        watched_ended_q  <= in_view_last_i;
        watched_blocks_q <= frame_blocks;
        if (!pixel_watching_q && watch_pixel_i) begin
          pixel_watching_q <= 1'b1;
          pixel_q          <= in_pixel.tag;
        end
      end
      later_q <= later;
      if (out_view_end && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (watched_out) begin
        expect_q      <= expect_q + 1'b1;
        entered_sum_q <= entered_sum_q + COUNT_W'(entered);
        if (WIDTH_W'(block_column_q) + 1'b1 == WIDTH_W'(watched_pairs_q)) begin
          block_column_q <= '0;
          block_base_q   <= block_base_q + (COUNT_W + 1)'({watched_width_q, 1'b0});
        end else begin
          block_column_q <= block_column_q + 1'b1;
        end
      end
      if (watched_last_out) begin
        watching_q <= 1'b0;
      end
    end
  end

  // WATCHED BEAT
  // One beat is followed from the cycle in which it becomes due, counted in output order.
  logic               beat_watching_q;
  logic [ORDER_W-1:0] beat_order_q;
  logic [AGE_W-1:0]   age_q;
  logic               beat_start;
  logic               beat_out;

  assign beat_start = !beat_watching_q && new_due != '0 && watch_beat_i;
  assign beat_out   = beat_watching_q && out_taken && out_order_q == beat_order_q;

  always_comb begin
    if (started_q && rst_ni && beat_start) begin
      assume (watch_offset_i < new_due);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_watching_q <= 1'b0;
      beat_order_q    <= '0;
      age_q           <= '0;
    end else if (beat_start) begin
      beat_watching_q <= 1'b1;
      beat_order_q    <= due_q + ORDER_W'(watch_offset_i);
      age_q           <= '0;
    end else if (beat_watching_q) begin
      age_q <= age_q + 1'b1;
      if (beat_out) begin
        beat_watching_q <= 1'b0;
      end
    end
  end

  // OWED VIEWS
  // A binned view owes blocks past its end when its last pixel sits in an even row before the
  // last block column. Its last block then absorbs that pixel in place of the block that holds
  // it. Per epoch, the harness counts the binned views whose last pixel has entered and whose
  // last beat has not left, and for the watched view it keeps the block of its last pixel.
  logic [1:0][VIEWS_W-1:0] owed_q;
  logic                    watched_owed_q;
  logic [COUNT_W-1:0]      watched_holder_q;
  logic                    watched_last_in;
  logic                    watched_owed;
  logic [MEMBER_W-1:0]     absorbed_expected;

  assign watched_last_in = in_taken && in_view_last_i &&
      (watch_start || (watching_q && !watched_ended_q));
  assign watched_owed = watched_ended_q && watched_owed_q;

  always_comb begin
    absorbed_expected = entered_expected;
    if (watched_owed && expect_q == watched_holder_q) begin
      absorbed_expected = absorbed_expected - 1'b1;
    end
    if (watched_owed && expect_q + 1'b1 == watched_blocks_q) begin
      absorbed_expected = absorbed_expected + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q           <= '0;
      watched_owed_q   <= 1'b0;
      watched_holder_q <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        owed_q[e] <= owed_q[e] +
            VIEWS_W'(in_taken && in_binned && in_view_last_i && epoch == 1'(e)) -
            VIEWS_W'(merge_valid && out_pixel.tag.view_last && merge_epoch == 1'(e));
      end
      if (watched_last_in) begin
        watched_owed_q   <= !row[0] && (column >> 1) + 1'b1 < frame_pairs;
        watched_holder_q <= frame_blocks - COUNT_W'(frame_pairs) + COUNT_W'(column >> 1);
      end
    end
  end

  always_comb begin
    if (started_q && rst_ni && CHECK_OWED) begin
      for (int unsigned e = 0; e < 2; e++) begin
        if (owed_q[e] != '0) begin
          assert (flight_q[e] != '0);
        end
      end
    end
  end

  // UNIT ACCOUNTING
  // Helper invariants for the proof above read the unit's registers by name. The count of each
  // epoch is the pixels that the unit holds, in the beats past the sum stage (1 - delta for a
  // block, 1 for a pixel), the block in the sum stage, the open pair, the row RAM entries still
  // to be read and the last pixel held over a flush. Every view whose last pixel is inside has
  // a flush in progress or its last beat inside, and that part holds at least one pixel. The
  // entered field of a row RAM word sits above the padded, saturated and starved bits.
  localparam int unsigned PAIRS = ROW_MAX >> 1;
  localparam int unsigned SKID_DEPTH = 3;
  localparam int unsigned ENTERED_LSB = CFG.BINS + 2;

  function automatic logic [FLIGHT_W-1:0] weight(logic merge,
                                                 logic signed [FLIGHT_DELTA_W-1:0] delta);
    return merge ? FLIGHT_W'(1) - FLIGHT_W'(delta) : FLIGHT_W'(1);
  endfunction

  function automatic logic delta_in_range(logic merge, logic signed [FLIGHT_DELTA_W-1:0] delta);
    return !merge || (delta >= -3 && delta <= 1);
  endfunction

  logic                    input_binned_open;  // a binned view open at the harness input
  logic                    flushing;
  logic [FLIGHT_W-1:0]     pending;  // pixels of the input view not yet in an issued block
  logic [FLIGHT_W-1:0]     issued;  // pixels that the block in the sum stage absorbs
  logic [1:0][FLIGHT_W-1:0] held;  // pixels of each epoch inside the unit
  logic [1:0][VIEWS_W-1:0] ends;  // flushes and last beats of each epoch inside the unit
  logic                    pending_entries_full;
  logic                    last_beats_absorb;
  logic                    deltas_in_range;

  assign input_binned_open = index_q != '0 && binning_i[epoch_q] && !wide_q;
  assign flushing = u_binning.state_q == 1'b1;

  always_comb begin
    logic [1:0]  entered;
    logic        waiting;
    int unsigned slot;
    held                 = '0;
    ends                 = '0;
    pending              = '0;
    issued               = '0;
    pending_entries_full = 1'b1;
    last_beats_absorb    = 1'b1;
    deltas_in_range      = 1'b1;

    // beats past the sum stage
    if (u_binning.block_valid_q) begin
      held[u_binning.block_q.pixel.tag.epoch] += weight(u_binning.block_q.merge,
                                                        u_binning.block_q.delta);
      deltas_in_range &= delta_in_range(u_binning.block_q.merge, u_binning.block_q.delta);
      if (u_binning.block_q.merge && u_binning.block_q.pixel.tag.view_last) begin
        ends[u_binning.block_q.pixel.tag.epoch] += 1'b1;
        last_beats_absorb &= u_binning.block_q.delta <= 0;
      end
    end
    for (int unsigned i = 0; i < SKID_DEPTH; i++) begin
      slot = (32'(u_binning.u_skid.read_ptr_q) + i) % SKID_DEPTH;
      if (i < 32'(u_binning.u_skid.count_q)) begin
        held[u_binning.u_skid.entry_q[slot].pixel.tag.epoch] +=
            weight(u_binning.u_skid.entry_q[slot].merge, u_binning.u_skid.entry_q[slot].delta);
        deltas_in_range &= delta_in_range(u_binning.u_skid.entry_q[slot].merge,
                                          u_binning.u_skid.entry_q[slot].delta);
        if (u_binning.u_skid.entry_q[slot].merge &&
            u_binning.u_skid.entry_q[slot].pixel.tag.view_last) begin
          ends[u_binning.u_skid.entry_q[slot].pixel.tag.epoch] += 1'b1;
          last_beats_absorb &= u_binning.u_skid.entry_q[slot].delta <= 0;
        end
      end
    end
    if (u_binning.out_valid_q) begin
      held[u_binning.out_q.pixel.tag.epoch] += weight(u_binning.out_q.merge, u_binning.out_q.delta);
      deltas_in_range &= delta_in_range(u_binning.out_q.merge, u_binning.out_q.delta);
      if (u_binning.out_q.merge && u_binning.out_q.pixel.tag.view_last) begin
        ends[u_binning.out_q.pixel.tag.epoch] += 1'b1;
        last_beats_absorb &= u_binning.out_q.delta <= 0;
      end
    end

    // block in the sum stage
    if (u_binning.issue_valid_q) begin
      issued = FLIGHT_W'(u_binning.issue_q.lower.entered) +
          FLIGHT_W'(u_binning.issue_q.last_taken) - FLIGHT_W'(u_binning.issue_q.last_held);
      if (u_binning.issue_q.upper) begin
        issued += FLIGHT_W'(u_binning.ram_rdata.entered);
      end
      held[u_binning.epoch_q] += issued;
      if (u_binning.issue_q.view_last) begin
        ends[u_binning.epoch_q] += 1'b1;
        last_beats_absorb &= issued != '0;
      end
    end

    // pixels still to be issued
    if (flushing || input_binned_open) begin
      if (!flushing && u_binning.column_odd_q) begin
        pending += FLIGHT_W'(u_binning.acc_q.entered);
        pending_entries_full &= u_binning.acc_q.entered == 2'd1;
      end
      for (int unsigned c = 0; c < PAIRS; c++) begin
        entered = u_binning.u_row_ram.g_array.mem[c][ENTERED_LSB+:2];
        if (flushing) begin
          waiting = 32'(u_binning.flush_pair_q) <= c && c <= 32'(u_binning.flush_upper_last_q);
        end else if (u_binning.row_odd_q) begin
          waiting = 32'(u_binning.pair_q) <= c && c <= 32'(u_binning.pair_last_q);
        end else begin
          waiting = c < 32'(u_binning.pair_q);
        end
        if (waiting) begin
          pending += FLIGHT_W'(entered);
          pending_entries_full &= entered != '0 && entered != '1;
        end
      end
      if (flushing && u_binning.flush_owed_q &&
          u_binning.flush_pair_q > u_binning.flush_upper_last_q) begin
        pending += 1'b1;
      end
      held[u_binning.epoch_q] += pending;
    end
    if (flushing) begin
      ends[u_binning.epoch_q] += 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni && CHECK_OWED) begin
      // counts
      assert (held == flight_q);
      assert (ends == owed_q);
      for (int unsigned e = 0; e < 2; e++) begin
        assert (!flight_q[e][FLIGHT_W-1]);
      end

      // parts of the count
      assert (pending_entries_full);
      assert (last_beats_absorb);
      assert (deltas_in_range);
      if (u_binning.issue_valid_q) begin
        assert (u_binning.issue_q.lower.entered != '1);
        assert (!u_binning.issue_q.upper || (u_binning.ram_rdata.entered != '0 &&
                                             u_binning.ram_rdata.entered != '1));
        assert (!u_binning.issue_q.last_held || (u_binning.issue_q.upper &&
                                                 u_binning.issue_q.lower.entered == '0));
        assert (!u_binning.issue_q.last_taken || (!u_binning.issue_q.upper &&
                                                  u_binning.issue_q.lower.entered == '0));
      end
      assert (!flushing || pending != '0);

      // input position
      for (int unsigned e = 0; e < 2; e++) begin
        assert (epoch_open_q[e] == (index_q != '0 && epoch_q == 1'(e)));
      end
      if (index_q != '0 && !wide_q) begin
        assert (row_pixels_q != '0 && 32'(row_pixels_q) <= ROW_MAX);
        assert (WIDTH_W'(column_q) < row_pixels_q);
        assert (32'(index_q) == 32'(row_q) * 32'(row_pixels_q) + 32'(column_q));
      end
      if (!input_binned_open) begin
        assert (!u_binning.column_odd_q);
      end
      if (input_binned_open) begin
        assert (!flushing && u_binning.epoch_q == epoch_q);
        assert (u_binning.row_odd_q == row_q[0] && u_binning.column_odd_q == column_q[0]);
        assert (32'(u_binning.pair_q) == 32'(column_q >> 1));
        assert (32'(u_binning.pair_last_q) + 1 == 32'(frame_pairs));
      end
      if (flushing) begin
        assert (u_binning.flush_pair_q <= u_binning.pair_last_q);
        assert (u_binning.flush_owed_q ? u_binning.flush_upper_last_q < u_binning.pair_last_q :
                                         u_binning.flush_upper_last_q == u_binning.pair_last_q);
      end
      assert (32'(u_binning.pair_last_q) < PAIRS);

      // places and skid
      assert (32'(u_binning.u_skid.count_q) <= SKID_DEPTH);
      assert (32'(u_binning.u_skid.read_ptr_q) < SKID_DEPTH);
      assert (32'(u_binning.u_skid.write_ptr_q) ==
              (32'(u_binning.u_skid.read_ptr_q) + 32'(u_binning.u_skid.count_q)) % SKID_DEPTH);
      assert (32'(u_binning.stored_q) ==
              32'(u_binning.u_skid.count_q) + 32'(u_binning.out_valid_q));
      assert (32'(u_binning.issue_valid_q) + 32'(u_binning.block_valid_q) +
              32'(u_binning.stored_q) <= SKID_DEPTH + 1);
    end
  end

  // The count of a view of one pixel in rows of 3 rests on that pixel alone while its block past
  // the view is still to leave.
  always_comb begin
    if (started_q && rst_ni) begin
      cover (watching_q && watched_binned_q && watched_ended_q && watched_width_q == WIDTH_W'(3) &&
             watched_pixels_q == COUNT_W'(1) && expect_q == COUNT_W'(1) &&
             flight_q[watched_epoch_q] == FLIGHT_W'(1));
    end
  end

  // BOUNDS
  localparam logic [AGE_W-1:0] WAIT_BOUND = AGE_W'(WAIT_BASE + times(WAIT_STALLS, STALL_MAX));
  localparam logic [AGE_W-1:0] LATENCY_BOUND =
      AGE_W'(LATENCY_BASE + times(LATENCY_STALLS, STALL_MAX));

  // PROPERTIES
  always_comb begin
    if (started_q && rst_ni) begin
      if (CHECKS[0]) begin
        // beats leave only once due, and never more than were due
        if (out_taken) begin
          assert (outstanding != '0);
        end
        assert (!outstanding[ORDER_W-1]);
        assert (out_taken || !merge_valid);
      end

      if (CHECKS[1]) begin
        for (int unsigned e = 0; e < 2; e++) begin
          assert (!flight_q[e][FLIGHT_W-1]);
        end
        if (watched_out && watched_binned_q) begin
          assert (entered == absorbed_expected);
        end
        if (watched_last_out) begin
          if (watched_binned_q) begin
            assert (entered_sum_q + COUNT_W'(entered) == watched_pixels_q);
          end
          assert (flight[watched_epoch_q] == later);
        end
      end

      if (CHECKS[0]) begin

        // beats of the watched view
        if (watched_out) begin
          assert (out_pixel.tag.epoch == watched_epoch_q);
          assert (out_pixel.binned == watched_binned_q);
          assert (merge_valid == watched_binned_q);
          assert (COUNT_W'(out_pixel.tag.index) == expect_q);
          assert (out_pixel.tag.view_first == (expect_q == '0));
          if (watched_binned_q) begin
            assert (out_pixel.tag.row_end ==
                    (WIDTH_W'(block_column_q) + 1'b1 == WIDTH_W'(watched_pairs_q)));
            assert (out_pixel.tag.view_last ==
                    (watched_ended_q && expect_q + 1'b1 == watched_blocks_q));
          end else begin
            assert (out_pixel.tag.view_last ==
                    (watched_ended_q && expect_q + 1'b1 == watched_pixels_q));
            if (pixel_watching_q && out_pixel.tag.index == pixel_q.index) begin
              assert (out_pixel.tag.row_end == pixel_q.row_end);
              assert (out_pixel.tag.view_last == pixel_q.view_last);
              assert (out_pixel.tag.wide == pixel_q.wide);
              assert (out_pixel.tag.bad == pixel_q.bad);
              assert (out_pixel.tag.flags == pixel_q.flags);
            end
          end
        end
      end

      if (CHECKS[2] && in_waiting) begin
        assert (wait_run_q < WAIT_BOUND);
      end
      if (CHECKS[3]) begin
        if (beat_watching_q) begin
          assert (age_q < LATENCY_BOUND);
        end
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_q && rst_ni) begin
      cover (watched_last_out && watched_binned_q && watched_width_q == WIDTH_W'(3) &&
             watched_pixels_q == COUNT_W'(7));
      cover (watched_last_out && watched_binned_q && watched_width_q == WIDTH_W'(1) &&
             watched_pixels_q == COUNT_W'(5) && views_q == VIEWS_W'(2));
    end
  end

endmodule
