// Test plan cover points of the top level, bound into pmd_top for the coverage runs.
module pmd_cover
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG          = PMD_CFG_DEFAULT,
    parameter int unsigned OUT_DATA_W   = out_data_width(CFG),
    parameter int unsigned REQUESTS_W   = CFG.LANES,
    parameter int unsigned LOAD_ERROR_W = 4,
    parameter int unsigned SPILL_W      = COUNT_W + 1,  // widths of the rate corrector
    parameter int unsigned PILED_W      = COUNT_W + 3,
    parameter int unsigned ROW_PIXELS_W = column_width(CFG) + 1,
    parameter int unsigned PAIR_W       = clog2_min1(CFG.ROW_MAX >> 1)  // column pairs of a row
) (
    input logic clk_i,
    input logic rst_ni,

    // input stream
    input logic s_axis_tvalid_i,
    input logic s_axis_tuser_i,
    input logic s_axis_tready_i,

    // output stream
    input logic [OUT_DATA_W-1:0] m_axis_tdata_i,
    input logic                  m_axis_tlast_i,
    input logic                  m_axis_tvalid_i,
    input logic                  m_axis_tready_i,

    // view checker
    input logic pad_start_i,
    input logic pad_emit_i,
    input logic cut_take_i,
    input logic orphan_take_i,
    input logic header_accept_i,
    input logic gap_i,
    input logic idle_fire_i,
    input logic flux_wait_i,
    input logic flux_abort_i,

    // view sequencer
    input logic commit_i,
    input logic view_active_i,
    input logic hold_header_i,
    input logic hold_granted_i,

    // loader
    input logic                    load_error_i,
    input logic [LOAD_ERROR_W-1:0] load_error_code_i,

    // lanes
    input logic [clog2_min1(CFG.LANES)-1:0] phase_i,
    input logic [            CFG.LANES-1:0] issue_i,
    input logic [           REQUESTS_W-1:0] coef_request_i,

    // neighbour unit
    input logic look_valid_i,
    input logic look_correct_i,
    input logic look_emit_i,
    input logic look_window_i,
    input logic look_view_last_i,
    input logic input_issue_i,
    input logic flush_issue_i,
    input logic flush_emit_i,
    input logic flush_pending_i,
    input logic flush_last_i,
    input logic entry_free_i,
    input logic held_i,
    input logic window_shift_i,
    input logic step_read_middle_i,
    input logic window_emit_i,
    input logic centre_replaced_i,
    input logic right_bad_i,
    input logic right_padded_i,

    // charge-sharing products of the log stage
    input logic              log_issue_i,
    input logic [       2:0] log_issue_kind_i,
    input logic [GAIN_W-1:0] log_issue_gain_i,
    input logic [DIFF_W-1:0] log_issue_factor_i,

    // pile-up correction in the rate corrector
    input logic               rate_stall_i,
    input logic [        2:0] rate_load_kind_i,
    input logic               rate_load_pileup_i,
    input logic [PILED_W-1:0] rate_piled_i,
    input logic               rate_raw_saturated_i,
    input logic               rate_raw_starved_i,
    input logic [        2:0] rate_product_kind_i,
    input logic [SPILL_W-1:0] rate_spill_i,
    input logic               rate_handshake_i,
    input logic               rate_in_pileup_i,
    input logic               rate_newest_pileup_i,
    input logic               rate_in_release_i,
    input logic               pileup_with_charge_sharing_i,

    // table writes and loaded bits
    input logic                   table_write_valid_i,
    input logic [            2:0] table_write_id_i,
    input logic                   table_write_copy_i,
    input logic                   load_busy_i,
    input pmd_select_t [1:0]      loaded_i,

    // block formation input
    input logic                    bin_handshake_i,
    input logic                    bin_binned_i,
    input logic                    bin_epoch_binning_i,
    input logic                    bin_first_i,
    input logic                    bin_last_i,
    input logic                    bin_row_end_i,
    input logic                    bin_bad_i,
    input logic                    bin_padded_i,
    input logic [ROW_PIXELS_W-1:0] bin_row_pixels_i,
    input logic                    bin_column_odd_i,
    input logic                    bin_row_odd_i,
    input logic [      PAIR_W-1:0] bin_pair_i,
    input logic                    bin_flush_i,
    input logic                    bin_busy_i,

    // block formation issue
    input logic bin_issue_i,
    input logic bin_issue_row_end_i,
    input logic bin_input_issue_i,
    input logic bin_flush_issue_i,
    input logic bin_flush_upper_i,

    // block formation output
    input logic                             merge_valid_i,
    input logic signed [FLIGHT_DELTA_W-1:0] merge_delta_i,
    input logic        [      MEMBER_W-1:0] block_members_i,
    input logic                             block_padded_i,

    // bad-pixel replacement output
    input logic clean_take_i,
    input logic clean_bad_i,
    input logic clean_binned_i,
    input logic clean_replaced_i,
    input logic clean_unreplaceable_i,

    // binning enable at the header and in the loader
    input logic header_wide_i,
    input logic header_binning_i,
    input logic binning_fault_i,
    input logic load_air_i,  // tables of the list that ended
    input logic load_map_i,

    // log unit input, for air drift
    input logic                           log_valid_i,
    input logic                           log_take_i,
    input logic                           log_first_i,
    input logic                           log_last_i,
    input logic                           log_row_end_i,
    input logic                           log_wide_i,
    input logic        [ROW_PIXELS_W-1:0] log_row_pixels_i,
    input int unsigned                    log_block_width_i,  // BW of a binned view
    input logic                           log_binned_i,
    input logic        [    MEMBER_W-1:0] log_members_i,
    input logic                           log_bad_i,
    input logic                           log_padded_i,
    input logic                           log_saturated_i,
    input logic                           log_reference_i,
    input logic                           log_updating_i,
    input logic                           log_drift_i,  // drift tracking of the beat's epoch
    input logic [DRIFT_COLUMNS_W-1:0]     log_drift_left_i,
    input logic [DRIFT_COLUMNS_W-1:0]     log_drift_right_i,

    // offset-subtract stage and the drift unit
    input logic                     subtract_leave_i,
    input logic                     subtract_last_i,
    input logic                     subtract_updating_i,
    input logic                     subtract_starved_i,
    input logic                     subtract_drift_i,
    input logic                     drift_update_i,
    input logic [DRIFT_SHIFT_W-1:0] drift_shift_i,
    input logic                     drift_hold_i,
    input logic                     drift_start_i,
    input logic                     drift_start_clear_i,
    input logic                     drift_start_copy_i,

    // compressor input
    input logic                  compress_take_i,
    input logic [OUT_DATA_W-1:0] compress_in_data_i,
    input logic                  compress_in_last_i,
    input logic                  compress_in_row_end_i,
    input logic                  compress_binning_i,  // BINNING of the beat's epoch
    input logic                  compress_view_start_i,
    input logic                  compress_beat_compressed_i,
    input logic                  compress_row_start_i,
    input int unsigned           compress_pixel_count_i,

    // compressor coder and packer
    input logic                  compress_code_i,  // a code leaves the predict stage
    input logic                  compress_material_i,
    input logic [  RICE_K_W-1:0] compress_k_i,
    input logic                  compress_escape_i,
    input logic [     OUT_W-1:0] compress_value_i,
    input logic                  compress_coder_empty_i,
    input logic                  compress_close_i,
    input int unsigned           compress_fill_i,
    input logic                  compress_field_fits_i,
    input logic                  compress_full_beat_i,
    input logic                  compress_out_free_i,
    input logic                  compress_length_held_i
);

  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned LANE_W = clog2_min1(LANES);
  localparam int unsigned REQUEST_W = REQUESTS_W / LANES;
  localparam int unsigned FLAG_BASE = CFG.MATERIALS * OUT_W;
  localparam int unsigned PIXEL_FLAGS = 7;
  localparam int unsigned SUMMARY_BITS = 8;
  localparam int unsigned SUMMARY_BASE = VIEW_W + 16;
  localparam int unsigned LOAD_ERRORS = 12;
  localparam int unsigned STALL_W = 8;
  localparam logic [2:0] SLOT_EDGE = 3'd3;
  localparam logic [2:0] SLOT_CORNER = 3'd4;
  localparam logic [2:0] RATE_OP_SPILL = 3'd4;
  localparam logic [2:0] RATE_OP_BIN = 3'd5;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int unsigned BLOCK_MEMBERS = 4;

  logic pixel_out;
  logic trailer_out;

  // Pixel flags are read from the plain beats at the compressor's input, because the data beats
  // of a compressed view carry codes where a plain beat has its flags.
  assign pixel_out   = compress_take_i && !compress_in_last_i;
  assign trailer_out = m_axis_tvalid_i && m_axis_tready_i && m_axis_tlast_i;

  // VIEW CHECKER
  pad_started :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pad_start_i);

  pad_pixel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pad_emit_i);

  cut_pixel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cut_take_i);

  orphan_pixel :
  cover property (@(posedge clk_i) disable iff (!rst_ni) orphan_take_i);

  view_gap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_accept_i && gap_i);

  idle_close :
  cover property (@(posedge clk_i) disable iff (!rst_ni) idle_fire_i && !flux_wait_i);

  two_beat_header_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flux_abort_i);

  // COMMITS AND HOLDS
  commit_at_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_i && header_accept_i);

  commit_immediate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) commit_i && !header_accept_i);

  header_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tvalid_i && s_axis_tuser_i && hold_header_i && !s_axis_tready_i);

  quiesced_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) hold_granted_i && !view_active_i);

  // BACKPRESSURE
  // Counts consecutive stalled output cycles, so that a stall longer than one rotation is seen.
  logic [STALL_W-1:0] stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else if (m_axis_tvalid_i && !m_axis_tready_i) begin
      stall_q <= (stall_q == '1) ? stall_q : stall_q + 1'b1;
    end else begin
      stall_q <= '0;
    end
  end

  stall_beyond_rotation :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall_q > STALL_W'(LANES));

  stall_reaches_input :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      stall_q > STALL_W'(LANES) && s_axis_tvalid_i && !s_axis_tuser_i && !s_axis_tready_i);

  // FLAGS
  for (genvar flag = 0; flag < PIXEL_FLAGS; flag++) begin : g_flag
    pixel_flag :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        pixel_out && compress_in_data_i[FLAG_BASE+flag]);
  end

  for (genvar bit_index = 0; bit_index < SUMMARY_BITS; bit_index++) begin : g_summary
    view_summary :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        trailer_out && m_axis_tdata_i[SUMMARY_BASE+bit_index]);
  end

  // LOADER ERRORS
  for (genvar code = 1; code <= LOAD_ERRORS; code++) begin : g_load_error
    load_error :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        load_error_i && load_error_code_i == LOAD_ERROR_W'(code));
  end

  // LANES AND PHASES
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    lane_start :
    cover property (@(posedge clk_i) disable iff (!rst_ni) issue_i[lane]);

    for (genvar phase = 0; phase < LANES; phase++) begin : g_phase
      lane_fetch :
      cover property (@(posedge clk_i) disable iff (!rst_ni)
          coef_request_i[lane*REQUEST_W+REQUEST_W-1] && phase_i == LANE_W'(phase));
    end
  end

  // CHARGE SHARING
  neighbour_release_lower_right :
  cover property (@(posedge clk_i) disable iff (!rst_ni) input_issue_i && look_emit_i);

  neighbour_release_view_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      flush_issue_i && flush_emit_i && flush_last_i);

  neighbour_next_view_in_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) input_issue_i && flush_pending_i);

  neighbour_entry_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      look_valid_i && look_correct_i && flush_pending_i && flush_last_i && !look_window_i &&
      !look_view_last_i && !entry_free_i);

  neighbour_mode_off_behind_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      look_valid_i && !look_correct_i && held_i && flush_pending_i);

  // The right column's payload is valid only when its middle cell was read from the buffer.
  logic right_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      right_read_q <= 1'b0;
    end else if (window_shift_i) begin
      right_read_q <= step_read_middle_i;
    end
  end

  neighbour_bad_substituted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_emit_i && !centre_replaced_i && right_read_q && right_bad_i);

  neighbour_pad_substituted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      window_emit_i && !centre_replaced_i && right_read_q && right_padded_i && !right_bad_i);

  negative_edge_gain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      log_issue_i && log_issue_kind_i == SLOT_EDGE && log_issue_gain_i[GAIN_W-1] &&
      log_issue_factor_i != '0);

  negative_corner_gain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      log_issue_i && log_issue_kind_i == SLOT_CORNER && log_issue_gain_i[GAIN_W-1] &&
      log_issue_factor_i != '0);

  // PILE-UP CORRECTION
  logic bin_pileup;
  logic spill_write;
  logic piled_negative;
  logic piled_above;

  assign bin_pileup = !rate_stall_i && rate_load_kind_i == RATE_OP_BIN && rate_load_pileup_i;
  assign spill_write = !rate_stall_i && rate_product_kind_i == RATE_OP_SPILL;
  assign piled_negative = rate_piled_i[PILED_W-1];
  assign piled_above = !piled_negative && rate_piled_i > PILED_W'(COUNT_MAX);

  pileup_clamp_top :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bin_pileup && piled_above);

  pileup_clamp_top_sets_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      bin_pileup && piled_above && !rate_raw_saturated_i);

  pileup_clamp_bottom :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bin_pileup && piled_negative);

  pileup_clamp_bottom_sets_starved :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      bin_pileup && piled_negative && !rate_raw_starved_i);

  pileup_spill_positive :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      spill_write && !rate_spill_i[SPILL_W-1] && rate_spill_i != '0);

  pileup_spill_negative :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      spill_write && rate_spill_i[SPILL_W-1]);

  // Index 1 is a pixel with pile-up on behind one with it off, index 0 the reverse.
  for (genvar mode = 0; mode < 2; mode++) begin : g_pileup_switch
    mode_switch :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        rate_handshake_i && rate_in_pileup_i == 1'(mode) && rate_newest_pileup_i != 1'(mode));

    mode_switch_held :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        rate_handshake_i && rate_in_pileup_i == 1'(mode) && rate_newest_pileup_i != 1'(mode) &&
        !rate_in_release_i);
  end

  pileup_with_charge_sharing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pileup_with_charge_sharing_i);

  // PILEUP TABLE
  for (genvar copy = 0; copy < 2; copy++) begin : g_pileup_copy
    pileup_write :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        table_write_valid_i && table_write_id_i == TABLE_PILEUP && table_write_copy_i == 1'(copy));
  end

  // The loaded bits are taken while no list runs, so that a bit that a list cleared and left
  // clear shows at its error.
  pmd_select_t [1:0] loaded_before_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_before_q <= '0;
    end else if (!load_busy_i) begin
      loaded_before_q <= loaded_i;
    end
  end

  loaded_cleared_by_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      load_error_i && (loaded_before_q & ~loaded_i) != '0);

  pileup_loaded_cleared_by_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      load_error_i && (loaded_before_q[0].pileup && !loaded_i[0].pileup ||
                       loaded_before_q[1].pileup && !loaded_i[1].pileup));

  // 2X2 BINNING
  logic bin_take;  // a pixel of a view with binning in effect
  logic width_odd;
  logic at_last_column;
  logic beyond_first_row;
  logic width_odd_q;
  logic row_seen_q;
  logic flush_after_odd_q;

  assign bin_take = bin_handshake_i && bin_binned_i;
  assign width_odd = bin_first_i ? bin_row_pixels_i[0] : width_odd_q;
  assign at_last_column = 2 * int'(bin_pair_i) + int'(bin_column_odd_i) ==
      int'(bin_row_pixels_i) - 1;
  assign beyond_first_row = !bin_first_i && row_seen_q;

  // The block formation never takes a pixel of the next view during a flush, so these hold for
  // the flush of the view that set them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_odd_q       <= 1'b0;
      row_seen_q        <= 1'b0;
      flush_after_odd_q <= 1'b0;
    end else if (bin_take) begin
      width_odd_q <= width_odd;
      row_seen_q  <= beyond_first_row || bin_row_end_i;
      if (bin_flush_i) begin
        flush_after_odd_q <= bin_row_odd_i;
      end
    end
  end

  // good members of the blocks that leave the block formation
  for (genvar members = 0; members <= BLOCK_MEMBERS; members++) begin : g_block_members
    block_members :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        merge_valid_i && block_members_i == MEMBER_W'(members));
  end

  block_past_view_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      merge_valid_i && merge_delta_i == FLIGHT_DELTA_W'(1) && block_padded_i);

  // causes of a missing member
  binning_bad_member :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bin_take && bin_bad_i && !bin_padded_i);

  binning_pad_member :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bin_take && bin_padded_i);

  // A view that ends short of its row end leaves the rest of that row past the view. When the
  // short row is odd, the block of its last pixel and every flushed block after it take a
  // lower member past the view.
  binning_past_view_member :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      bin_input_issue_i && bin_last_i && !bin_column_odd_i && !at_last_column ||
      bin_flush_issue_i && flush_after_odd_q);

  binning_past_row_end :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      bin_issue_i && bin_issue_row_end_i && width_odd_q);

  binning_below_last_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      bin_flush_issue_i && !flush_after_odd_q && bin_flush_upper_i);

  // view shapes
  binned_view_one_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bin_take && bin_last_i && !beyond_first_row);

  binned_view_odd_width :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bin_take && bin_first_i && width_odd);

  binned_view_odd_height :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      bin_take && bin_last_i && !bin_row_odd_i && beyond_first_row);

  // binning enable between back-to-back views
  logic view_seen_q;
  logic last_binning_q;  // BINNING of the epoch of the view before

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_seen_q    <= 1'b0;
      last_binning_q <= 1'b0;
    end else if (bin_handshake_i && bin_last_i) begin
      view_seen_q    <= 1'b1;
      last_binning_q <= bin_epoch_binning_i;
    end
  end

  // Index 1 is a view with binning on behind one with it off, index 0 the reverse.
  for (genvar mode = 0; mode < 2; mode++) begin : g_binning_switch
    view_switch :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        bin_handshake_i && bin_first_i && view_seen_q && bin_epoch_binning_i == 1'(mode) &&
        last_binning_q != 1'(mode));

    view_switch_behind :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        bin_handshake_i && bin_first_i && view_seen_q && bin_epoch_binning_i == 1'(mode) &&
        last_binning_q != 1'(mode) && bin_busy_i);
  end

  // refused lists and ROW_WIDE
  logic binning_refused;

  assign binning_refused = load_error_i && load_error_code_i == LOAD_ERROR_W'(LOAD_ERR_MODE_TABLE) &&
      binning_fault_i;

  binning_refused_air_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      binning_refused && load_air_i && !load_map_i);

  binning_refused_map_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      binning_refused && !load_air_i && load_map_i);

  binning_refused_neither :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      binning_refused && !load_air_i && !load_map_i);

  row_wide_binning :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      header_accept_i && header_wide_i && header_binning_i);

  // bad blocks in the replacer
  bad_block_replaced :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      clean_take_i && clean_binned_i && clean_bad_i && clean_replaced_i);

  bad_block_unreplaceable :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      clean_take_i && clean_binned_i && clean_bad_i && clean_unreplaceable_i);

  // AIR DRIFT
  // A beat is classified as it enters the log unit, in the output geometry, and judged when its
  // last bin leaves the offset-subtract stage, where its bins update the estimates.
  typedef struct packed {
    logic left;         // named by DRIFT.LEFT alone
    logic right;        // named by DRIFT.RIGHT alone
    logic both;         // named by both rules
    logic block;
    logic bad;          // the one cause that keeps it from updating
    logic padded;
    logic saturated;
    logic short_block;
    logic bad_block;
    logic updating;
  } reference_t;

  int unsigned log_column_q;
  int unsigned log_column;
  int unsigned log_width;
  logic        named_left;
  logic        named_right;
  logic        members_full;
  reference_t  reference;
  reference_t  references_q[$];  // beats in the log unit, oldest first
  reference_t  leaving;
  logic        references_empty;
  logic        bin_updated_q;  // an earlier bin of the pixel at the subtract stage updated
  logic        bin_skipped_q;  // an earlier bin was left out as starved
  logic        pixel_updated;
  logic        pixel_skipped;
  logic        pixel_done;

  assign log_column = log_first_i ? 0 : log_column_q;
  assign log_width = log_binned_i ? log_block_width_i : int'(log_row_pixels_i);
  assign named_left = log_column < int'(log_drift_left_i);

  // The row_pixels field does not hold a wide view's row, which is longer than both rules
  // together, so a reference beat there that the left rule does not name is a right one.
  assign named_right = log_wide_i ? log_reference_i && !named_left :
      log_column + int'(log_drift_right_i) >= log_width;
  assign members_full = !log_binned_i || log_members_i == MEMBER_W'(BLOCK_MEMBERS);

  always_comb begin
    reference = '0;
    if (log_drift_i && log_reference_i) begin
      reference.left        = named_left && !named_right;
      reference.right       = named_right && !named_left;
      reference.both        = named_left && named_right;
      reference.block       = log_binned_i;
      reference.bad         = log_bad_i && !log_padded_i && !log_saturated_i && !log_binned_i;
      reference.padded      = log_padded_i && !log_bad_i && !log_saturated_i && !log_binned_i;
      reference.saturated   = log_saturated_i && !log_bad_i && !log_padded_i && members_full;
      reference.short_block = log_binned_i && log_members_i != '0 && !members_full &&
          !log_bad_i && !log_padded_i && !log_saturated_i;
      reference.bad_block   = log_binned_i && log_bad_i && !log_padded_i;
      reference.updating    = log_updating_i;
    end
  end

  assign references_empty = references_q.size() == 0;
  assign leaving = references_empty ? '0 : references_q[0];
  assign pixel_updated = bin_updated_q || drift_update_i;
  assign pixel_skipped = bin_skipped_q ||
      subtract_leave_i && subtract_updating_i && subtract_drift_i && subtract_starved_i;
  assign pixel_done = subtract_leave_i && subtract_last_i && !references_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_column_q  <= 0;
      bin_updated_q <= 1'b0;
      bin_skipped_q <= 1'b0;
      references_q.delete();
    end else begin
      if (subtract_leave_i) begin
        bin_updated_q <= !subtract_last_i && pixel_updated;
        bin_skipped_q <= !subtract_last_i && pixel_skipped;
        if (pixel_done) begin
          void'(references_q.pop_front());
        end
      end
      if (log_take_i) begin
        log_column_q <= log_row_end_i ? 0 : log_column + 1;
        references_q.push_back(reference);
      end
    end
  end

  // The classification repeats the reference rule, so it is held to the flag that the beat
  // carries, and every pixel leaving the stage must have been taken in.
  reference_rule_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      log_take_i && log_drift_i && !log_wide_i |-> log_reference_i == (named_left || named_right))
  else $error("cover: reference %0d at column %0d of %0d", log_reference_i, log_column, log_width);

  reference_beat_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      subtract_leave_i && subtract_last_i |-> !references_empty)
  else $error("cover: a pixel left the offset-subtract stage that the log unit never took");

  // reference beats that update
  reference_update_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_done && leaving.left && pixel_updated);

  reference_update_right :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_done && leaving.right && pixel_updated);

  reference_update_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_done && leaving.both && pixel_updated);

  reference_update_block :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_done && leaving.block && pixel_updated);

  // reference beats left out
  reference_skip_bad :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_done && leaving.bad && !pixel_updated);

  reference_skip_padded :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_done && leaving.padded && !pixel_updated);

  reference_skip_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_done && leaving.saturated && !pixel_updated);

  reference_skip_short_block :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_done && leaving.short_block && !pixel_updated);

  reference_skip_bad_block :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_done && leaving.bad_block && !pixel_updated);

  reference_starved_bin :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      pixel_done && leaving.updating && pixel_skipped && pixel_updated);

  // updates at both ends of DRIFT.SHIFT
  drift_shift_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drift_update_i && drift_shift_i == '0);

  drift_shift_15 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drift_update_i && drift_shift_i == '1);

  // start of a view
  drift_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drift_start_i && drift_start_clear_i);

  drift_clear_mode_off :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      drift_start_i && drift_start_clear_i && !drift_start_copy_i);

  drift_copy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drift_start_i && drift_start_copy_i);

  // The start goes in the cycle after the flux-reference slot unless an earlier bin delays it (a
  // charge-sharing bin behind that slot, or the update of the bin ahead), and only then does the
  // view's first bin reach the stage in time to be held.
  drift_first_pixel_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drift_hold_i);

  // drift enable between back-to-back views
  logic drift_view_seen_q;
  logic last_drift_q;  // drift tracking of the view before
  logic first_offered_q;  // a view's first pixel waits at the log unit's input
  logic first_arrives;

  assign first_arrives = log_valid_i && log_first_i && !first_offered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drift_view_seen_q <= 1'b0;
      last_drift_q      <= 1'b0;
      first_offered_q   <= 1'b0;
    end else begin
      if (log_take_i && log_last_i) begin
        drift_view_seen_q <= 1'b1;
        last_drift_q      <= log_drift_i;
      end
      first_offered_q <= log_valid_i && log_first_i && !log_take_i;
    end
  end

  // Index 1 is a view with drift on behind one with it off, index 0 the reverse. The log unit
  // takes a pixel at its last step, by which time the pixel ahead has mostly left, so the view
  // before is looked for when the first pixel arrives at the input.
  for (genvar mode = 0; mode < 2; mode++) begin : g_drift_switch
    view_switch :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        first_arrives && drift_view_seen_q && log_drift_i == 1'(mode) && last_drift_q != 1'(mode));

    view_switch_behind :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        first_arrives && drift_view_seen_q && log_drift_i == 1'(mode) &&
        last_drift_q != 1'(mode) && !references_empty);
  end

  // SINOGRAM COMPRESSION
  localparam int unsigned MATERIALS = CFG.MATERIALS;
  localparam int unsigned MATERIAL_W = clog2_min1(MATERIALS);
  localparam int unsigned RICE_KS = 1 << RICE_K_W;
  localparam int unsigned FLAG_CODE_BITS = 7;
  localparam int unsigned ROW_WIDE_BIT = SUMMARY_BASE + SUM_ROW_WIDE;

  logic                  material_code;
  logic                  flags_code;
  logic                  view_first_beat;
  logic                  compressed_trailer_take;
  logic [MATERIAL_W-1:0] material_q;  // material of the code at the predict stage

  assign material_code = compress_code_i && compress_material_i;
  assign flags_code = compress_code_i && !compress_material_i;
  assign view_first_beat = compress_take_i && compress_view_start_i && !compress_in_last_i;
  assign compressed_trailer_take = compress_take_i && compress_in_last_i &&
      compress_beat_compressed_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      material_q <= '0;
    end else if (flags_code) begin
      material_q <= '0;
    end else if (material_code) begin
      material_q <= material_q + 1'b1;
    end
  end

  // codes
  for (genvar k = 0; k < RICE_KS; k++) begin : g_rice_k
    code_k :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        material_code && compress_k_i == RICE_K_W'(k));
  end

  for (genvar m = 0; m < MATERIALS; m++) begin : g_escape
    material_escape :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        material_code && compress_escape_i && material_q == MATERIAL_W'(m));
  end

  compress_flags_code :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      flags_code && compress_value_i[FLAG_CODE_BITS-1:0] != '0);

  // The second close of a view whose field did not fit also sees an empty packer, so the free
  // bits of the last code are counted only at the first close.
  logic field_deferred_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_deferred_q <= 1'b0;
    end else if (compress_close_i) begin
      field_deferred_q <= !compress_field_fits_i;
    end
  end

  // view field and free bits
  compress_field_with_codes :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      compress_close_i && compress_field_fits_i && compress_fill_i != 0);

  compress_field_alone :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      compress_close_i && compress_field_fits_i && compress_fill_i == 0);

  compress_last_code_fills_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      compress_close_i && compress_fill_i == 0 && !field_deferred_q);

  for (genvar free = VIEW_FIELD_W - 1; free <= VIEW_FIELD_W + 1; free++) begin : g_free_bits
    last_code_free :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        compress_close_i && compress_fill_i == OUT_DATA_W - free);
  end

  // view shapes
  // The first row is left out, so that a view of one pixel does not stand for a row of one.
  compress_one_pixel_row :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      compress_take_i && !compress_in_last_i && compress_beat_compressed_i &&
      !compress_view_start_i && compress_row_start_i && compress_in_row_end_i);

  compress_one_pixel_view :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      compressed_trailer_take && compress_pixel_count_i == 1);

  // compression between back-to-back views
  logic compress_view_seen_q;
  logic last_compressed_q;  // mode of the view before

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compress_view_seen_q <= 1'b0;
      last_compressed_q    <= 1'b0;
    end else if (compress_take_i && compress_in_last_i) begin
      compress_view_seen_q <= 1'b1;
      last_compressed_q    <= compress_beat_compressed_i;
    end
  end

  // Index 1 is a compressed view behind one without compression, index 0 the reverse. Behind
  // means that the trailer of the view before is still in the output register.
  for (genvar mode = 0; mode < 2; mode++) begin : g_compress_switch
    view_switch :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        view_first_beat && compress_view_seen_q && compress_beat_compressed_i == 1'(mode) &&
        last_compressed_q != 1'(mode));

    view_switch_behind :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        view_first_beat && compress_view_seen_q && compress_beat_compressed_i == 1'(mode) &&
        last_compressed_q != 1'(mode) && m_axis_tvalid_i && m_axis_tlast_i);
  end

  // ROW_WIDE between binned views
  logic view_binning_q;  // BINNING of the epoch of the view at the input
  logic trailer_binned;
  logic trailer_wide_compressed;
  logic wide_compressed_q;  // the view before was a compressed ROW_WIDE view
  logic binned_q;
  logic binned_before_q;  // the view before that was binned

  assign trailer_binned = !compress_view_start_i && view_binning_q &&
      !compress_in_data_i[ROW_WIDE_BIT];
  assign trailer_wide_compressed = compress_beat_compressed_i && compress_in_data_i[ROW_WIDE_BIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_binning_q    <= 1'b0;
      wide_compressed_q <= 1'b0;
      binned_q          <= 1'b0;
      binned_before_q   <= 1'b0;
    end else begin
      if (view_first_beat) begin
        view_binning_q <= compress_binning_i;
      end
      if (compress_take_i && compress_in_last_i) begin
        wide_compressed_q <= trailer_wide_compressed;
        binned_q          <= trailer_binned;
        binned_before_q   <= binned_q;
      end
    end
  end

  compress_row_wide_between_binned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      compress_take_i && compress_in_last_i && trailer_binned && wide_compressed_q &&
      binned_before_q);

  // output stalls
  compress_full_beat_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      compress_full_beat_i && !compress_out_free_i);

  compress_next_view_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      compress_length_held_i && !compress_coder_empty_i);

