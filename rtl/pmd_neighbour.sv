// Neighbour window of the charge-sharing compensation, with the bad-pixel map lookup.
module pmd_neighbour
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG            = PMD_CFG_DEFAULT,
    parameter type      corr_pixel_t   = logic,
    parameter type      window_pixel_t = logic,
    parameter type      table_write_t  = logic
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  corr_pixel_t in_data_i,

    output logic          out_valid_o,
    input  logic          out_ready_i,
    output window_pixel_t out_data_o,

    input pmd_params_t [1:0] params_i,
    input pmd_select_t [1:0] select_i,

    input logic         table_write_valid_i,
    input table_write_t table_write_i
);

  // SIZES
  localparam int unsigned BINS = CFG.BINS;
  localparam int unsigned ROW_MAX = CFG.ROW_MAX;
  localparam int unsigned PIX_W = pixel_width(CFG);
  localparam int unsigned COLUMN_W = column_width(CFG);
  localparam int unsigned POSITION_W = COLUMN_W + 1;  // column, one past the row end included
  localparam int unsigned ROW_PIXELS_W = COLUMN_W + 1;
  localparam int unsigned HELD_W = COLUMN_W + 3;  // held pixels, under three rows and a few
  localparam int unsigned NEIGHBOURS_W = CORR_W + 2;  // sum of four counts
  localparam int unsigned BIT_W = 6;  // pixel within a bad-map word
  localparam int unsigned MAP_WORD_W = 1 << BIT_W;
  localparam int unsigned WORD_ADDR_W = PIX_W - BIT_W;
  localparam int unsigned COPIES = 2;

  localparam int unsigned SLOTS_W = 2;  // emitting steps in flight, up to the two places
  localparam logic [COLUMN_W-1:0] COLUMN_FIRST = '0;
  localparam logic [POSITION_W-1:0] POSITION_FIRST = '0;

  // rows of the view that the input has completed, saturating
  typedef enum logic [1:0] {
    ROW_FIRST  = 2'd0,
    ROW_SECOND = 2'd1,
    ROW_LATER  = 2'd2
  } row_e;

  // flush of the pixels held for a view
  typedef enum logic {
    PART_TAIL = 1'b0,  // rest of the row above the last input row
    PART_LAST = 1'b1   // the last row of the view
  } part_e;

  typedef type (in_data_i.tag) pixel_tag_t;
  typedef logic [BINS-1:0][CORR_W-1:0] counts_t;

  // line-buffer entry and window cell
  typedef struct packed {
    logic    usable;  // exists, good and not padded
    counts_t count;
  } cell_t;

  // payload-buffer entry, the tag without the sequence number and the wide bit, which the
  // window pixels do not need
  typedef struct packed {
    logic              slot;         // flux register of the view
    logic [BINS-1:0]   starved;
    logic [PIX_W-1:0]  index;
    logic              row_end;
    logic              view_first;
    logic              view_last;
    logic              epoch;
    logic              bad;
    logic              air_reference;
    logic              drift_clear;
    logic [FLAG_W-1:0] flags;
  } payload_t;

  typedef struct packed {
    cell_t top;
    cell_t middle;
    cell_t bottom;
  } column_t;

  // one step of the window sequencer
  typedef struct packed {
    logic                window;        // a new column enters the window
    logic                emit;          // the centre of the window leaves
    logic                column_zero;   // first column of a row
    logic                read_top;
    logic                read_middle;
    logic                top_buffer;    // line buffer of the top row, the middle row in the other
    logic                bottom;        // the input pixel is the bottom cell
    logic                write;
    logic                write_buffer;
    logic [COLUMN_W-1:0] address;
  } step_t;

  // BAD MAP
  // Both copies share one two-port RAM with the copy as the top address bit, so that the map
  // fits one macro. The loader writes only a copy that no pixel reads, so the ports never meet
  // on one address.
  localparam int unsigned MAP_DEPTH = COPIES << WORD_ADDR_W;

  logic                   map_read;
  logic                   map_read_copy;
  logic                   map_write;
  logic [ MAP_WORD_W-1:0] map_rdata;
  logic [WORD_ADDR_W-1:0] map_read_addr;
  logic [WORD_ADDR_W-1:0] map_write_addr;

  assign map_read = in_valid_i;
  assign map_read_copy = select_i[in_data_i.tag.epoch].bad;
  assign map_read_addr = in_data_i.tag.index[PIX_W-1:BIT_W];
  assign map_write = table_write_valid_i && table_write_i.table_id == TABLE_BAD;
  assign map_write_addr = table_write_i.addr[WORD_ADDR_W-1:0];

  pmd_ram_1r1w #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(MAP_WORD_W)
  ) u_bad_ram (
      .clk_i  (clk_i),
      .re_i   (map_read),
      .raddr_i({map_read_copy, map_read_addr}),
      .rdata_o(map_rdata),
      .we_i   (map_write),
      .waddr_i({table_write_i.copy, map_write_addr}),
      .wdata_i(table_write_i.data[MAP_WORD_W-1:0])
  );

  // LOOKAHEAD
  // The map word is read in the cycle of the handshake and is on the RAM output only in the
  // next one, so the bit is kept in look_bad_q while the pixel waits.
  logic        handshake;
  logic        look_valid_q;
  logic        look_fresh_q;
  logic        look_bad_q;
  corr_pixel_t look_q;
  logic        look_bad;
  logic        look_correct;
  logic        look_leave;
  pixel_tag_t  look_tag;
  cell_t       look_cell;

  assign handshake = in_valid_i && in_ready_o;
  assign in_ready_o = !look_valid_q || look_leave;
  assign look_bad = look_fresh_q ? map_rdata[look_q.tag.index[BIT_W-1:0]] : look_bad_q;
  assign look_correct = params_i[look_q.tag.epoch].modes[MODE_CHARGE_SHARING] && !look_q.tag.wide;

  always_comb begin
    look_tag         = look_q.tag;
    look_tag.bad     = look_bad;
    look_cell.usable = !look_bad && !look_q.tag.flags[FLAG_PADDED];
    look_cell.count  = look_q.count;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
      look_fresh_q <= 1'b0;
    end else begin
      if (in_ready_o) begin
        look_valid_q <= in_valid_i;
      end
      look_fresh_q <= handshake;
    end
  end

  always_ff @(posedge clk_i) begin
    if (handshake) begin
      look_q <= in_data_i;
    end
    look_bad_q <= look_bad;
  end

  // INPUT POSITION
  // The column and row of the lookahead pixel follow from the tags of the pixels before it.
  logic [COLUMN_W-1:0] in_column_q;
  row_e                in_row_q;
  logic                in_parity_q;  // line buffer of the current input row
  logic [COLUMN_W-1:0] in_row_last_q;  // last column of the view's rows
  logic [COLUMN_W-1:0] in_base_q;  // buffer entry of column 0
  logic                in_slot_q;
  logic [COLUMN_W-1:0] look_column;
  row_e                look_row;
  row_e                look_row_next;
  logic                look_window;
  logic                look_emit;
  logic                look_flush;

  assign look_column = look_q.tag.view_first ? COLUMN_FIRST : in_column_q;
  assign look_row = look_q.tag.view_first ? ROW_FIRST : in_row_q;
  assign look_row_next = (look_row == ROW_FIRST) ? ROW_SECOND : ROW_LATER;
  assign look_window = look_row != ROW_FIRST;
  assign look_emit = look_window && look_column != COLUMN_FIRST;
  assign look_flush = look_q.tag.row_end && (look_window || look_q.tag.view_last);

  // FLUSH STATE
  logic                   flush_pending_q;
  logic                   flush_last_q;  // flush of a whole view, not only a row's tail
  part_e                  flush_part_q;
  logic  [POSITION_W-1:0] flush_position_q;
  logic  [  COLUMN_W-1:0] flush_column_q;  // column of the view's last pixel
  logic  [  COLUMN_W-1:0] flush_row_last_q;
  row_e                   flush_row_q;  // row of the last input pixel
  logic                   flush_parity_q;  // line buffer of that row
  logic  [  COLUMN_W-1:0] flush_base_q;
  logic                   flush_edge;
  logic                   flush_final;
  logic                   flush_emit;
  step_t                  flush_step;

  assign flush_edge = flush_part_q == PART_TAIL &&
      flush_position_q == POSITION_W'(flush_row_last_q) + 1'b1;
  assign flush_final = flush_part_q == PART_LAST &&
      flush_position_q == POSITION_W'(flush_column_q) + 1'b1;
  assign flush_emit = flush_position_q != POSITION_FIRST;

  always_comb begin
    flush_step             = '0;
    flush_step.window      = 1'b1;
    flush_step.emit        = flush_emit;
    flush_step.column_zero = flush_position_q == POSITION_FIRST;
    flush_step.address     = flush_base_q + flush_position_q[COLUMN_W-1:0];
    if (flush_part_q == PART_TAIL) begin
      flush_step.read_middle = !flush_edge;
      flush_step.read_top    = !flush_edge && flush_row_q == ROW_LATER;
      flush_step.top_buffer  = flush_parity_q;
    end else begin
      flush_step.read_middle = flush_position_q <= POSITION_W'(flush_column_q);
      flush_step.read_top = flush_row_q != ROW_FIRST &&
          flush_position_q <= POSITION_W'(flush_row_last_q);
      flush_step.top_buffer = !flush_parity_q;
    end
  end

  // ENTRY GUARD
  // While a view is flushed, the first row of the next view writes the buffer of the flushed
  // view's last row. An entry is free once the flush has read it for the last time: in the last
  // part up to the last pixel's column, and in the tail beyond it. Each view starts its columns
  // at the entry after its last pixel's, so the next view's first row fills the entries in the
  // order in which the flush frees them.
  logic [COLUMN_W-1:0] look_address;
  logic [COLUMN_W-1:0] flushed_column;  // column of the flushed view at the same entry
  logic                entry_free;

  assign look_address   = in_base_q + look_column;
  assign flushed_column = look_address - flush_base_q;

  always_comb begin
    if (flushed_column <= flush_column_q) begin
      entry_free = flush_part_q == PART_LAST && flush_position_q > POSITION_W'(flushed_column);
    end else if (flushed_column <= flush_row_last_q) begin
      entry_free = flush_part_q == PART_LAST || flush_position_q > POSITION_W'(flushed_column);
    end else begin
      entry_free = 1'b1;
    end
  end

  // ISSUE
  // A step takes two cycles: the reads in the first and the writes in the second. A step that
  // emits needs a free place among the result slot and the output register, counted from
  // registers alone, so that the window pipeline never stalls.
  logic                write_cycle_q;
  logic  [SLOTS_W-1:0] emits_flying_q;  // issued, not yet landed
  logic                result_valid_q;
  logic                out_valid_q;
  logic                slot_free;
  logic                flush_ready;
  logic                input_allowed;
  logic                input_ready;
  logic                flush_issue;
  logic                input_issue;
  logic                step_issue;
  step_t               input_step;
  step_t               issue_step;

  assign slot_free = emits_flying_q + SLOTS_W'(result_valid_q) + SLOTS_W'(out_valid_q) < SLOTS_W'(2);
  assign flush_ready = flush_pending_q && (!flush_emit || slot_free);
  assign input_allowed = flush_pending_q ?
      (flush_last_q && !look_window && !look_q.tag.view_last && entry_free) :
      (!look_emit || slot_free);
  assign input_ready = look_valid_q && look_correct && input_allowed;
  assign flush_issue = !write_cycle_q && flush_ready;
  assign input_issue = !write_cycle_q && !flush_ready && input_ready;
  assign step_issue = flush_issue || input_issue;

  always_comb begin
    input_step              = '0;
    input_step.window       = look_window;
    input_step.emit         = look_emit;
    input_step.column_zero  = look_column == COLUMN_FIRST;
    input_step.read_middle  = look_window;
    input_step.read_top     = look_row == ROW_LATER;
    input_step.top_buffer   = in_parity_q;
    input_step.bottom       = 1'b1;
    input_step.write        = 1'b1;
    input_step.write_buffer = in_parity_q;
    input_step.address      = look_address;
  end

  assign issue_step = flush_issue ? flush_step : input_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_cycle_q    <= 1'b0;
      in_column_q      <= '0;
      in_row_q         <= ROW_FIRST;
      in_parity_q      <= 1'b0;
      in_row_last_q    <= '0;
      in_base_q        <= '0;
      in_slot_q        <= 1'b0;
      flush_pending_q  <= 1'b0;
      flush_last_q     <= 1'b0;
      flush_part_q     <= PART_TAIL;
      flush_position_q <= '0;
      flush_column_q   <= '0;
      flush_row_last_q <= '0;
      flush_row_q      <= ROW_FIRST;
      flush_parity_q   <= 1'b0;
      flush_base_q     <= '0;
    end else begin
      write_cycle_q <= step_issue;

      if (input_issue) begin
        if (look_q.tag.row_end) begin
          in_column_q <= '0;
          in_row_q    <= look_row_next;
          if (!look_q.tag.view_last) begin
            in_parity_q <= !in_parity_q;
          end
          if (look_row == ROW_FIRST) begin
            in_row_last_q <= look_column;
          end
        end else begin
          in_column_q <= look_column + 1'b1;
          in_row_q    <= look_row;
        end
        if (look_q.tag.view_last) begin
          in_base_q <= look_address + 1'b1;
          in_slot_q <= !in_slot_q;
        end
        if (look_flush) begin
          flush_pending_q  <= 1'b1;
          flush_last_q     <= look_q.tag.view_last;
          flush_part_q     <= look_window ? PART_TAIL : PART_LAST;
          flush_position_q <= look_window ? POSITION_W'(look_column) + 1'b1 : POSITION_FIRST;
          flush_column_q   <= look_column;
          flush_row_last_q <= look_window ? in_row_last_q : look_column;
          flush_row_q      <= look_row;
          flush_parity_q   <= in_parity_q;
          flush_base_q     <= in_base_q;
        end
      end

      if (flush_issue) begin
        if (flush_edge) begin
          if (flush_last_q) begin
            flush_part_q     <= PART_LAST;
            flush_position_q <= POSITION_FIRST;
          end else begin
            flush_pending_q <= 1'b0;
          end
        end else if (flush_final) begin
          flush_pending_q <= 1'b0;
        end else begin
          flush_position_q <= flush_position_q + 1'b1;
        end
      end
    end
  end

  // STEP REGISTER
  // The register loads in every cycle but the write cycle, whether or not a step issues, so
  // that its wide enable comes from a flop and not from the issue logic.
  step_t    step_q;
  cell_t    step_cell_q;
  payload_t step_payload_q;
  payload_t look_payload;

  always_comb begin
    look_payload.slot        = in_slot_q;
    look_payload.starved     = look_q.starved;
    look_payload.index       = look_q.tag.index;
    look_payload.row_end     = look_q.tag.row_end;
    look_payload.view_first  = look_q.tag.view_first;
    look_payload.view_last   = look_q.tag.view_last;
    look_payload.epoch       = look_q.tag.epoch;
    look_payload.bad         = look_bad;
    look_payload.air_reference   = look_q.air_reference;
    look_payload.drift_clear = look_q.drift_clear;
    look_payload.flags       = look_q.tag.flags;
  end

  always_ff @(posedge clk_i) begin
    if (!write_cycle_q) begin
      step_q         <= issue_step;
      step_cell_q    <= look_cell;
      step_payload_q <= look_payload;
    end
  end

  // VIEW FLUX AND ROW LENGTH
  logic [1:0][      FLUX_W-1:0] flux_q;
  logic [1:0][ROW_PIXELS_W-1:0] view_row_pixels_q;

  always_ff @(posedge clk_i) begin
    if (input_issue && look_q.tag.view_first) begin
      flux_q[in_slot_q]            <= look_q.flux;
      view_row_pixels_q[in_slot_q] <= look_q.row_pixels;
    end
  end

  // LINE BUFFERS
  // A buffer holds every second row of a view, column c at entry c plus the view's base. Each
  // buffer is read in the first cycle of a step and written in the second.
  logic     [1:0] line_read;
  logic     [1:0] line_write;
  cell_t    [1:0] line_rdata;
  logic           payload_read;
  logic           payload_write;
  payload_t       payload_rdata;

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_line
    assign line_read[buffer] = step_issue &&
        ((issue_step.read_top && issue_step.top_buffer == 1'(buffer)) ||
         (issue_step.read_middle && issue_step.top_buffer != 1'(buffer)));
    assign line_write[buffer] = write_cycle_q && step_q.write && step_q.write_buffer == 1'(buffer);

    pmd_ram_1p #(
        .DEPTH(ROW_MAX),
        .WIDTH($bits(cell_t))
    ) u_line_ram (
        .clk_i  (clk_i),
        .en_i   (line_read[buffer] || line_write[buffer]),
        .we_i   (line_write[buffer]),
        .addr_i (write_cycle_q ? step_q.address : issue_step.address),
        .wdata_i(step_cell_q),
        .rdata_o(line_rdata[buffer])
    );
  end

  // PAYLOAD BUFFER
  // Each entry holds the pixel of its column that leaves next.
  assign payload_read  = step_issue && issue_step.read_middle;
  assign payload_write = write_cycle_q && step_q.write;

  pmd_ram_1p #(
      .DEPTH(ROW_MAX),
      .WIDTH($bits(payload_t))
  ) u_payload_ram (
      .clk_i  (clk_i),
      .en_i   (payload_read || payload_write),
      .we_i   (payload_write),
      .addr_i (write_cycle_q ? step_q.address : issue_step.address),
      .wdata_i(step_payload_q),
      .rdata_o(payload_rdata)
  );

  // WINDOW
  // Columns shift from right to left. A row starts with an empty centre, so that its first
  // pixel sees no left neighbour one step later.
  column_t  left_q;
  column_t  centre_q;
  column_t  right_q;
  payload_t centre_payload_q;
  payload_t right_payload_q;
  column_t  new_column;
  logic     window_shift;
  logic     window_emit_q;

  assign window_shift = write_cycle_q && step_q.window;

  always_comb begin
    new_column.top           = line_rdata[step_q.top_buffer];
    new_column.top.usable    = step_q.read_top && line_rdata[step_q.top_buffer].usable;
    new_column.middle        = line_rdata[!step_q.top_buffer];
    new_column.middle.usable = step_q.read_middle && line_rdata[!step_q.top_buffer].usable;
    new_column.bottom        = step_cell_q;
    new_column.bottom.usable = step_q.bottom && step_cell_q.usable;
  end

  always_ff @(posedge clk_i) begin
    if (window_shift) begin
      left_q           <= centre_q;
      centre_q         <= right_q;
      right_q          <= new_column;
      centre_payload_q <= right_payload_q;
      right_payload_q  <= payload_rdata;
      if (step_q.column_zero) begin
        centre_q.top.usable    <= 1'b0;
        centre_q.middle.usable <= 1'b0;
        centre_q.bottom.usable <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_emit_q <= 1'b0;
    end else begin
      window_emit_q <= window_shift && step_q.emit;
    end
  end

  // DIFFERENCES
  // A neighbour that is out of frame, bad or padded counts with the centre's own value.
  function automatic logic [CORR_W-1:0] neighbour(cell_t entry, int unsigned bin,
                                                  logic [CORR_W-1:0] own);
    return entry.usable ? entry.count[bin] : own;
  endfunction

  function automatic logic [NEIGHBOURS_W-1:0] four_sum(cell_t first, cell_t second, cell_t third,
                                                       cell_t fourth, int unsigned bin,
                                                       logic [CORR_W-1:0] own);
    logic [NEIGHBOURS_W-1:0] sum;
    sum = NEIGHBOURS_W'(neighbour(first, bin, own));
    sum = sum + NEIGHBOURS_W'(neighbour(second, bin, own));
    sum = sum + NEIGHBOURS_W'(neighbour(third, bin, own));
    sum = sum + NEIGHBOURS_W'(neighbour(fourth, bin, own));
    return sum;
  endfunction

  window_pixel_t result_d;
  logic          centre_replaced;

  assign centre_replaced = centre_payload_q.bad || centre_payload_q.flags[FLAG_PADDED];

  always_comb begin
    logic [      CORR_W-1:0] own;
    logic [NEIGHBOURS_W-1:0] edge_sum;
    logic [NEIGHBOURS_W-1:0] corner_sum;
    logic [NEIGHBOURS_W-1:0] own_sum;
    result_d                = '0;
    result_d.tag.index      = centre_payload_q.index;
    result_d.tag.row_end    = centre_payload_q.row_end;
    result_d.tag.view_first = centre_payload_q.view_first;
    result_d.tag.view_last  = centre_payload_q.view_last;
    result_d.tag.epoch      = centre_payload_q.epoch;
    result_d.tag.bad        = centre_payload_q.bad;
    result_d.tag.flags      = centre_payload_q.flags;
    result_d.flux           = flux_q[centre_payload_q.slot];
    result_d.row_pixels     = view_row_pixels_q[centre_payload_q.slot];
    result_d.air_reference      = centre_payload_q.air_reference;
    result_d.drift_clear    = centre_payload_q.drift_clear;
    result_d.correct        = 1'b1;
    result_d.members        = MEMBER_W'(1);
    result_d.starved        = centre_payload_q.starved;
    for (int unsigned b = 0; b < BINS; b++) begin
      own = centre_q.middle.count[b];
      edge_sum = four_sum(left_q.middle, right_q.middle, centre_q.top, centre_q.bottom, b, own);
      corner_sum = four_sum(left_q.top, left_q.bottom, right_q.top, right_q.bottom, b, own);
      own_sum = {own, 2'b00};
      result_d.count[b] = WINDOW_COUNT_W'(own);
      if (!centre_replaced) begin
        result_d.edge_diff[b]   = DIFF_W'(edge_sum) - DIFF_W'(own_sum);
        result_d.corner_diff[b] = DIFF_W'(corner_sum) - DIFF_W'(own_sum);
      end
    end
  end

  // RESULT SLOT
  // A result lands in the output register when that is free, and in the slot otherwise. The
  // slot is always empty when a result lands, because a full slot means a full output register
  // and no place left to issue into.
  window_pixel_t result_q;
  logic          result_move;
  logic          result_land;
  logic          out_free;
  logic          out_take_held;

  assign result_move   = result_valid_q && out_free;
  assign result_land   = window_emit_q && out_free;
  assign out_take_held = result_move || result_land;

  always_ff @(posedge clk_i) begin
    if (window_emit_q && !result_land) begin
      result_q <= result_d;
    end
  end

  // HELD PIXELS
  // Every pixel from its input step until it reaches the output register.
  logic [HELD_W-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      emits_flying_q <= '0;
      held_q         <= '0;
    end else begin
      if (window_emit_q && !result_land) begin
        result_valid_q <= 1'b1;
      end else if (result_move) begin
        result_valid_q <= 1'b0;
      end
      if (step_issue && issue_step.emit && !window_emit_q) begin
        emits_flying_q <= emits_flying_q + 1'b1;
      end else if (!(step_issue && issue_step.emit) && window_emit_q) begin
        emits_flying_q <= emits_flying_q - 1'b1;
      end
      if (input_issue && !out_take_held) begin
        held_q <= held_q + 1'b1;
      end else if (!input_issue && out_take_held) begin
        held_q <= held_q - 1'b1;
      end
    end
  end

  // BYPASS
  // A pixel without charge sharing, binned or not, goes straight to the output register, but
  // only when no pixel is held, so that it never overtakes the flush of the view before it.
  logic          bypass_move;
  window_pixel_t bypass_d;

  assign bypass_move = look_valid_q && !look_correct && held_q == '0 && out_free;
  assign look_leave  = bypass_move || input_issue;

  always_comb begin
    bypass_d             = '0;
    bypass_d.tag         = look_tag;
    bypass_d.flux        = look_q.flux;
    bypass_d.row_pixels  = look_q.row_pixels;
    bypass_d.air_reference   = look_q.air_reference;
    bypass_d.drift_clear = look_q.drift_clear;
    bypass_d.members     = MEMBER_W'(1);
    bypass_d.starved     = look_q.starved;
    for (int unsigned b = 0; b < BINS; b++) begin
      bypass_d.count[b] = WINDOW_COUNT_W'(look_q.count[b]);
    end
  end

  // OUTPUT REGISTER
  window_pixel_t out_q;

  assign out_free = !out_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      if (out_take_held || bypass_move) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_move) begin
      out_q <= result_q;
    end else if (result_land) begin
      out_q <= result_d;
    end else if (bypass_move) begin
      out_q <= bypass_d;
    end
  end

  assign out_data_o  = out_q;
  assign out_valid_o = out_valid_q;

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
  ))
  else $error("output pixel changed before its handshake");

  output_single_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> out_data_o.members == MEMBER_W'(1) && !out_data_o.binned)
  else $error("output pixel with %0d members or marked binned", out_data_o.members);

  handshake_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_ready_o, out_valid_o}))
  else $error("handshake unknown");

  map_write_misses_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(map_write && map_read && table_write_i.copy == map_read_copy))
  else $error("bad-map write hit the copy being read");

  result_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_emit_q |-> !result_valid_q)
  else $error("window result met a full result slot");

  bypass_behind_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass_move |-> !flush_pending_q && !write_cycle_q && !window_emit_q && !result_valid_q)
  else $error("pixel without charge sharing passed held pixels");

  // OUTPUT ORDER
  logic             order_seen_q;
  logic             order_last_q;
  logic [PIX_W-1:0] order_index_q;
  logic             out_take;

  assign out_take = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_seen_q <= 1'b0;
    end else if (out_take) begin
      order_seen_q  <= 1'b1;
      order_last_q  <= out_data_o.tag.view_last;
      order_index_q <= out_data_o.tag.index;
    end
  end

  output_view_starts_at_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && out_data_o.tag.view_first |-> out_data_o.tag.index == '0)
  else $error("view started at pixel %0d", out_data_o.tag.index);

  output_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && order_seen_q |-> (order_last_q ? out_data_o.tag.view_first :
      !out_data_o.tag.view_first && out_data_o.tag.index == order_index_q + 1'b1))
  else $error("pixel %0d left out of order", out_data_o.tag.index);

  // WRITTEN ENTRIES
  // Views are numbered from 1 as they enter the window sequencer, and every entry records the
  // view that wrote it, 0 for none since reset.
  int unsigned view_number_q;
  int unsigned flush_view_q;
  int unsigned step_view_q;
  int unsigned issue_view;
  int unsigned line_writer_q   [2][ROW_MAX];
  int unsigned payload_writer_q[   ROW_MAX];

  assign issue_view = flush_issue ? flush_view_q :
      (look_q.tag.view_first ? view_number_q + 1 : view_number_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_number_q <= 0;
      flush_view_q  <= 0;
      step_view_q   <= 0;
      for (int unsigned c = 0; c < ROW_MAX; c++) begin
        line_writer_q[0][c] <= 0;
        line_writer_q[1][c] <= 0;
        payload_writer_q[c] <= 0;
      end
    end else begin
      if (input_issue) begin
        view_number_q <= issue_view;
        if (look_flush) begin
          flush_view_q <= issue_view;
        end
      end
      if (step_issue) begin
        step_view_q <= issue_view;
      end
      if (write_cycle_q && step_q.write) begin
        line_writer_q[step_q.write_buffer][step_q.address] <= step_view_q;
        payload_writer_q[step_q.address] <= step_view_q;
      end
    end
  end

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_line_check
    line_read_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        line_read[buffer] |-> issue_view != 0 &&
        line_writer_q[buffer][issue_step.address] == issue_view)
    else
      $error(
          "line buffer %0d entry %0d read before view %0d wrote it",
          buffer,
          issue_step.address,
          issue_view
      );
  end

  payload_read_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      payload_read |-> issue_view != 0 && payload_writer_q[issue_step.address] == issue_view)
  else $error("payload entry %0d read before view %0d wrote it", issue_step.address, issue_view);

  // PROGRESS
  // A held pixel waits for the pixels of the next row, so the cycles in which the sequencer
  // holds pixels but has neither a flush nor an input pixel are left out of its latency. Every
  // pixel ahead of a waiting one costs at most a step and one output stall.
  logic neighbour_wait;

  assign neighbour_wait = held_q != '0 && !flush_pending_q && !look_valid_q;

  pmd_progress_check #(
      .WAIT_BASE     ((ROW_MAX << 4) + 64),
      .WAIT_STALLS   ((ROW_MAX << 1) + 8),
      .LATENCY_BASE  ((ROW_MAX << 5) + 64),
      .LATENCY_STALLS((ROW_MAX << 2) + 8),
      .TRACK_DEPTH   (ROW_MAX << 2)
  ) u_progress_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_i (in_ready_o),
      .out_valid_i(out_valid_o),
      .out_ready_i(out_ready_i),
      .exempt_i   (neighbour_wait)
  );

  // ARRIVAL ORDER
  // Every pixel taken is kept until it leaves, with the cycle in which it became due: its own
  // handshake without charge sharing, and otherwise the handshake of pixel p + ROW_PIXELS + 1 or
  // of the view's last pixel, whichever comes first. The bounds are those of the formal harness,
  // whose proofs run at ROW_MAX 4 with R = 3 and R = 7 only.
  localparam int unsigned ARRIVAL_DEPTH = (ROW_MAX << 2) + 8;
  localparam int unsigned DUE_WAIT_BASE = (ROW_MAX << 2) + 12;
  localparam int unsigned DUE_WAIT_STALLS = (ROW_MAX << 1) + 4;
  localparam int unsigned DUE_LATENCY_BASE = (ROW_MAX << 3) + 16;
  localparam int unsigned DUE_LATENCY_STALLS = ROW_MAX << 2;

  corr_pixel_t arrival_q[ARRIVAL_DEPTH];
  logic arrival_due_q[ARRIVAL_DEPTH];
  int unsigned arrival_cycle_q[ARRIVAL_DEPTH];  // cycle in which it became due
  int unsigned arrival_ready_q[ARRIVAL_DEPTH];  // ready cycles up to that one
  logic arrival_held_q[ARRIVAL_DEPTH];
  int unsigned arrived_q;
  int unsigned departed_q;
  int unsigned cycle_q;
  int unsigned row_pixels_q;  // ROW_PIXELS of the input view, 0 until its first row has ended
  int unsigned row_pixels;
  int unsigned stall_run_q;
  int unsigned stall_max_q;
  int unsigned stall_seen;
  int unsigned wait_run_q;
  int unsigned wait_allowance_q;  // DUE_WAIT_STALLS times the longest stall run so far
  int unsigned latency_allowance_q;  // DUE_LATENCY_STALLS times the same
  int unsigned wait_allowance;
  int unsigned latency_allowance;
  int unsigned ready_seen_q;  // cycles with the output ready since reset
  int unsigned ready_seen;
  int unsigned leave_ready_q;  // ready cycles up to the last output handshake
  logic in_correct;
  // The check compares the tag and starved bits only, as the proof does.
  // verilator lint_off UNUSEDSIGNAL
  corr_pixel_t departing;
  // verilator lint_on UNUSEDSIGNAL

  assign in_correct = params_i[in_data_i.tag.epoch].modes[MODE_CHARGE_SHARING] &&
      !in_data_i.tag.wide;
  assign row_pixels = in_data_i.tag.view_first ? 0 : row_pixels_q;
  assign departing = arrival_q[departed_q%ARRIVAL_DEPTH];
  assign ready_seen = out_ready_i ? ready_seen_q + 1 : ready_seen_q;
  assign stall_seen = (out_valid_o && !out_ready_i && stall_run_q >= stall_max_q) ?
      stall_run_q + 1 : stall_max_q;

  // The longest run grows by one at most a cycle, so each allowance grows by its factor.
  assign wait_allowance = wait_allowance_q + ((stall_seen != stall_max_q) ? DUE_WAIT_STALLS : 0);
  assign latency_allowance = latency_allowance_q +
      ((stall_seen != stall_max_q) ? DUE_LATENCY_STALLS : 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q           <= 0;
      departed_q          <= 0;
      cycle_q             <= 0;
      row_pixels_q        <= 0;
      stall_run_q         <= 0;
      stall_max_q         <= 0;
      wait_run_q          <= 0;
      wait_allowance_q    <= 0;
      latency_allowance_q <= 0;
      ready_seen_q        <= 0;
      leave_ready_q       <= 0;
    end else begin
      cycle_q             <= cycle_q + 1;
      ready_seen_q        <= ready_seen;
      stall_run_q         <= (out_valid_o && !out_ready_i) ? stall_run_q + 1 : 0;
      stall_max_q         <= stall_seen;
      wait_run_q          <= (in_valid_i && !in_ready_o) ? wait_run_q + 1 : 0;
      wait_allowance_q    <= wait_allowance;
      latency_allowance_q <= latency_allowance;

      if (handshake) begin
        arrived_q <= arrived_q + 1;
        arrival_q[arrived_q%ARRIVAL_DEPTH] <= in_data_i;
        arrival_due_q[arrived_q%ARRIVAL_DEPTH] <= !in_correct || in_data_i.tag.view_last;
        arrival_cycle_q[arrived_q%ARRIVAL_DEPTH] <= cycle_q;
        arrival_ready_q[arrived_q%ARRIVAL_DEPTH] <= ready_seen;
        arrival_held_q[arrived_q%ARRIVAL_DEPTH] <= in_correct;
        if (in_data_i.tag.row_end && row_pixels == 0) begin
          row_pixels_q <= int'(in_data_i.tag.index) + 1;
        end else if (in_data_i.tag.view_first) begin
          row_pixels_q <= 0;
        end

        // pixels made due by this one, all of its own view
        for (int unsigned n = departed_q; n < arrived_q; n++) begin
          if (!arrival_due_q[n%ARRIVAL_DEPTH] && (in_data_i.tag.view_last || (row_pixels != 0 &&
              int'(in_data_i.tag.index) - int'(arrival_q[n%ARRIVAL_DEPTH].tag.index) ==
              row_pixels + 1))) begin
            arrival_due_q[n%ARRIVAL_DEPTH]   <= 1'b1;
            arrival_cycle_q[n%ARRIVAL_DEPTH] <= cycle_q;
            arrival_ready_q[n%ARRIVAL_DEPTH] <= ready_seen;
          end
        end
      end

      if (out_take) begin
        departed_q    <= departed_q + 1;
        leave_ready_q <= ready_seen;
      end
    end
  end

  arrivals_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake |-> arrived_q - departed_q < ARRIVAL_DEPTH)
  else $error("more pixels inside the unit than the order check tracks");

  pixels_inside_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arrived_q - departed_q <= (ROW_MAX << 1) + ROW_MAX + 6)
  else $error("%0d pixels inside the unit", arrived_q - departed_q);

  output_had_arrival :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take |-> departed_q != arrived_q)
  else $error("a pixel left that never entered");

  output_is_arrival :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take |-> out_data_o.tag.index == departing.tag.index &&
      out_data_o.tag.row_end == departing.tag.row_end &&
      out_data_o.tag.view_first == departing.tag.view_first &&
      out_data_o.tag.view_last == departing.tag.view_last &&
      out_data_o.tag.epoch == departing.tag.epoch &&
      out_data_o.tag.wide == departing.tag.wide && out_data_o.tag.flags == departing.tag.flags &&
      out_data_o.starved == departing.starved &&
      out_data_o.air_reference == departing.air_reference &&
      out_data_o.drift_clear == departing.drift_clear)
  else
    $error("output %0d is not input %0d (pixel %0d)", departed_q, departed_q, departing.tag.index);

  input_wait_bounded_stalls :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |-> wait_run_q < DUE_WAIT_BASE + wait_allowance)
  else $error("input held for %0d cycles with output stalls of %0d", wait_run_q + 1, stall_seen);

  latency_after_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && arrival_due_q[departed_q%ARRIVAL_DEPTH] |->
      cycle_q - arrival_cycle_q[departed_q%ARRIVAL_DEPTH] <=
      DUE_LATENCY_BASE + latency_allowance)
  else
    $error(
        "pixel %0d left %0d cycles after it was due",
        departing.tag.index,
        cycle_q - arrival_cycle_q[departed_q%ARRIVAL_DEPTH]
    );

  // RELEASE DEADLINE
  // Counted in cycles with the output ready, a held pixel leaves within RELEASE_DELAY of the
  // handshake that made it due, or within RELEASE_GAP of the pixel before it if that is later.
  localparam int unsigned RELEASE_DELAY = 9;
  localparam int unsigned RELEASE_GAP = 6;

  release_deadline :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_take && arrival_held_q[departed_q%ARRIVAL_DEPTH] &&
      arrival_due_q[departed_q%ARRIVAL_DEPTH] |->
      ready_seen - arrival_ready_q[departed_q%ARRIVAL_DEPTH] <= RELEASE_DELAY ||
      (departed_q != 0 && ready_seen - leave_ready_q <= RELEASE_GAP))
  else
    $error(
        "pixel %0d left %0d ready cycles after it was due and %0d after the pixel before",
        $sampled(departing.tag.index),
        $sampled(ready_seen - arrival_ready_q[departed_q%ARRIVAL_DEPTH]),
        $sampled(ready_seen - leave_ready_q)
    );

  // PASS DELAY
  // A pixel without charge sharing that enters the empty unit leaves after exactly PASS_DELAY
  // cycles with the output ready. The specification's 3 cycles are counted at the log unit,
  // one register behind this output.
  localparam int unsigned PASS_DELAY = 2;

  pass_delay_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake && !in_correct && arrived_q == departed_q ##1 out_ready_i [* PASS_DELAY] |->
      out_take && departed_q == $past(
      arrived_q, PASS_DELAY
  ))
  else $error("pixel without charge sharing left the empty unit late or early");

`endif

endmodule
