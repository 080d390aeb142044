// Line integrals of pixels and 2x2 blocks through the shared log datapath and its products.
module pmd_log_norm
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG            = PMD_CFG_DEFAULT,
    parameter type      window_pixel_t = logic,
    parameter type      line_pixel_t   = logic,
    parameter type      gain_set_t     = logic,
    parameter type      table_write_t  = logic
) (
    input logic clk_i,
    // The reset also disables the assertions.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic          in_valid_i,
    output logic          in_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // ROW_PIXELS and the wide bit are read only ahead of this stage.
    input  window_pixel_t in_data_i,
    // verilator lint_on UNUSEDSIGNAL

    output logic        out_valid_o,
    input  logic        out_ready_i,
    output line_pixel_t out_data_o,

    input pmd_params_t [1:0] params_i,
    input gain_set_t   [1:0] gains_i,
    input pmd_select_t [1:0] select_i,

    input logic         table_write_valid_i,
    input table_write_t table_write_i,

    output logic [CFG.BINS-1:0][   DRIFT_VALUE_W-1:0] drift_offset_o,
    output logic [CFG.BINS-1:0][DRIFT_ESTIMATE_W-1:0] drift_estimate_o
);

  // SIZES
  localparam int unsigned BINS = CFG.BINS;
  localparam int unsigned PIXELS = CFG.PIXELS_MAX;
  localparam int unsigned PIX_W = pixel_width(CFG);
  localparam int unsigned BIN_W = clog2_min1(BINS);
  localparam int unsigned AIR_W = BINS << $clog2(X_W);
  localparam int unsigned STEP_W = $clog2(2 * BINS + 2);
  localparam int unsigned NORM_W = LOG_W + 1;  // signed flux norm
  localparam int unsigned LEVEL_W = LOG_W + 3;  // signed bin level before rounding
  localparam int unsigned LINE_W = LEVEL_W + 1;  // level less the drift offset
  localparam int unsigned ROUND_SHIFT = LOG_FRAC_W - 12;
  localparam int unsigned PRODUCT_W = DIFF_W + GAIN_W;
  localparam int unsigned SHARE_W = PRODUCT_W + 3;  // m << 15 plus two products
  localparam int unsigned COPIES = 2;

  localparam logic [STEP_W-1:0] STEP_REF = STEP_W'(1);
  localparam logic [STEP_W-1:0] STEP_FIRST_BIN = STEP_W'(2);
  localparam logic [STEP_W-1:0] STEP_LAST_BIN = STEP_W'(BINS + 1);
  localparam logic [STEP_W-1:0] STEP_LAST_PRODUCT = STEP_W'(2 * BINS + 1);
  localparam logic [ROUND_SHIFT-1:0] ROUND_HALF = ROUND_SHIFT'(1 << (ROUND_SHIFT - 1));
  localparam logic [GAIN_FRACTION_W-1:0] GAIN_HALF = GAIN_FRACTION_W'(1 << (GAIN_FRACTION_W - 1));
  localparam logic [X_W-1:0] X_FULL = '1;
  localparam logic [BLOCK_COUNT_W-1:0] PIXEL_FULL = BLOCK_COUNT_W'((1 << WINDOW_COUNT_W) - 1);
  localparam logic [BLOCK_COUNT_W-1:0] BLOCK_FULL = '1;
  localparam logic [MEMBER_W-1:0] MEMBERS_FULL = MEMBER_W'(4);

  if (SHARE_W < BLOCK_COUNT_W + GAIN_FRACTION_W + 2) begin : g_share_narrow
    $fatal(1, "charge-sharing sum narrower than the scaled block count");
  end

  // SLOT TAGS
  typedef type (in_data_i.tag) pixel_tag_t;

  typedef enum logic [2:0] {
    SLOT_FLUX   = 3'd0,
    SLOT_REF    = 3'd1,
    SLOT_BIN    = 3'd2,
    SLOT_EDGE   = 3'd3,  // KE * De of a bin
    SLOT_CORNER = 3'd4   // KC * Dc of a bin, back as its log slot
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e                kind;
    logic [BIN_W-1:0]          bin;
    logic                      starved;
    logic                      empty;     // t = 0 on a corrected bin
    logic                      norm;      // flux-norm register of the view
    logic                      block;     // clamp t to 24 bits instead of 22
    logic                      blank;     // block with no good member, not padded
    logic [MEMBER_W-1:0]       members;   // good members of a block, 0 for a pixel
    logic [WINDOW_COUNT_W-1:0] count;     // m of the bin, read when the edge product leaves
    logic                      updating;  // bin of a pixel that may update the drift estimates
    logic                      clear;     // flux-reference slot of a view that clears them
    pixel_tag_t                pixel;
  } slot_t;

  logic                        advance;
  logic                        out_valid_q;
  line_pixel_t                 out_data_q;

  // LOOK-AHEAD FROM THE LOG DATAPATH
  logic                        next_valid;
  slot_t                       next_slot;
  logic signed [PRODUCT_W-1:0] next_product;
  logic                        reentry;

  // A corner product comes back as the log slot of its bin and takes the issue cycle in which it
  // leaves the multiplier.
  assign reentry = next_valid && next_slot.kind == SLOT_CORNER;

  // ISSUE
  // A view's first pixel runs steps 0 (flux) and 1 (FLUX_REF) before its bins. Then a pixel takes
  // one log step a bin, or with correct set an edge and a corner product step a bin.
  logic                     correct;
  logic        [STEP_W-1:0] step_q;
  logic        [STEP_W-1:0] step;
  logic        [ BIN_W-1:0] issue_bin;
  logic                     issue_last;
  logic                     issue_corner;
  slot_kind_e               issue_kind;
  logic        [FLUX_W-1:0] issue_operand;
  logic signed [DIFF_W-1:0] issue_factor;
  logic signed [GAIN_W-1:0] issue_gain;
  slot_t                    issue_slot;
  logic                     issue;
  logic        [       2:0] corner_flight_q;  // operand, shift and lookup stages
  logic                     norm_select_q;
  gain_set_t                gains;
  logic                     blank;
  logic                     updating;

  assign correct = in_data_i.correct;
  assign gains = gains_i[in_data_i.tag.epoch];

  // A block without good members is bad, so its bins are forced to 0xFFFF without STARVED.
  assign blank = in_data_i.binned && in_data_i.members == '0 && !in_data_i.tag.flags[FLAG_PADDED];

  // Bad, padded and saturated pixels and blocks short of a member never update, whatever their
  // column. Starved bins are left out later, per bin.
  assign updating = in_data_i.air_reference && !in_data_i.tag.bad &&
      !in_data_i.tag.flags[FLAG_PADDED] && !in_data_i.tag.flags[FLAG_SATURATED] &&
      !(in_data_i.binned && in_data_i.members != MEMBERS_FULL);

  always_comb begin
    step = step_q;
    if (step_q == '0 && !in_data_i.tag.view_first) begin
      step = STEP_FIRST_BIN;
    end
  end

  assign issue_corner = step[0];
  assign issue_last   = step == (correct ? STEP_LAST_PRODUCT : STEP_LAST_BIN);

  always_comb begin
    issue_bin = '0;
    if (step >= STEP_FIRST_BIN) begin
      issue_bin = correct ? BIN_W'((step - STEP_FIRST_BIN) >> 1) : BIN_W'(step - STEP_FIRST_BIN);
    end
  end

  always_comb begin
    if (step == '0) begin
      issue_kind    = SLOT_FLUX;
      issue_operand = in_data_i.flux | FLUX_W'(in_data_i.flux == '0);
    end else if (step == STEP_REF) begin
      issue_kind    = SLOT_REF;
      issue_operand = params_i[in_data_i.tag.epoch].flux_ref;
    end else begin
      issue_kind    = !correct ? SLOT_BIN : issue_corner ? SLOT_CORNER : SLOT_EDGE;
      issue_operand = FLUX_W'(in_data_i.count[issue_bin]);
    end
  end

  always_comb begin
    if (issue_corner) begin
      issue_factor = in_data_i.corner_diff[issue_bin];
      issue_gain   = gains.corner_gain[issue_bin];
    end else begin
      issue_factor = in_data_i.edge_diff[issue_bin];
      issue_gain   = gains.edge_gain[issue_bin];
    end
  end

  always_comb begin
    issue_slot         = '0;
    issue_slot.kind    = issue_kind;
    issue_slot.bin     = issue_bin;
    issue_slot.starved = in_data_i.starved[issue_bin] || blank;
    issue_slot.norm    = (issue_kind == SLOT_FLUX) ? !norm_select_q : norm_select_q;
    issue_slot.block   = in_data_i.binned;
    issue_slot.blank   = blank;
    issue_slot.count   = in_data_i.count[issue_bin];
    issue_slot.pixel   = in_data_i.tag;
    if (in_data_i.binned && step >= STEP_FIRST_BIN) begin
      issue_slot.members = in_data_i.members;
    end
    if (step >= STEP_FIRST_BIN) begin
      issue_slot.updating = updating;
    end
    if (step == STEP_REF) begin
      issue_slot.clear = in_data_i.drift_clear;
    end
  end

  // A direct log slot waits while a corner product is in flight, because that bin's log slot
  // enters behind it and the bins must leave in order. The flux slots need not wait, since each
  // view normalizes with a register of its own.
  assign issue = in_valid_i && !reentry && !(issue_kind == SLOT_BIN && corner_flight_q != '0);
  assign in_ready_o = advance && issue && issue_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q          <= '0;
      corner_flight_q <= '0;
      norm_select_q   <= 1'b0;
    end else if (advance) begin
      if (issue) begin
        step_q <= issue_last ? '0 : step + STEP_W'(1);
      end
      if (issue && issue_kind == SLOT_FLUX) begin
        norm_select_q <= !norm_select_q;
      end
      corner_flight_q <= {corner_flight_q[1:0], issue && issue_kind == SLOT_CORNER};
    end
  end

  // CHARGE-SHARING SUM
  // The edge product starts the sum at (m << 15) + 2^14, and the corner product completes
  // t = usat22(sum >> 15) for a pixel or usat24(sum >> 15) for a block, which enters the log
  // datapath in place of an issue.
  logic signed [      SHARE_W-1:0] share_sum_q;
  logic signed [      SHARE_W-1:0] share_total;
  logic                            share_block_high;
  logic                            share_high;
  logic        [BLOCK_COUNT_W-1:0] share_level;
  slot_t                           reentry_slot;

  always_ff @(posedge clk_i) begin
    if (advance && next_valid && next_slot.kind == SLOT_EDGE) begin
      share_sum_q <= $signed(SHARE_W'({next_slot.count, GAIN_HALF})) + SHARE_W'(next_product);
    end
  end

  assign share_total = share_sum_q + SHARE_W'(next_product);

  // A pixel below the 22-bit clamp has zeros in the two top bits of the block level.
  assign share_block_high = share_total[SHARE_W-2:GAIN_FRACTION_W+BLOCK_COUNT_W] != '0;
  assign share_high = share_block_high || (!next_slot.block &&
      share_total[GAIN_FRACTION_W+WINDOW_COUNT_W+:BLOCK_COUNT_W-WINDOW_COUNT_W] != '0);

  always_comb begin
    if (share_total[SHARE_W-1]) begin
      share_level = '0;
    end else if (share_high) begin
      share_level = next_slot.block ? BLOCK_FULL : PIXEL_FULL;
    end else begin
      share_level = share_total[GAIN_FRACTION_W+:BLOCK_COUNT_W];
    end
  end

  always_comb begin
    reentry_slot         = next_slot;
    reentry_slot.kind    = SLOT_BIN;
    reentry_slot.empty   = share_level == '0 && !next_slot.blank;
    reentry_slot.starved = next_slot.starved || share_level == '0;
  end

  // OPERAND REGISTER
  logic                     operand_valid_q;
  logic        [FLUX_W-1:0] operand_q;
  slot_t                    operand_slot_q;
  logic                     operand_product_q;
  logic signed [DIFF_W-1:0] operand_factor_q;
  logic signed [GAIN_W-1:0] operand_gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
    end else if (advance) begin
      operand_valid_q <= issue || reentry;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      if (reentry) begin
        operand_q         <= FLUX_W'(share_level);
        operand_slot_q    <= reentry_slot;
        operand_product_q <= 1'b0;
      end else begin
        operand_q         <= issue_operand;
        operand_slot_q    <= issue_slot;
        operand_product_q <= issue_kind == SLOT_EDGE || issue_kind == SLOT_CORNER;
      end
      operand_factor_q <= issue_factor;
      operand_gain_q   <= issue_gain;
    end
  end

  // LOG DATAPATH
  logic              log_valid;
  logic  [LOG_W-1:0] log_value;
  // The count of a slot is read only where its edge product leaves the multiplier.
  // verilator lint_off UNUSEDSIGNAL
  slot_t             log_slot;
  // verilator lint_on UNUSEDSIGNAL

  pmd_log_unit #(
      .CFG  (CFG),
      .tag_t(slot_t)
  ) u_log_unit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .advance_i     (advance),
      .in_valid_i    (operand_valid_q),
      .in_value_i    (operand_q),
      .in_tag_i      (operand_slot_q),
      .in_members_i  (operand_slot_q.members),
      .in_product_i  (operand_product_q),
      .in_factor_i   (operand_factor_q),
      .in_gain_i     (operand_gain_q),
      .next_valid_o  (next_valid),
      .next_tag_o    (next_slot),
      .next_product_o(next_product),
      .out_valid_o   (log_valid),
      .out_value_o   (log_value),
      .out_tag_o     (log_slot)
  );

  logic log_bin;
  logic log_last;

  assign log_bin  = log_valid && log_slot.kind == SLOT_BIN;
  assign log_last = log_slot.bin == BIN_W'(BINS - 1);

  // AIR REFERENCES
  // Read data is valid only in the cycle after the read, so the entry is read again for every
  // bin, one cycle before the bin leaves the log datapath. The read follows the slot that the log
  // output holds in the next cycle, which is the look-ahead slot unless the pipeline holds.
  logic                         air_read;
  logic [ PIX_W-1:0]            air_read_index;
  logic                         air_read_epoch;
  logic                         air_read_copy;
  logic                         air_copy_q;
  logic [COPIES-1:0]            air_write_hit;
  logic [COPIES-1:0]            air_read_hit;
  logic [COPIES-1:0][AIR_W-1:0] air_rdata;
  logic [  BINS-1:0][  X_W-1:0] air_entry;
  logic [ PIX_W-1:0]            air_write_addr;

  assign air_read = advance ? next_valid && next_slot.kind == SLOT_BIN : log_bin;
  assign air_read_index = advance ? next_slot.pixel.index : log_slot.pixel.index;
  assign air_read_epoch = advance ? next_slot.pixel.epoch : log_slot.pixel.epoch;
  assign air_read_copy = select_i[air_read_epoch].air;
  assign air_write_addr = table_write_i.addr[PIX_W-1:0];

  for (genvar c = 0; c < COPIES; c++) begin : g_air_copy
    assign air_write_hit[c] = table_write_valid_i && table_write_i.table_id == TABLE_AIR
        && table_write_i.copy == 1'(c);
    assign air_read_hit[c] = air_read && air_read_copy == 1'(c);

    pmd_ram_1p #(
        .DEPTH(PIXELS),
        .WIDTH(AIR_W)
    ) u_air_ram (
        .clk_i  (clk_i),
        .en_i   (air_write_hit[c] || air_read_hit[c]),
        .we_i   (air_write_hit[c]),
        .addr_i (air_write_hit[c] ? air_write_addr : air_read_index),
        .wdata_i(table_write_i.data[AIR_W-1:0]),
        .rdata_o(air_rdata[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      air_copy_q <= 1'b0;
    end else if (air_read) begin
      air_copy_q <= air_read_copy;
    end
  end

  assign air_entry = air_rdata[air_copy_q];

  // FLUX NORM
  // Two registers, so that a view's flux slots may pass the last corrected bins of the view before.
  logic signed [NORM_W-1:0] norm_q[2];

  always_ff @(posedge clk_i) begin
    if (advance && log_valid) begin
      if (log_slot.kind == SLOT_FLUX) begin
        norm_q[log_slot.norm] <= NORM_W'(log_value);
      end else if (log_slot.kind == SLOT_REF) begin
        norm_q[log_slot.norm] <= norm_q[log_slot.norm] - NORM_W'(log_value);
      end
    end
  end

  // NORMALIZATION
  // The rounding half is placed below the air reference, whose low eight bits are zero.
  logic        [    X_W-1:0] air_bin;
  logic signed [LEVEL_W-1:0] level;

  assign air_bin = air_entry[log_slot.bin];
  assign level = LEVEL_W'({air_bin, ROUND_HALF}) + LEVEL_W'(norm_q[log_slot.norm]) -
      LEVEL_W'(log_value);

  // OFFSET-SUBTRACT STAGE
  // The drift offset takes a stage of its own, because as a fourth operand of the level sum it
  // would not meet the clock.
  logic                      subtract_valid_q;
  logic signed [LEVEL_W-1:0] subtract_level_q;
  logic        [  BIN_W-1:0] subtract_bin_q;
  logic                      subtract_starved_q;
  logic                      subtract_empty_q;
  logic                      subtract_updating_q;
  pixel_tag_t                subtract_pixel_q;
  logic                      subtract_last;
  logic                      subtract_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      subtract_valid_q <= 1'b0;
    end else if (advance) begin
      subtract_valid_q <= log_bin;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && log_bin) begin
      subtract_level_q    <= level;
      subtract_bin_q      <= log_slot.bin;
      subtract_starved_q  <= log_slot.starved;
      subtract_empty_q    <= log_slot.empty;
      subtract_updating_q <= log_slot.updating;
      subtract_pixel_q    <= log_slot.pixel;
    end
  end

  assign subtract_last  = subtract_bin_q == BIN_W'(BINS - 1);
  assign subtract_first = subtract_pixel_q.view_first && subtract_bin_q == '0;

  // DRIFT START
  // The flux-reference slot of a view's first pixel marks the start. The last bin of a
  // charge-sharing pixel ahead of it may still be behind that slot (the tail), and the start then
  // waits until that bin has left this stage. The first bin waits here until the cycle after the
  // handshake, so that it sees the new offsets and its own update follows the copy.
  logic start_mark;
  logic start_valid;
  logic start_ready;
  logic start_pending_q;
  logic start_tail_q;
  logic start_clear_q;
  logic start_copy_q;
  logic pixel_open_q;  // the last bin to leave the log datapath was not a pixel's last
  logic hold;

  assign start_mark = advance && log_valid && log_slot.kind == SLOT_REF &&
      (log_slot.clear || params_i[log_slot.pixel.epoch].modes[MODE_DRIFT]);
  assign start_valid = start_pending_q && !start_tail_q;
  assign hold = subtract_valid_q && subtract_first && start_pending_q;

  // The whole pipeline holds when a finished pixel meets a full output register, and while a
  // view's first bin waits for its drift start.
  assign advance = !(subtract_valid_q && subtract_last && out_valid_q && !out_ready_i) && !hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_open_q    <= 1'b0;
      start_pending_q <= 1'b0;
      start_tail_q    <= 1'b0;
      start_clear_q   <= 1'b0;
      start_copy_q    <= 1'b0;
    end else begin
      if (advance && log_bin) begin
        pixel_open_q <= !log_last;
      end
      if (start_mark) begin
        start_pending_q <= 1'b1;
        start_tail_q    <= pixel_open_q;
        start_clear_q   <= log_slot.clear;
        start_copy_q    <= params_i[log_slot.pixel.epoch].modes[MODE_DRIFT];
      end else begin
        if (start_valid && start_ready) begin
          start_pending_q <= 1'b0;
        end
        if (advance && subtract_valid_q && subtract_last) begin
          start_tail_q <= 1'b0;
        end
      end
    end
  end

  // OFFSET SUBTRACT AND CLAMPS
  logic                                               drift;
  logic        [         BINS-1:0][DRIFT_VALUE_W-1:0] drift_offset;
  logic signed [DRIFT_VALUE_W-1:0]                    offset;
  logic signed [       LINE_W-1:0]                    line;
  logic        [          X_W-1:0]                    x;

  assign drift  = params_i[subtract_pixel_q.epoch].modes[MODE_DRIFT];
  assign offset = drift ? drift_offset[subtract_bin_q] : '0;
  assign line   = LINE_W'(subtract_level_q) - LINE_W'(offset);

  always_comb begin
    if (subtract_starved_q || (!line[LINE_W-1] && line[LINE_W-2:ROUND_SHIFT+X_W] != '0)) begin
      x = X_FULL;
    end else if (line[LINE_W-1]) begin
      x = '0;
    end else begin
      x = line[ROUND_SHIFT+:X_W];
    end
  end

  // DRIFT UPDATE
  logic                            update_valid;
  logic signed [DRIFT_VALUE_W-1:0] update_value;

  assign update_valid = advance && subtract_valid_q && subtract_updating_q && drift &&
      !subtract_starved_q;
  assign update_value = DRIFT_VALUE_W'(subtract_level_q - $signed(LEVEL_W'(ROUND_HALF)));

  pmd_air_drift #(
      .CFG(CFG)
  ) u_air_drift (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .update_valid_i(update_valid),
      .update_bin_i  (subtract_bin_q),
      .update_value_i(update_value),
      .update_shift_i(params_i[subtract_pixel_q.epoch].drift_shift),
      .start_valid_i (start_valid),
      .start_clear_i (start_clear_q),
      .start_copy_i  (start_copy_q),
      .start_ready_o (start_ready),
      .offset_o      (drift_offset),
      .estimate_o    (drift_estimate_o)
  );

  assign drift_offset_o = drift_offset;

  // ASSEMBLY
  // Bins 0 to BINS-2 shift in from the top, and the last bin goes straight out.
  logic       [BINS-2:0][X_W-1:0] assembly_q;
  logic                           empty_seen_q;
  pixel_tag_t                     out_tag;

  always_ff @(posedge clk_i) begin
    if (advance && subtract_valid_q && !subtract_last) begin
      assembly_q[BINS-2] <= x;
      for (int unsigned b = 0; b + 2 < BINS; b++) begin
        assembly_q[b] <= assembly_q[b+1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_seen_q <= 1'b0;
    end else if (advance && subtract_valid_q) begin
      empty_seen_q <= !subtract_last && (empty_seen_q || subtract_empty_q);
    end
  end

  // A pad never takes STARVED.
  always_comb begin
    out_tag = subtract_pixel_q;
    if ((empty_seen_q || subtract_empty_q) && !subtract_pixel_q.flags[FLAG_PADDED]) begin
      out_tag.flags[FLAG_STARVED] = 1'b1;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance && subtract_valid_q && subtract_last) begin
      out_valid_q <= 1'b1;
    end else if (out_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && subtract_valid_q && subtract_last) begin
      out_data_q.tag <= out_tag;
      out_data_q.x   <= {x, assembly_q};
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ))
  else $error("input pixel changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("output pixel changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni) step_q != '0 |-> in_valid_i)
  else $error("input valid dropped in the middle of a pixel");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(air_write_hit & air_read_hit)))
  else $error("air table write hit the copy being read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) air_read |=> log_bin)
  else $error("air entry read out of step with its bin");

  assert property (@(posedge clk_i) disable iff (!rst_ni) log_bin |-> $past(air_read))
  else $error("bin left the log datapath without its air entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_ready_o, out_valid_o}))
  else $error("handshake unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) advance |=> reentry == $past(
      corner_flight_q[2]
  ))
  else $error("corner product left the multiplier out of step with its issue");

  // Each corner product leaves the multiplier after the edge product of its bin.
  logic             edge_seen_q;
  logic [BIN_W-1:0] edge_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_seen_q <= 1'b0;
      edge_bin_q  <= '0;
    end else if (advance && next_valid && next_slot.kind == SLOT_EDGE) begin
      edge_seen_q <= 1'b1;
      edge_bin_q  <= next_slot.bin;
    end else if (advance && reentry) begin
      edge_seen_q <= 1'b0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reentry |-> edge_seen_q && edge_bin_q == next_slot.bin)
  else $error("corner product without the edge product of its bin");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   next_valid && next_slot.kind == SLOT_EDGE |-> !edge_seen_q)
  else $error("edge product before the corner product of the bin ahead");

  // Bins leave the log datapath in order, each pixel from bin 0.
  logic [BIN_W-1:0] bin_expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_expected_q <= '0;
    end else if (advance && log_bin) begin
      bin_expected_q <= log_last ? '0 : bin_expected_q + BIN_W'(1);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) log_bin |-> log_slot.bin == bin_expected_q)
  else $error("bin %0d left the log datapath out of order", log_slot.bin);

  // BLOCKS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && !in_data_i.binned |-> in_data_i.members == MEMBER_W'(1))
  else $error("pixel of a view without binning with %0d members", in_data_i.members);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && in_data_i.binned |-> in_data_i.members <= MEMBER_W'(4))
  else $error("block with %0d members", in_data_i.members);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && in_data_i.binned && in_data_i.members != '0
                   |-> !in_data_i.tag.bad && !in_data_i.tag.flags[FLAG_PADDED])
  else $error("block with good members marked bad or padded");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && in_data_i.binned && in_data_i.members == '0
                   |-> in_data_i.tag.bad != in_data_i.tag.flags[FLAG_PADDED])
  else $error("block without good members neither bad nor padded");

  // Without charge sharing the log input of a block is M, which is 0 only when every good member
  // starved the bin.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   operand_valid_q && operand_slot_q.kind == SLOT_BIN &&
                   operand_slot_q.members != '0 && !operand_slot_q.starved |-> operand_q != '0)
  else $error("log taken of a zero block count");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   operand_valid_q && operand_slot_q.kind == SLOT_BIN && operand_slot_q.block
                   |-> operand_q < (FLUX_W'(1) << BLOCK_COUNT_W))
  else $error("block log input above 24 bits");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   log_bin && log_slot.blank |-> log_slot.starved && !log_slot.empty)
  else $error("bin of a bad block not forced, or marked starved");

  // DRIFT START
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_mark |-> !start_pending_q)
  else $error("drift start of a view before the start of the view ahead");

  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |-> !start_tail_q)
  else $error("first bin of a view held ahead of a bin of the pixel before");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid && !start_ready |=> start_valid)
  else $error("drift start withdrawn before its handshake");

  // DRIFT RULES
  // Each pixel's rule is taken from its input fields when it is first offered, because its
  // flux-reference slot may leave the log datapath before the handshake. Pixels reach the
  // subtract stage in that order, and starts are handed over in the order of their marks.
  localparam int unsigned RULE_DEPTH = 16;
  localparam int unsigned RULE_W = $clog2(RULE_DEPTH);

  typedef struct packed {
    logic            eligible;
    logic            correct;
    logic [BINS-1:0] starved;
  } drift_rule_t;

  typedef struct packed {
    logic              clear;
    logic              copy;
    logic [RULE_W-1:0] pixel;  // place of the marking pixel in the rule ring
  } drift_mark_t;

  logic                     in_waiting_q;
  logic                     rule_offer;
  logic                     rule_marks;
  drift_rule_t              rule_in;
  drift_rule_t              rule_q         [RULE_DEPTH];
  drift_mark_t              mark_q         [RULE_DEPTH];
  logic        [RULE_W-1:0] rule_in_q;
  logic        [RULE_W-1:0] rule_out_q;
  logic        [  RULE_W:0] rule_count_q;
  logic        [RULE_W-1:0] mark_in_q;
  logic        [RULE_W-1:0] mark_out_q;
  logic        [  RULE_W:0] mark_count_q;
  logic        [  BINS-1:0] rule_updated_q;
  logic        [  BINS-1:0] rule_updated;
  logic                     rule_finished;
  logic                     rule_start;
  drift_rule_t              rule_head;
  drift_mark_t              mark_head;
  logic        [       1:0] hold_run_q;

  assign rule_offer = in_valid_i && !in_waiting_q;
  assign rule_marks = in_data_i.tag.view_first &&
      (in_data_i.drift_clear || params_i[in_data_i.tag.epoch].modes[MODE_DRIFT]);
  assign rule_in.eligible = in_data_i.air_reference &&
      params_i[in_data_i.tag.epoch].modes[MODE_DRIFT] && !in_data_i.tag.bad &&
      !in_data_i.tag.flags[FLAG_PADDED] && !in_data_i.tag.flags[FLAG_SATURATED] &&
      !(in_data_i.binned && in_data_i.members != MEMBERS_FULL);
  assign rule_in.correct = in_data_i.correct;
  assign rule_in.starved = in_data_i.starved;
  assign rule_finished = advance && subtract_valid_q && subtract_last;
  assign rule_start = start_valid && start_ready;
  assign rule_head = rule_q[rule_out_q];
  assign mark_head = mark_q[mark_out_q];
  assign rule_updated = rule_updated_q | (update_valid ? BINS'(1) << subtract_bin_q : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_waiting_q   <= 1'b0;
      rule_in_q      <= '0;
      rule_out_q     <= '0;
      rule_count_q   <= '0;
      mark_in_q      <= '0;
      mark_out_q     <= '0;
      mark_count_q   <= '0;
      rule_updated_q <= '0;
      hold_run_q     <= '0;
    end else begin
      in_waiting_q <= in_valid_i && !in_ready_o;
      hold_run_q   <= hold ? hold_run_q + 2'd1 : '0;
      if (rule_offer) begin
        rule_in_q <= rule_in_q + 1'b1;
      end
      if (rule_finished) begin
        rule_out_q <= rule_out_q + 1'b1;
      end
      rule_count_q <= rule_count_q + (RULE_W + 1)'(rule_offer) - (RULE_W + 1)'(rule_finished);
      if (rule_offer && rule_marks) begin
        mark_in_q <= mark_in_q + 1'b1;
      end
      if (rule_start) begin
        mark_out_q <= mark_out_q + 1'b1;
      end
      mark_count_q <= mark_count_q + (RULE_W + 1)'(rule_offer && rule_marks) -
          (RULE_W + 1)'(rule_start);
      rule_updated_q <= rule_finished ? '0 : rule_updated;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rule_offer) begin
      rule_q[rule_in_q] <= rule_in;
    end
    if (rule_offer && rule_marks) begin
      mark_q[mark_in_q] <= '{
          clear: in_data_i.drift_clear,
          copy: params_i[in_data_i.tag.epoch].modes[MODE_DRIFT],
          pixel: rule_in_q
      };
    end
  end

  drift_rules_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rule_offer |-> 32'(rule_count_q) < RULE_DEPTH)
  else $error("more pixels inside than the drift checks follow");

  drift_update_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_valid |-> rule_count_q != '0 && rule_head.eligible &&
                   !rule_head.starved[subtract_bin_q] && !rule_updated_q[subtract_bin_q])
  else $error("drift update of bin %0d of a pixel that the rule keeps out", subtract_bin_q);

  drift_update_all :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rule_finished && !rule_head.correct
                   |-> rule_updated == (rule_head.eligible ? ~rule_head.starved : '0))
  else $error("drift updates of a pixel that the rule does not give");

  drift_start_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rule_start |-> mark_count_q != '0 && start_clear_q == mark_head.clear &&
                   start_copy_q == mark_head.copy && mark_head.pixel == rule_out_q)
  else $error("drift start not that of the view's first pixel, or ahead of earlier updates");

  drift_first_bin_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   advance && subtract_valid_q && subtract_first
                   |-> mark_count_q == '0 || mark_head.pixel != rule_out_q)
  else $error("first bin of a view left before its drift start");

  drift_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |-> hold_run_q < 2'd2)
  else $error("first bin of a view held for more than two cycles");

  // PROGRESS
  // A corrected pixel issues 2 * BINS + 2 slots around the return of up to BINS + 1 corner
  // products, and its last bin leaves eleven cycles after its last corner product is issued. The
  // cycles in which a view's first bin is held for its drift start are left out of the latency,
  // and the input may wait up to two cycles more behind them.
  pmd_progress_check #(
      .WAIT_BASE     (3 * BINS + 4),
      .WAIT_STALLS   (3),
      .LATENCY_BASE  (11),
      .LATENCY_STALLS(4)
  ) u_progress_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_i (in_ready_o),
      .out_valid_i(out_valid_o),
      .out_ready_i(out_ready_i),
      .exempt_i   (hold)
  );

`endif

endmodule