endmodule

bind pmd_top pmd_cover #(
    .CFG         (CFG),
    .OUT_DATA_W  (out_data_width(CFG)),
    .REQUESTS_W  ($bits(coef_request)),
    .LOAD_ERROR_W($bits(load_error_code))
) u_cover (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_n),
    .s_axis_tvalid_i             (s_axis_tvalid),
    .s_axis_tuser_i              (s_axis_tuser),
    .s_axis_tready_i             (s_axis_tready),
    .m_axis_tdata_i              (m_axis_tdata),
    .m_axis_tlast_i              (m_axis_tlast),
    .m_axis_tvalid_i             (m_axis_tvalid),
    .m_axis_tready_i             (m_axis_tready),
    .pad_start_i                 (u_ingress.pad_start),
    .pad_emit_i                  (u_ingress.pad_emit),
    .cut_take_i                  (u_ingress.cut_take),
    .orphan_take_i               (u_ingress.orphan_take),
    .header_accept_i             (u_ingress.header_accept),
    .gap_i                       (u_ingress.gap),
    .idle_fire_i                 (u_ingress.idle_fire),
    .flux_wait_i                 (u_ingress.flux_wait_q),
    .flux_abort_i                (u_ingress.flux_abort),
    .commit_i                    (u_view_seq.commit),
    .view_active_i               (view_active),
    .hold_header_i               (hold_header),
    .hold_granted_i              (hold_granted),
    .load_error_i                (load_error),
    .load_error_code_i           (load_error_code),
    .phase_i                     (phase),
    .issue_i                     (issue),
    .coef_request_i              (coef_request),
    .look_valid_i                (u_neighbour.look_valid_q),
    .look_correct_i              (u_neighbour.look_correct),
    .look_emit_i                 (u_neighbour.look_emit),
    .look_window_i               (u_neighbour.look_window),
    .look_view_last_i            (u_neighbour.look_q.tag.view_last),
    .input_issue_i               (u_neighbour.input_issue),
    .flush_issue_i               (u_neighbour.flush_issue),
    .flush_emit_i                (u_neighbour.flush_emit),
    .flush_pending_i             (u_neighbour.flush_pending_q),
    .flush_last_i                (u_neighbour.flush_last_q),
    .entry_free_i                (u_neighbour.entry_free),
    .held_i                      (u_neighbour.held_q != '0),
    .window_shift_i              (u_neighbour.window_shift),
    .step_read_middle_i          (u_neighbour.step_q.read_middle),
    .window_emit_i               (u_neighbour.window_emit_q),
    .centre_replaced_i           (u_neighbour.centre_replaced),
    .right_bad_i                 (u_neighbour.right_payload_q.bad),
    .right_padded_i              (u_neighbour.right_payload_q.flags[FLAG_PADDED]),
    .log_issue_i                 (u_log_norm.advance && u_log_norm.issue),
    .log_issue_kind_i            (u_log_norm.issue_kind),
    .log_issue_gain_i            (u_log_norm.issue_gain),
    .log_issue_factor_i          (u_log_norm.issue_factor),
    .rate_stall_i                (u_rate_corr.stall),
    .rate_load_kind_i            (u_rate_corr.load_op.kind),
    .rate_load_pileup_i          (u_rate_corr.load_pileup),
    .rate_piled_i                (u_rate_corr.piled),
    .rate_raw_saturated_i        (u_rate_corr.saturated_q[u_rate_corr.load_context]),
    .rate_raw_starved_i          (u_rate_corr.starved_raw_q[u_rate_corr.load_context] != '0),
    .rate_product_kind_i         (u_rate_corr.product_kind_q),
    .rate_spill_i                (u_rate_corr.post_spill),
    .rate_handshake_i            (u_rate_corr.handshake),
    .rate_in_pileup_i            (u_rate_corr.in_pileup),
    .rate_newest_pileup_i        (u_rate_corr.pileup_now),
    .rate_in_release_i           (u_rate_corr.in_release),
    .pileup_with_charge_sharing_i(u_neighbour.input_issue &&
                                  params[u_neighbour.look_q.tag.epoch].modes[MODE_PILEUP]),
    .table_write_valid_i         (table_write_valid),
    .table_write_id_i            (table_write.table_id),
    .table_write_copy_i          (table_write.copy),
    .load_busy_i                 (load_busy),
    .loaded_i                    (loaded),
    .bin_handshake_i             (u_binning.handshake),
    .bin_binned_i                (u_binning.in_binned),
    .bin_epoch_binning_i         (params[window_pixel.tag.epoch].modes[MODE_BINNING]),
    .bin_first_i                 (window_pixel.tag.view_first),
    .bin_last_i                  (window_pixel.tag.view_last),
    .bin_row_end_i               (window_pixel.tag.row_end),
    .bin_bad_i                   (window_pixel.tag.bad),
    .bin_padded_i                (window_pixel.tag.flags[FLAG_PADDED]),
    .bin_row_pixels_i            (window_pixel.row_pixels),
    .bin_column_odd_i            (u_binning.in_column_odd),
    .bin_row_odd_i               (u_binning.in_row_odd),
    .bin_pair_i                  (u_binning.in_pair),
    .bin_flush_i                 (u_binning.in_flush),
    .bin_busy_i                  (u_binning.issue_valid_q || u_binning.block_valid_q ||
                                  u_binning.stored_q != '0),
    .bin_issue_i                 (u_binning.issue),
    .bin_issue_row_end_i         (u_binning.issue_d.row_end),
    .bin_input_issue_i           (u_binning.input_issue),
    .bin_flush_issue_i           (u_binning.flush_issue),
    .bin_flush_upper_i           (u_binning.flush_upper),
    .merge_valid_i               (merge_valid),
    .merge_delta_i               (merge_delta),
    .block_members_i             (block_pixel.members),
    .block_padded_i              (block_pixel.tag.flags[FLAG_PADDED]),
    .clean_take_i                (clean_valid && clean_ready),
    .clean_bad_i                 (clean_pixel.tag.bad),
    .clean_binned_i              (params[clean_pixel.tag.epoch].modes[MODE_BINNING] &&
                                  !clean_pixel.tag.wide),
    .clean_replaced_i            (clean_pixel.tag.flags[FLAG_REPLACED]),
    .clean_unreplaceable_i       (clean_pixel.tag.flags[FLAG_UNREPLACEABLE]),
    .header_wide_i               (u_ingress.wide),
    .header_binning_i            (params[header_epoch].modes[MODE_BINNING]),
    .binning_fault_i             (u_cal_loader.binning_fault),
    .load_air_i                  (load_tables.air),
    .load_map_i                  (load_tables.map),
    .log_valid_i                 (block_valid),
    .log_take_i                  (block_valid && block_ready),
    .log_first_i                 (block_pixel.tag.view_first),
    .log_last_i                  (block_pixel.tag.view_last),
    .log_row_end_i               (block_pixel.tag.row_end),
    .log_wide_i                  (block_pixel.tag.wide),
    .log_row_pixels_i            (block_pixel.row_pixels),
    .log_block_width_i           (u_binning.out_width),
    .log_binned_i                (block_pixel.binned),
    .log_members_i               (block_pixel.members),
    .log_bad_i                   (block_pixel.tag.bad),
    .log_padded_i                (block_pixel.tag.flags[FLAG_PADDED]),
    .log_saturated_i             (block_pixel.tag.flags[FLAG_SATURATED]),
    .log_reference_i             (block_pixel.air_reference),
    .log_updating_i              (u_log_norm.updating),
    .log_drift_i                 (params[block_pixel.tag.epoch].modes[MODE_DRIFT]),
    .log_drift_left_i            (params[block_pixel.tag.epoch].drift_left),
    .log_drift_right_i           (params[block_pixel.tag.epoch].drift_right),
    .subtract_leave_i            (u_log_norm.advance && u_log_norm.subtract_valid_q),
    .subtract_last_i             (u_log_norm.subtract_last),
    .subtract_updating_i         (u_log_norm.subtract_updating_q),
    .subtract_starved_i          (u_log_norm.subtract_starved_q),
    .subtract_drift_i            (u_log_norm.drift),
    .drift_update_i              (u_log_norm.update_valid),
    .drift_shift_i               (u_log_norm.u_air_drift.update_shift_i),
    .drift_hold_i                (u_log_norm.hold),
    .drift_start_i               (u_log_norm.u_air_drift.start),
    .drift_start_clear_i         (u_log_norm.u_air_drift.start_clear_i),
    .drift_start_copy_i          (u_log_norm.u_air_drift.start_copy_i),
    .compress_take_i             (u_compress.take),
    .compress_in_data_i          (pack_data),
    .compress_in_last_i          (pack_last),
    .compress_in_row_end_i       (pack_row_end),
    .compress_binning_i          (params[pack_epoch].modes[MODE_BINNING]),
    .compress_view_start_i       (u_compress.view_start_q),
    .compress_beat_compressed_i  (u_compress.beat_compressed),
    .compress_row_start_i        (u_compress.row_start_q),
    .compress_pixel_count_i      (int'(u_compress.pixel_count_q)),
    .compress_code_i             (u_compress.s1_valid_q && u_compress.advance),
    .compress_material_i         (u_compress.s1_material_q),
    .compress_k_i                (u_compress.k),
    .compress_escape_i           (u_compress.escape),
    .compress_value_i            (u_compress.s1_value_q),
    .compress_coder_empty_i      (u_compress.coder_empty),
    .compress_close_i            (u_compress.close_view),
    .compress_fill_i             (int'(u_compress.fill_q)),
    .compress_field_fits_i       (u_compress.field_fits),
    .compress_full_beat_i        (u_compress.full_beat),
    .compress_out_free_i         (u_compress.out_free),
    .compress_length_held_i      (u_compress.length_held)
);
