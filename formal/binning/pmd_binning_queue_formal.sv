// Formal harness: block order, members, in-flight count and latency of the binning unit.
module pmd_binning_queue_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG            = PMD_CFG_DEFAULT,
    parameter int unsigned STALL_MAX      = 3,
    parameter int unsigned LATENCY_BASE   = (CFG.ROW_MAX >> 1) + 3,
    parameter int unsigned LATENCY_STALLS = (CFG.ROW_MAX >> 1) + 4,
    parameter logic [3:0]  CHECKS         = 4'b1111,  // in-flight count, latency, members and order
    parameter bit          FREE_DATA      = 1'b0,
    parameter int unsigned DATA_W         = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                       in_valid_i,
    input logic                       in_view_last_i,
    input logic                       in_row_end_i,     // rows of a wide view
    input logic [column_width(CFG):0] in_row_pixels_i,  // sampled at view_first
    input logic                       in_epoch_i,
    input logic                       in_wide_i,
    input logic [FLAG_W-1:0]          in_flags_i,
    input logic                       in_bad_i,
    input logic                       out_ready_i,
    input logic [1:0]                 binning_i,        // MODES.BINNING of each epoch
    input logic                       watch_beat_i,
    input logic [pixel_width(CFG):0]  watch_offset_i,
    input logic [DATA_W-1:0]          in_data_i,  // data, sequence number and unused fields
    input pmd_params_t [1:0]          params_free_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned ROW_MAX = CFG.ROW_MAX;
  localparam int unsigned PAIRS = ROW_MAX >> 1;
  localparam int unsigned PLACES = 4;  // sum stage, block register, skid and output register
  localparam int unsigned SKID_DEPTH = PLACES - 1;
  localparam int unsigned COLUMN_W = column_width(CFG);
  localparam int unsigned WIDTH_W = COLUMN_W + 1;
  localparam int unsigned COUNT_W = PIX_W + 1;  // pixels or blocks of one view
  localparam int unsigned ORDER_W = 6;
  localparam int unsigned RING = 1 << $clog2(PLACES + PAIRS + 1);
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned FLIGHT_W = 7;
  localparam int unsigned AGE_W = 7;
  localparam int unsigned RUN_W = 4;
  localparam int unsigned PLACE_COUNT_W = 3;

  // The row RAM holds a partial_t of pmd_binning, whose low bits are padded, saturated, the
  // starved bits and then entered.
  localparam int unsigned ENTERED_LSB = BINS + 2;

  // With FREE_DATA the data words, the sequence number, the fields that the neighbour unit sets
  // and the parameters but the binning bit are free in every cycle, so the proof holds whatever
  // the unit before sends and the register file holds. Otherwise they stay 0.
  function automatic window_pixel_t free_pixel();
    return FREE_DATA ? window_pixel_t'(in_data_i) : '0;
  endfunction

  function automatic pmd_params_t [1:0] free_params();
    return FREE_DATA ? params_free_i : '0;
  endfunction

  `include "pmd_binning_env.svh"

  // BLOCK GEOMETRY
  logic                in_binned;
  logic [COLUMN_W-1:0] pairs;  // BW of the input view
  logic                in_closes;
  logic [COUNT_W-1:0]  row_base;  // frame position of the block row's first pixel
  logic [COUNT_W-1:0]  closed_members;  // pixels of the view in blocks already due
  logic [COUNT_W-1:0]  block_first;  // block columns that the pixel makes due
  logic [COUNT_W-1:0]  block_end;
  logic                in_owed;  // the view's last block has no pixel of the view

  assign in_binned = binning_i[epoch] && !wide;
  assign pairs     = COLUMN_W'((row_pixels + 1'b1) >> 1);
  assign in_closes = row[0] && (column[0] || row_end);
  assign row_base  = COUNT_W'(row >> 1) * COUNT_W'({row_pixels, 1'b0});
  assign closed_members = row_base + (row[0] ? COUNT_W'({column >> 1, 2'b00}) : '0);

  always_comb begin
    block_first = '0;
    block_end   = '0;
    if (in_view_last_i) begin
      block_first = row[0] ? COUNT_W'(column >> 1) : '0;
      block_end   = COUNT_W'(pairs);
    end else if (in_closes) begin
      block_first = COUNT_W'(column >> 1);
      block_end   = COUNT_W'(column >> 1) + 1'b1;
    end
  end

  // frame positions of block column c of the pixel's block row, before the given count
  function automatic logic [MEMBER_W-1:0] block_members(logic [WIDTH_W-1:0] width,
                                                        logic [COUNT_W-1:0] base,
                                                        logic [COUNT_W-1:0] block_column,
                                                        logic [COUNT_W-1:0] pixels);
    logic [MEMBER_W-1:0] result;
    logic [COUNT_W+1:0]  member_column;
    logic [COUNT_W+1:0]  position;
    result = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        member_column = (COUNT_W + 2)'({block_column, 1'b0}) + (COUNT_W + 2)'(j);
        position = (COUNT_W + 2)'(base) + member_column + ((i == 1) ? (COUNT_W + 2)'(width) : '0);
        if (member_column < (COUNT_W + 2)'(width) && position < (COUNT_W + 2)'(pixels)) begin
          result = result + 1'b1;
        end
      end
    end
    return result;
  endfunction

  assign in_owed = in_view_last_i &&
      block_members(row_pixels, row_base, COUNT_W'(pairs) - 1'b1, COUNT_W'(index_q) + 1'b1) == '0;

  // The last pixel of a view that owes blocks is absorbed by the view's last block.
  function automatic logic [MEMBER_W-1:0] block_absorbed(logic [COUNT_W-1:0] block_column);
    logic [MEMBER_W-1:0] result;
    result = block_members(row_pixels, row_base, block_column, COUNT_W'(index_q) + 1'b1);
    if (in_owed && block_column == COUNT_W'(column >> 1)) begin
      result = result - 1'b1;
    end
    if (in_owed && block_column == COUNT_W'(pairs) - 1'b1) begin
      result = result + 1'b1;
    end
    return result;
  endfunction

  // DUE BEATS
  // Every beat is entered in output order when it becomes due: an unbinned pixel at its
  // handshake, a block at the handshake of the pixel in an odd row that closes its column pair,
  // and every block still open at the handshake of the view's last pixel.
  typedef struct packed {
    logic [PIX_W-1:0]    index;
    logic                row_end;
    logic                view_last;
    logic                epoch;
    logic                binned;
    logic                wide;
    logic                bad;
    logic [FLAG_W-1:0]   flags;
    logic [MEMBER_W-1:0] members;  // pixels of the view that a block absorbs, 1 for a pixel
    logic [COUNT_W-1:0]  prior;  // pixels of the view in the blocks before it
    logic [COUNT_W-1:0]  pixels;  // pixels of the view, for its last beat
    logic [FLIGHT_W-1:0] epoch_taken;  // pixels of the epoch taken up to the view's last pixel
  } due_t;

  logic [ORDER_W-1:0]       due_q;  // beats due, modulo 2^ORDER_W
  logic [ORDER_W-1:0]       out_order_q;  // beats taken, modulo 2^ORDER_W
  logic [ORDER_W-1:0]       outstanding;
  logic [ORDER_W-1:0]       new_due;
  due_t                     ring_q      [RING];
  due_t                     head;
  logic [1:0][FLIGHT_W-1:0] taken_q;  // pixels of each epoch taken, modulo 2^FLIGHT_W
  logic [1:0][FLIGHT_W-1:0] taken;

  assign outstanding = due_q - out_order_q;
  assign new_due = !in_taken ? '0 : !in_binned ? ORDER_W'(1) : ORDER_W'(block_end - block_first);
  assign head = ring_q[RING_W'(out_order_q)];

  always_comb begin
    taken = taken_q;
    if (in_taken) begin
      taken[epoch] = taken_q[epoch] + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_taken) begin
      if (!in_binned) begin
        ring_q[RING_W'(due_q)] <= '{
            index: index_q,
            row_end: row_end,
            view_last: in_view_last_i,
            epoch: epoch,
            binned: 1'b0,
            wide: wide,
            bad: in_bad_i,
            flags: in_flags_i,
            members: MEMBER_W'(1),
            prior: '0,
            pixels: COUNT_W'(index_q) + 1'b1,
            epoch_taken: taken[epoch]
        };
      end else begin
        logic [COUNT_W-1:0] prior;
        prior = closed_members;
        for (int unsigned c = 0; c < PAIRS; c++) begin
          if (COUNT_W'(c) >= block_first && COUNT_W'(c) < block_end) begin
            ring_q[RING_W'(due_q + ORDER_W'(COUNT_W'(c) - block_first))] <= '{
                index: PIX_W'(COUNT_W'(row >> 1) * COUNT_W'(pairs) + COUNT_W'(c)),
                row_end: c + 1 == 32'(pairs),
                view_last: in_view_last_i && c + 1 == 32'(pairs),
                epoch: epoch,
                binned: 1'b1,
                wide: 1'b0,
                bad: 1'b0,
                flags: '0,
                members: block_absorbed(COUNT_W'(c)),
                prior: prior,
                pixels: COUNT_W'(index_q) + 1'b1,
                epoch_taken: taken[epoch]
            };
            prior = prior + COUNT_W'(block_absorbed(COUNT_W'(c)));
          end
        end
      end
    end
  end

  // COUNTS
  logic [COUNT_W-1:0]  out_members_q;  // members of the output view's blocks so far
  logic [MEMBER_W-1:0] entered;

  assign entered = MEMBER_W'(1) - MEMBER_W'(merge_delta);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q         <= '0;
      out_order_q   <= '0;
      taken_q       <= '0;
      out_members_q <= '0;
    end else begin
      due_q   <= due_q + new_due;
      taken_q <= taken;
      if (out_taken) begin
        out_order_q   <= out_order_q + 1'b1;
        out_members_q <= out_pixel.tag.view_last ? '0 : out_members_q + COUNT_W'(entered);
      end
    end
  end

  // BEATS INSIDE THE UNIT
  // Every beat that is due sits in one place of the unit, in output order: the output register,
  // the skid from its read pointer, the block register, the sum stage, and the blocks of a flush
  // still to issue.
  typedef struct packed {
    logic [PIX_W-1:0]    index;
    logic                row_end;
    logic                view_first;
    logic                view_last;
    logic                epoch;
    logic                binned;
    logic                merge;
    logic                wide;
    logic                bad;
    logic [FLAG_W-1:0]   flags;
    logic [MEMBER_W-1:0] entered;
  } seen_t;

  localparam int unsigned FLUSH_SLOT = SKID_DEPTH + 3;  // first of the flush blocks
  localparam int unsigned SLOTS = FLUSH_SLOT + PAIRS;
  localparam int unsigned SKID_W = clog2_min1(SKID_DEPTH);
  localparam int unsigned PAIR_INDEX_W = clog2_min1(PAIRS);

  seen_t [SLOTS-1:0]       slot;
  logic  [SLOTS-1:0]       slot_valid;
  logic  [SLOTS-1:0][RING_W-1:0] slot_position;
  logic  [ORDER_W-1:0]     held;  // beats inside the unit
  logic                    flushing;
  logic  [PAIRS-1:0][MEMBER_W-1:0] ram_entered;

  assign flushing = u_binning.state_q == 1'b1;

  for (genvar p = 0; p < PAIRS; p++) begin : g_ram_entered
    assign ram_entered[p] =
        MEMBER_W'(u_binning.u_row_ram.g_array.mem[p][ENTERED_LSB+:2]);
  end

  function automatic seen_t seen_of(window_pixel_t pixel, logic merge,
                                    logic signed [FLIGHT_DELTA_W-1:0] delta);
    seen_t result;
    result.index      = pixel.tag.index;
    result.row_end    = pixel.tag.row_end;
    result.view_first = pixel.tag.view_first;
    result.view_last  = pixel.tag.view_last;
    result.epoch      = pixel.tag.epoch;
    result.binned     = pixel.binned;
    result.merge      = merge;
    result.wide       = pixel.tag.wide;
    result.bad        = pixel.tag.bad;
    result.flags      = pixel.tag.flags;
    result.entered    = MEMBER_W'(1) - MEMBER_W'(delta);
    return result;
  endfunction

  always_comb begin
    logic [ORDER_W-1:0] count;
    logic [SKID_W:0]    entry;
    logic [PIX_W:0]     pair;
    slot          = '0;
    slot_valid    = '0;
    slot_position = '0;
    count         = '0;

    // output register and skid
    slot_valid[0]    = u_binning.out_valid_q;
    slot_position[0] = RING_W'(out_order_q);
    slot[0] = seen_of(u_binning.out_q.pixel, u_binning.out_q.merge, u_binning.out_q.delta);
    count = count + ORDER_W'(u_binning.out_valid_q);
    for (int unsigned k = 0; k < SKID_DEPTH; k++) begin
      entry = (SKID_W + 1)'(u_binning.u_skid.read_ptr_q) + (SKID_W + 1)'(k);
      if (32'(entry) >= SKID_DEPTH) begin
        entry = entry - (SKID_W + 1)'(SKID_DEPTH);
      end
      slot_valid[1+k]    = 32'(u_binning.u_skid.count_q) > k;
      slot_position[1+k] = RING_W'(out_order_q + count);
      slot[1+k] = seen_of(u_binning.u_skid.entry_q[SKID_W'(entry)].pixel,
                          u_binning.u_skid.entry_q[SKID_W'(entry)].merge,
                          u_binning.u_skid.entry_q[SKID_W'(entry)].delta);
      count = count + ORDER_W'(slot_valid[1+k]);
    end

    // block register and sum stage
    slot_valid[SKID_DEPTH+1]    = u_binning.block_valid_q;
    slot_position[SKID_DEPTH+1] = RING_W'(out_order_q + count);
    slot[SKID_DEPTH+1] = seen_of(u_binning.block_q.pixel, u_binning.block_q.merge,
                                 u_binning.block_q.delta);
    count = count + ORDER_W'(u_binning.block_valid_q);
    slot_valid[SKID_DEPTH+2]    = u_binning.issue_valid_q;
    slot_position[SKID_DEPTH+2] = RING_W'(out_order_q + count);
    slot[SKID_DEPTH+2] = seen_of(u_binning.block_beat.pixel, u_binning.block_beat.merge,
                                 u_binning.block_beat.delta);
    count = count + ORDER_W'(u_binning.issue_valid_q);

    // blocks of the flush still to issue
    for (int unsigned m = 0; m < PAIRS; m++) begin
      pair = (PIX_W + 1)'(u_binning.flush_pair_q) + (PIX_W + 1)'(m);
      slot_valid[FLUSH_SLOT+m] = flushing && pair <= (PIX_W + 1)'(u_binning.pair_last_q);
      slot_position[FLUSH_SLOT+m] = RING_W'(out_order_q + count);
      slot[FLUSH_SLOT+m].index      = u_binning.block_index_q + PIX_W'(m);
      slot[FLUSH_SLOT+m].row_end    = pair == (PIX_W + 1)'(u_binning.pair_last_q);
      slot[FLUSH_SLOT+m].view_first = slot[FLUSH_SLOT+m].index == '0;
      slot[FLUSH_SLOT+m].view_last  = slot[FLUSH_SLOT+m].row_end;
      slot[FLUSH_SLOT+m].epoch      = u_binning.epoch_q;
      slot[FLUSH_SLOT+m].binned     = 1'b1;
      slot[FLUSH_SLOT+m].merge      = 1'b1;
      slot[FLUSH_SLOT+m].entered = (pair <= (PIX_W + 1)'(u_binning.flush_upper_last_q)) ?
          ram_entered[PAIR_INDEX_W'(pair)] : '0;
      if (u_binning.flush_owed_q && pair == (PIX_W + 1)'(u_binning.flush_upper_last_q)) begin
        slot[FLUSH_SLOT+m].entered = slot[FLUSH_SLOT+m].entered - 1'b1;
      end
      if (u_binning.flush_owed_q && pair == (PIX_W + 1)'(u_binning.pair_last_q)) begin
        slot[FLUSH_SLOT+m].entered = slot[FLUSH_SLOT+m].entered + 1'b1;
      end
      count = count + ORDER_W'(slot_valid[FLUSH_SLOT+m]);
    end
    held = count;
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
      assume (ORDER_W'(watch_offset_i) < new_due);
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

  // VIEW AT THE INPUT
  logic               view_binned;  // a binned view is open
  logic [COUNT_W-1:0] open_members;  // its pixels in blocks not yet due
  logic [1:0][FLIGHT_W-1:0] open_flight;

  logic [COUNT_W-1:0] next_block;  // index of its next block

  assign view_binned  = !view_first && in_binned;
  assign next_block = COUNT_W'(row_q >> 1) * COUNT_W'(pairs) +
      (row_q[0] ? COUNT_W'(column_q >> 1) : '0);
  assign open_members = view_binned ? COUNT_W'(index_q) - closed_members : '0;

  always_comb begin
    open_flight = '0;
    open_flight[epoch_q] = FLIGHT_W'(open_members);
  end

  // DUE BEATS IN ORDER
  // Members of each epoch in the due beats from position k on.
  logic [RING:0][1:0][FLIGHT_W-1:0] members_after;

  always_comb begin
    members_after = '0;
    for (int k = RING - 1; k >= 0; k--) begin
      for (int unsigned e = 0; e < 2; e++) begin
        members_after[k][e] = members_after[k+1][e] +
            ((ORDER_W'(k) < outstanding &&
              ring_q[RING_W'(out_order_q+ORDER_W'(k))].epoch == 1'(e)) ?
             FLIGHT_W'(ring_q[RING_W'(out_order_q+ORDER_W'(k))].members) : '0);
      end
    end
  end

  // BOUNDS
  localparam logic [AGE_W-1:0] LATENCY_BOUND =
      AGE_W'(LATENCY_BASE + times(LATENCY_STALLS, STALL_MAX));

  // LEAVING TIMES
  // For every due beat, in output order, the latest cycle from now in which it can leave. The
  // output register leaves within R - S cycles, where S counts its stalls so far, and every later
  // beat within R + 1 cycles of the one before or R cycles after it is loaded. A block register
  // lands now, the sum stage in the next cycle and a flush block two cycles after its issue. A
  // flush block issues one cycle after the one before and once an output has freed its place.
  localparam int unsigned TIME_W = 8;
  localparam logic [TIME_W-1:0] STALLS = TIME_W'(STALL_MAX);

  logic [SLOTS-1:0][TIME_W-1:0] leave;
  logic [TIME_W-1:0]            beat_leave;

  function automatic logic [TIME_W-1:0] later_of(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_comb begin
    logic [TIME_W-1:0] stalls_left;
    logic [TIME_W-1:0] issue_time;
    logic [TIME_W-1:0] free_time;
    logic [PLACE_COUNT_W:0] places;
    logic [PLACE_COUNT_W:0] stored;
    leave       = '0;
    issue_time  = '0;
    stored      = (PLACE_COUNT_W + 1)'(u_binning.stored_q);
    places      = stored + (PLACE_COUNT_W + 1)'(u_binning.block_valid_q) +
        (PLACE_COUNT_W + 1)'(u_binning.issue_valid_q);
    stalls_left = STALLS - TIME_W'(stall_run_q);
    for (int unsigned q = 0; q < SLOTS; q++) begin
      if (q == 0 && 32'(stored) > 0) begin
        leave[q] = stalls_left;
      end else if (32'(stored) > q) begin
        leave[q] = leave[q-1] + STALLS + 1'b1;
      end else if (32'(stored) == q && u_binning.block_valid_q) begin
        leave[q] = later_of((q == 0) ? '0 : leave[q-1] + STALLS + 1'b1, STALLS + 1'b1);
      end else if (32'(places) == q + 1 && u_binning.issue_valid_q) begin
        leave[q] = later_of((q == 0) ? '0 : leave[q-1] + STALLS + 2'd1, STALLS + 2'd2);
      end else if (32'(places) <= q) begin
        free_time = (q >= PLACES) ? leave[(q>=PLACES)?q-PLACES:0] + 1'b1 : '0;
        if (32'(places) == q) begin
          issue_time = free_time;
        end else begin
          issue_time = later_of(issue_time + 1'b1, free_time);
        end
        leave[q] = later_of((q == 0) ? '0 : leave[q-1] + STALLS + 1'b1, issue_time + STALLS + 2'd3);
      end
    end
    beat_leave = leave[beat_order_q-out_order_q];
  end

  // INVARIANTS
  // They tie the harness's due beats and input position to the registers of the unit, so that
  // the properties below are inductive.
  always_comb begin
    if (started_q && rst_ni) begin

      // places and skid
      assert (u_binning.stored_q == PLACE_COUNT_W'(u_binning.out_valid_q) +
              PLACE_COUNT_W'(u_binning.u_skid.count_q));
      assert (32'(u_binning.issue_valid_q) + 32'(u_binning.block_valid_q) +
              32'(u_binning.stored_q) <= PLACES);
      assert (u_binning.out_valid_q || u_binning.u_skid.count_q == '0);
      assert (32'(u_binning.u_skid.read_ptr_q) < SKID_DEPTH);
      assert (32'(u_binning.u_skid.write_ptr_q) ==
              (32'(u_binning.u_skid.read_ptr_q) + 32'(u_binning.u_skid.count_q)) % SKID_DEPTH);

      // due beats against the places
      assert (held == outstanding);
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (slot_valid[s]) begin
          assert (slot[s].index == ring_q[slot_position[s]].index);
          assert (slot[s].view_first == (ring_q[slot_position[s]].index == '0));
          assert (slot[s].view_last == ring_q[slot_position[s]].view_last);
          assert (slot[s].row_end == ring_q[slot_position[s]].row_end);
          assert (slot[s].epoch == ring_q[slot_position[s]].epoch);
          assert (slot[s].binned == ring_q[slot_position[s]].binned);
          assert (slot[s].merge == ring_q[slot_position[s]].binned);
          if (!ring_q[slot_position[s]].binned) begin
            assert (slot[s].wide == ring_q[slot_position[s]].wide);
            assert (slot[s].bad == ring_q[slot_position[s]].bad);
            assert (slot[s].flags == ring_q[slot_position[s]].flags);
          end else if (CHECKS[1] || CHECKS[3]) begin
            assert (slot[s].entered == ring_q[slot_position[s]].members);
          end
        end
      end

      // due beats of one view, and the last of an open view
      for (int unsigned k = 0; k + 1 < RING; k++) begin
        if (ORDER_W'(k) + 1'b1 < outstanding) begin
          if (ring_q[RING_W'(out_order_q+ORDER_W'(k))].view_last) begin
            assert (ring_q[RING_W'(out_order_q+ORDER_W'(k)+1'b1)].index == '0);
          end else begin
            assert (ring_q[RING_W'(out_order_q+ORDER_W'(k)+1'b1)].index ==
                    ring_q[RING_W'(out_order_q+ORDER_W'(k))].index + 1'b1);
            assert (ring_q[RING_W'(out_order_q+ORDER_W'(k)+1'b1)].binned ==
                    ring_q[RING_W'(out_order_q+ORDER_W'(k))].binned);
            assert (ring_q[RING_W'(out_order_q+ORDER_W'(k)+1'b1)].epoch ==
                    ring_q[RING_W'(out_order_q+ORDER_W'(k))].epoch);
          end
        end
      end
      if (outstanding != '0 && ring_q[RING_W'(due_q-1'b1)].view_last) begin
        assert (view_first || (view_binned && next_block == '0));
      end
      if (outstanding != '0 && !ring_q[RING_W'(due_q-1'b1)].view_last) begin
        assert (!view_first);
        assert (ring_q[RING_W'(due_q-1'b1)].binned == view_binned);
        assert (ring_q[RING_W'(due_q-1'b1)].epoch == epoch_q);
        assert (ring_q[RING_W'(due_q-1'b1)].index + 1'b1 ==
                (view_binned ? PIX_W'(next_block) : index_q));
      end

      // input position
      for (int unsigned e = 0; e < 2; e++) begin
        assert (epoch_open_q[e] == (!view_first && epoch_q == 1'(e)));
      end
      if (flushing) begin
        assert (view_first);
        assert (u_binning.flush_pair_q <= u_binning.pair_last_q);
        assert (u_binning.flush_upper_last_q <= u_binning.pair_last_q);
        assert (u_binning.flush_owed_q == (u_binning.flush_upper_last_q != u_binning.pair_last_q));
      end
      if (!view_first && !wide_q) begin
        assert (row_pixels_q != '0 && 32'(row_pixels_q) <= ROW_MAX);
        assert (WIDTH_W'(column_q) < row_pixels_q);
        assert ((2 * COUNT_W)'(index_q) == (2 * COUNT_W)'(row_q) * (2 * COUNT_W)'(row_pixels_q) +
                (2 * COUNT_W)'(column_q));
      end
      if (view_binned) begin
        assert (u_binning.column_odd_q == column_q[0]);
        assert (u_binning.row_odd_q == row_q[0]);
        assert (32'(u_binning.pair_q) == 32'(column_q >> 1));
        assert (32'(u_binning.pair_last_q) == 32'(pairs) - 1);
        assert (u_binning.epoch_q == epoch_q);
        assert (COUNT_W'(u_binning.block_index_q) == next_block);
      end

      // watched beat
      if (beat_watching_q) begin
        assert (beat_order_q - out_order_q < outstanding);
      end
      if (CHECKS[2]) begin
        assert (32'(stall_run_q) <= STALL_MAX);
        if (stall_run_q != '0) begin
          assert (u_binning.out_valid_q);
        end
        if (beat_watching_q) begin
          assert (TIME_W'(age_q) + beat_leave < TIME_W'(LATENCY_BOUND));
        end
      end

      // members and row RAM
      if (CHECKS[1] || CHECKS[3]) begin
        if (view_binned) begin
          if (column_q[0]) begin
            assert (u_binning.acc_q.entered == 2'd1);
          end
          for (int unsigned p = 0; p < PAIRS; p++) begin
            if (!row_q[0] && 32'(p) < 32'(column_q >> 1)) begin
              assert (ram_entered[p] == MEMBER_W'(2));
            end
            if (row_q[0] && 32'(p) >= 32'(column_q >> 1) && 32'(p) < 32'(pairs)) begin
              assert (ram_entered[p] ==
                      ((2 * p + 1 < 32'(row_pixels_q)) ? MEMBER_W'(2) : MEMBER_W'(1)));
            end
          end
        end
        for (int unsigned k = 0; k < RING; k++) begin
          if (ORDER_W'(k) < outstanding) begin
            assert (ring_q[RING_W'(out_order_q+ORDER_W'(k))].binned ?
                    ring_q[RING_W'(out_order_q+ORDER_W'(k))].members <= MEMBER_W'(4) :
                    ring_q[RING_W'(out_order_q+ORDER_W'(k))].members == MEMBER_W'(1));
            if (CHECKS[1] && ring_q[RING_W'(out_order_q+ORDER_W'(k))].binned &&
                ring_q[RING_W'(out_order_q+ORDER_W'(k))].view_last) begin
              assert (ring_q[RING_W'(out_order_q+ORDER_W'(k))].prior +
                      COUNT_W'(ring_q[RING_W'(out_order_q+ORDER_W'(k))].members) ==
                      ring_q[RING_W'(out_order_q+ORDER_W'(k))].pixels);
            end
          end
          if (CHECKS[1] && ORDER_W'(k) + 1'b1 < outstanding &&
              ring_q[RING_W'(out_order_q+ORDER_W'(k)+1'b1)].binned) begin
            assert (ring_q[RING_W'(out_order_q+ORDER_W'(k)+1'b1)].prior ==
                    (ring_q[RING_W'(out_order_q+ORDER_W'(k))].view_last ? '0 :
                     ring_q[RING_W'(out_order_q+ORDER_W'(k))].prior +
                     COUNT_W'(ring_q[RING_W'(out_order_q+ORDER_W'(k))].members)));
          end
        end
      end

      // output view's members
      if (CHECKS[1]) begin
        if (outstanding == '0) begin
          if (view_first) begin
            assert (out_members_q == '0);
          end
          if (view_binned) begin
            assert (out_members_q == closed_members);
          end
        end else begin
          if (head.binned) begin
            assert (out_members_q == head.prior);
          end
          if (ring_q[RING_W'(due_q-1'b1)].binned && !ring_q[RING_W'(due_q-1'b1)].view_last) begin
            assert (view_binned);
            assert (ring_q[RING_W'(due_q-1'b1)].prior +
                    COUNT_W'(ring_q[RING_W'(due_q-1'b1)].members) == closed_members);
          end
        end
      end

      // in-flight counts
      if (CHECKS[3]) begin
        for (int unsigned e = 0; e < 2; e++) begin
          assert (flight_q[e] == members_after[0][e] + open_flight[e]);
        end
        for (int unsigned k = 0; k < RING; k++) begin
          if (ORDER_W'(k) < outstanding && ring_q[RING_W'(out_order_q+ORDER_W'(k))].view_last) begin
            assert (taken_q[ring_q[RING_W'(out_order_q+ORDER_W'(k))].epoch] -
                    ring_q[RING_W'(out_order_q+ORDER_W'(k))].epoch_taken ==
                    members_after[k+1][ring_q[RING_W'(out_order_q+ORDER_W'(k))].epoch] +
                    open_flight[ring_q[RING_W'(out_order_q+ORDER_W'(k))].epoch]);
          end
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_ni) begin
      if (CHECKS[0]) begin
        // beats leave only once due, in order, with the view's epoch and binned bit
        if (out_taken) begin
          assert (outstanding != '0);
          assert (out_pixel.tag.index == head.index);
          assert (out_pixel.tag.view_first == (head.index == '0));
          assert (out_pixel.tag.view_last == head.view_last);
          assert (out_pixel.tag.row_end == head.row_end);
          assert (out_pixel.tag.epoch == head.epoch);
          assert (out_pixel.binned == head.binned);
          assert (merge_valid == head.binned);
          if (!head.binned) begin
            assert (out_pixel.tag.wide == head.wide);
            assert (out_pixel.tag.bad == head.bad);
            assert (out_pixel.tag.flags == head.flags);
          end
        end
        assert (out_taken || !merge_valid);
      end

      if (CHECKS[1]) begin
        // every block takes the frame positions inside it, and a view's blocks take its pixels
        if (out_taken && head.binned) begin
          assert (entered == head.members);
          if (head.view_last) begin
            assert (out_members_q + COUNT_W'(entered) == head.pixels);
          end
        end
      end

      if (CHECKS[3]) begin
        // the in-flight count of an epoch is never negative, and at the end of a view it holds
        // only the pixels of that epoch taken since the view's last pixel
        for (int unsigned e = 0; e < 2; e++) begin
          assert (!flight_q[e][FLIGHT_W-1]);
        end
        if (out_taken && head.view_last) begin
          assert (flight[head.epoch] == taken[head.epoch] - head.epoch_taken);
        end
      end

      if (CHECKS[2] && beat_watching_q) begin
        assert (age_q < LATENCY_BOUND);
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_q && rst_ni) begin
      cover (out_taken && head.binned && head.view_last && head.index == PIX_W'(3) &&
             head.pixels == COUNT_W'(7));
      cover (out_taken && head.binned && head.members == '0);
      cover (out_taken && head.binned && head.view_last && head.index == PIX_W'(3) &&
             head.pixels == COUNT_W'(7) && entered == MEMBER_W'(1));
      cover (held == ORDER_W'(PLACES + PAIRS));
      cover (beat_out && age_q == AGE_W'(15));
    end
  end

endmodule
