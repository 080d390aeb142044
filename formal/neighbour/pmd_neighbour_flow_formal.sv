// Formal harness: order, exactly-once delivery, progress and line-buffer reads of the neighbour unit.
module pmd_neighbour_flow_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG            = PMD_CFG_DEFAULT,
    parameter int unsigned STALL_MAX      = 3,
    parameter int unsigned WAIT_BASE      = (CFG.ROW_MAX << 2) + 12,
    parameter int unsigned WAIT_STALLS    = (CFG.ROW_MAX << 1) + 4,
    parameter int unsigned LATENCY_BASE   = (CFG.ROW_MAX << 3) + 16,
    parameter int unsigned LATENCY_STALLS = CFG.ROW_MAX << 2,
    parameter bit          CHECK_ORDER    = 1'b1,
    parameter bit          CHECK_PROGRESS = 1'b1,
    parameter bit          CHECK_READS    = 1'b1,
    parameter bit          CHECK_RELEASE  = 1'b0,
    parameter bit          CHECK_OUTPUT   = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                                     in_valid_i,
    input logic                                     in_view_last_i,
    input logic                                     in_row_end_i,     // rows of a wide view
    input logic [column_width(CFG):0]               in_row_pixels_i,  // sampled at view_first
    input logic                                     in_epoch_i,
    input logic                                     in_wide_i,
    input logic [FLUX_W-1:0]                        in_flux_i,
    input logic [FLAG_W-1:0]                        in_flags_i,
    input logic [CFG.BINS-1:0]                      in_starved_i,
    input logic [CFG.BINS-1:0][CORR_W-1:0]          in_count_i,
    input logic                                     out_ready_i,
    input pmd_params_t [1:0]                        params_i,
    input pmd_select_t [1:0]                        select_i,
    input logic                                     table_write_valid_i,
    input logic [$bits(pmd_table_e)+1+table_addr_width(CFG)+table_data_width(CFG)-1:0] table_write_i,
    input logic                                     watch_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned ROW_MAX = CFG.ROW_MAX;
  localparam int unsigned COLUMN_W = column_width(CFG);
  localparam int unsigned WIDTH_W = COLUMN_W + 1;
  localparam int unsigned ORDER_W = 5;  // pixels in flight stay far below 2^ORDER_W
  localparam int unsigned AGE_W = 8;
  localparam int unsigned RUN_W = 4;
  localparam int unsigned IN_FLIGHT_MAX = 3 * ROW_MAX + 6;

  // INPUT STREAM
  corr_pixel_t in_pixel;
  logic        in_ready;
  logic        out_valid;

  `include "pmd_pixel_env.svh"

  logic [FLUX_W-1:0]   flux_q;
  logic [1:0]          row_q;  // row of the next pixel, saturating at 2
  logic [1:0]          row;
  logic                correct_q;  // charge sharing in effect for the view of the latest pixel
  logic                correct;
  logic [COLUMN_W-1:0] last_column_q;  // column and row of the latest pixel taken
  logic [1:0]          last_row_q;
  tag_t                last_tag_q;

  assign row     = view_first ? 2'd0 : row_q;
  assign correct = view_first ?
      params_i[in_epoch_i].modes[MODE_CHARGE_SHARING] && !in_wide_i : correct_q;

  always_comb begin
    in_pixel            = '0;
    in_pixel.tag        = in_tag;
    in_pixel.flux       = view_first ? in_flux_i : flux_q;
    in_pixel.row_pixels = row_pixels;
    in_pixel.starved    = in_starved_i;
    in_pixel.count      = in_count_i;
  end

  // DESIGN UNDER PROOF
  table_write_t  table_write;
  window_pixel_t out_pixel;

  assign table_write = table_write_i;

  pmd_neighbour #(
      .CFG           (CFG),
      .corr_pixel_t  (corr_pixel_t),
      .window_pixel_t(window_pixel_t),
      .table_write_t (table_write_t)
  ) u_neighbour (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_valid_i         (in_valid_i),
      .in_ready_o         (in_ready),
      .in_data_i          (in_pixel),
      .out_valid_o        (out_valid),
      .out_ready_i        (out_ready_i),
      .out_data_o         (out_pixel),
      .params_i           (params_i),
      .select_i           (select_i),
      .table_write_valid_i(table_write_valid_i),
      .table_write_i      (table_write)
  );

  // COUNTS
  logic [ORDER_W-1:0] in_order_q;  // pixels taken, modulo 2^ORDER_W
  logic [ORDER_W-1:0] out_order_q;
  logic [ORDER_W-1:0] in_flight;
  logic [AGE_W-1:0]   wait_run_q;

  assign in_flight = in_order_q - out_order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flux_q        <= '0;
      row_q         <= '0;
      correct_q     <= 1'b0;
      last_column_q <= '0;
      last_row_q    <= '0;
      last_tag_q    <= '0;
      in_order_q    <= '0;
      out_order_q   <= '0;
      wait_run_q    <= '0;
    end else begin
      if (in_taken) begin
        in_order_q    <= in_order_q + 1'b1;
        row_q         <= in_view_last_i ? 2'd0 : !row_end ? row : (row == 2'd0) ? 2'd1 : 2'd2;
        correct_q     <= correct;
        last_column_q <= column;
        last_row_q    <= row;
        last_tag_q    <= in_pixel.tag;
        if (view_first) begin
          flux_q <= in_flux_i;
        end
      end
      if (out_taken) begin
        out_order_q <= out_order_q + 1'b1;
      end
      wait_run_q <= in_waiting ? wait_run_q + 1'b1 : '0;
    end
  end

  // EPOCH MODES
  // The mode of an epoch holds while a view of that epoch is open at the input and while a pixel
  // of that epoch is inside. A pixel counts as inside until the output has taken as many pixels
  // as had entered up to it.
  logic [1:0]               epoch_open_q;
  logic [1:0]               epoch_inside_q;
  logic [1:0][ORDER_W-1:0]  epoch_last_q;  // order of the epoch's latest pixel
  logic [1:0][MODE_W-1:0]   modes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_open_q   <= '0;
      epoch_inside_q <= '0;
      epoch_last_q   <= '0;
      modes_q        <= '0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        modes_q[e] <= params_i[e].modes;
        if (in_taken && in_pixel.tag.epoch == 1'(e) && !in_view_last_i) begin
          epoch_open_q[e] <= 1'b1;
        end else if (in_taken && in_pixel.tag.epoch == 1'(e)) begin
          epoch_open_q[e] <= 1'b0;
        end
        if (in_taken && in_pixel.tag.epoch == 1'(e)) begin
          epoch_inside_q[e] <= 1'b1;
          epoch_last_q[e]   <= in_order_q;
        end else if (out_taken && out_order_q == epoch_last_q[e]) begin
          epoch_inside_q[e] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (started_q) begin
      for (int unsigned e = 0; e < 2; e++) begin
        if (epoch_open_q[e] || epoch_inside_q[e]) begin
          assume (params_i[e].modes == modes_q[e]);
        end
      end
    end
  end

  // WATCHED PIXEL
  // A pixel with charge sharing is due when the pixel ROW_PIXELS + 1 places after it or the
  // last pixel of its view has entered, and any other pixel when it has entered itself.
  logic               watching_q;
  logic               due_q;
  logic [ORDER_W-1:0] watched_order_q;
  logic [WIDTH_W:0]   due_count_q;  // pixels of the view still to enter before it is due
  logic [AGE_W-1:0]   age_q;
  corr_pixel_t        watched_q;
  logic               watched_correct_q;
  logic [WIDTH_W-1:0] watched_row_pixels_q;
  logic               watched_view_done_q;  // the last pixel of its view has entered
  logic               watch_start;
  logic               watched_out;
  logic               watched_correct;
  logic               due_now;

  assign watch_start = !watching_q && in_taken && watch_i;
  assign watched_out = watching_q && out_taken && out_order_q == watched_order_q;
  assign watched_correct = params_i[in_pixel.tag.epoch].modes[MODE_CHARGE_SHARING] &&
      !in_pixel.tag.wide;
  assign due_now = watching_q && !due_q && in_taken &&
      (in_pixel.tag.view_last || due_count_q == (WIDTH_W + 1)'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q           <= 1'b0;
      due_q                <= 1'b0;
      watched_order_q      <= '0;
      due_count_q          <= '0;
      age_q                <= '0;
      watched_q            <= '0;
      watched_correct_q    <= 1'b0;
      watched_row_pixels_q <= '0;
      watched_view_done_q  <= 1'b0;
    end else begin
      if (watch_start) begin
        watching_q           <= 1'b1;
        due_q                <= !watched_correct || in_pixel.tag.view_last;
        watched_order_q      <= in_order_q;
        due_count_q          <= (WIDTH_W + 1)'(row_pixels) + 1'b1;
        age_q                <= '0;
        watched_q            <= in_pixel;
        watched_correct_q    <= watched_correct;
        watched_row_pixels_q <= row_pixels;
        watched_view_done_q  <= in_pixel.tag.view_last;
      end else if (watching_q) begin
        if (in_taken && in_pixel.tag.view_last) begin
          watched_view_done_q <= 1'b1;
        end
        if (due_q) begin
          age_q <= age_q + 1'b1;
        end
        if (due_now) begin
          due_q <= 1'b1;
        end else if (in_taken && !due_q) begin
          due_count_q <= due_count_q - 1'b1;
        end
        if (watched_out) begin
          watching_q <= 1'b0;
        end
      end
    end
  end

  // LINE-BUFFER ENTRIES
  // Each entry keeps the age of the view that last wrote it: 0 for the view of the latest input
  // step, 1 for the view before it and 2 for older or none. Only input steps write, and they
  // belong to the latest view.
  localparam logic [1:0] AGE_OLD = 2'd2;

  logic [1:0][ROW_MAX-1:0][1:0] line_age_q;
  logic [ROW_MAX-1:0][1:0]      payload_age_q;
  logic [1:0]                   flush_age_q;
  logic                         new_view;
  logic [1:0]                   read_age;
  logic [COLUMN_W-1:0]          read_address;
  logic [COLUMN_W-1:0]          write_address;

  assign new_view = u_neighbour.input_issue && u_neighbour.look_q.tag.view_first;
  assign read_age = u_neighbour.flush_issue ? flush_age_q : 2'd0;
  assign read_address = u_neighbour.issue_step.address;
  assign write_address = u_neighbour.step_q.address;

  function automatic logic [1:0] older(logic [1:0] age);
    return (age == AGE_OLD) ? AGE_OLD : age + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_age_q    <= {2 * ROW_MAX{AGE_OLD}};
      payload_age_q <= {ROW_MAX{AGE_OLD}};
      flush_age_q   <= AGE_OLD;
    end else begin
      for (int unsigned c = 0; c < ROW_MAX; c++) begin
        if (new_view) begin
          line_age_q[0][c] <= older(line_age_q[0][c]);
          line_age_q[1][c] <= older(line_age_q[1][c]);
          payload_age_q[c] <= older(payload_age_q[c]);
        end
        for (int unsigned b = 0; b < 2; b++) begin
          if (u_neighbour.line_write[b] && write_address == COLUMN_W'(c)) begin
            line_age_q[b][c] <= 2'd0;
          end
        end
        if (u_neighbour.payload_write && write_address == COLUMN_W'(c)) begin
          payload_age_q[c] <= 2'd0;
        end
      end
      if (u_neighbour.input_issue && u_neighbour.look_flush) begin
        flush_age_q <= 2'd0;
      end else if (new_view) begin
        flush_age_q <= older(flush_age_q);
      end
    end
  end

  // SEQUENCER STATE
  // Names for the registers of the unit that the invariants below tie to the harness.
  localparam int unsigned POSITION_W = COLUMN_W + 1;

  typedef struct packed {
    logic              slot;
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
  } entry_t;

  logic                  look_valid;
  logic                  write_cycle;
  logic                  step_write;
  logic                  step_emit;
  logic [COLUMN_W-1:0]   step_address;
  logic [COLUMN_W-1:0]   in_column;
  logic [1:0]            in_row;
  logic                  in_parity;
  logic [COLUMN_W-1:0]   in_row_last;
  logic [COLUMN_W-1:0]   in_base;
  logic                  flush_pending;
  logic                  flush_last;
  logic                  flush_tail;
  logic [POSITION_W-1:0] flush_position;
  logic [COLUMN_W-1:0]   flush_column;
  logic [COLUMN_W-1:0]   flush_row_last;
  logic [1:0]            flush_row;
  logic                  flush_parity;
  logic [COLUMN_W-1:0]   flush_base;
  logic [ORDER_W-1:0]    held;
  logic [ORDER_W-1:0]    flying;
  logic                  result_valid;
  logic                  emit_landing;

  assign look_valid     = u_neighbour.look_valid_q;
  assign write_cycle    = u_neighbour.write_cycle_q;
  assign step_write     = u_neighbour.step_q.write;
  assign step_emit      = u_neighbour.step_q.emit;
  assign step_address   = u_neighbour.step_q.address;
  assign in_column      = u_neighbour.in_column_q;
  assign in_row         = u_neighbour.in_row_q;
  assign in_parity      = u_neighbour.in_parity_q;
  assign in_row_last    = u_neighbour.in_row_last_q;
  assign in_base        = u_neighbour.in_base_q;
  assign flush_pending  = u_neighbour.flush_pending_q;
  assign flush_last     = u_neighbour.flush_last_q;
  assign flush_tail     = u_neighbour.flush_part_q == 1'b0;
  assign flush_position = u_neighbour.flush_position_q;
  assign flush_column   = u_neighbour.flush_column_q;
  assign flush_row_last = u_neighbour.flush_row_last_q;
  assign flush_row      = u_neighbour.flush_row_q;
  assign flush_parity   = u_neighbour.flush_parity_q;
  assign flush_base     = u_neighbour.flush_base_q;
  assign held           = ORDER_W'(u_neighbour.held_q);
  assign flying         = ORDER_W'(u_neighbour.emits_flying_q);
  assign result_valid   = u_neighbour.result_valid_q;
  assign emit_landing   = u_neighbour.window_emit_q;

  // ISSUED VIEW
  // Every pixel taken but the one in the lookahead register has had its step, so the input
  // position of the sequencer is that of the lookahead pixel, or of the next pixel to be taken.
  logic                issue_open;  // view of the latest input step open, with charge sharing
  logic [COLUMN_W-1:0] issue_column;
  logic [1:0]          issue_row;

  assign issue_open   = correct_q &&
      (look_valid ? !u_neighbour.look_q.tag.view_first : index_q != '0);
  assign issue_column = look_valid ? last_column_q : column_q;
  assign issue_row    = look_valid ? last_row_q : row_q;

  // STEPS STILL OWED
  // Pixels past their input step and before the step that emits them, by flush and input view.
  logic [ORDER_W-1:0] flush_left;
  logic [ORDER_W-1:0] input_left;
  logic [ORDER_W-1:0] middle_left;  // unemitted pixels of the row above the input row

  always_comb begin
    flush_left = '0;
    if (flush_pending) begin
      if (!flush_last) begin
        flush_left = ORDER_W'(1);
      end else if (flush_tail) begin
        flush_left = ORDER_W'(flush_row_last) + ORDER_W'(flush_column) + ORDER_W'(3) -
            ORDER_W'(flush_position);
      end else begin
        flush_left = ORDER_W'(flush_column) + ORDER_W'(2) -
            ((flush_position == '0) ? ORDER_W'(1) : ORDER_W'(flush_position));
      end
    end
    middle_left = '0;
    if (in_row != 2'd0) begin
      middle_left = (in_column == '0) ? ORDER_W'(in_row_last) + ORDER_W'(1) :
          ORDER_W'(in_row_last) + ORDER_W'(2) - ORDER_W'(in_column);
    end
    input_left = '0;
    if (issue_open) begin
      input_left = middle_left + ORDER_W'(in_column);
    end
  end

  // LIVE ENTRIES
  // An entry is live while a step that has not yet issued will read it. Entries live for the
  // input view hold its own pixels, and entries live for the flush hold the flushed view's.
  logic [1:0][ROW_MAX-1:0] input_live;
  logic [1:0][ROW_MAX-1:0] flush_live;
  logic [ROW_MAX-1:0]      input_payload_live;
  logic [ROW_MAX-1:0]      flush_payload_live;
  logic [1:0][ROW_MAX-1:0] write_pending;
  logic [ROW_MAX-1:0]      payload_pending;

  always_comb begin
    logic [COLUMN_W-1:0]   input_offset;
    logic [COLUMN_W-1:0]   flush_offset;
    logic [POSITION_W-1:0] flush_place;
    for (int unsigned a = 0; a < ROW_MAX; a++) begin
      input_offset = COLUMN_W'(a) - in_base;
      flush_offset = COLUMN_W'(a) - flush_base;
      flush_place  = POSITION_W'(flush_offset);
      payload_pending[a] = write_cycle && step_write && step_address == COLUMN_W'(a);
      input_payload_live[a] = issue_open &&
          ((in_row == 2'd0) ? input_offset < in_column : input_offset <= in_row_last);
      flush_payload_live[a] = flush_pending && flush_last && (flush_tail ?
          (flush_offset <= flush_column ||
           (flush_position <= flush_place && flush_offset <= flush_row_last)) :
          (flush_position <= flush_place && flush_offset <= flush_column));
      for (int unsigned b = 0; b < 2; b++) begin
        write_pending[b][a] = payload_pending[a] && u_neighbour.step_q.write_buffer == 1'(b);
        input_live[b][a] = 1'b0;
        if (issue_open) begin
          if (in_row == 2'd0) begin
            input_live[b][a] = in_parity == 1'(b) && input_offset < in_column;
          end else if (in_row == 2'd1) begin
            input_live[b][a] = (in_parity == 1'(b)) ? input_offset < in_column :
                input_offset <= in_row_last;
          end else begin
            input_live[b][a] = input_offset <= in_row_last;
          end
        end
        flush_live[b][a] = 1'b0;
        if (flush_pending && flush_last) begin
          if (flush_tail) begin
            flush_live[b][a] = (flush_parity != 1'(b)) ? flush_offset <= flush_row_last :
                (flush_offset <= flush_column || (flush_row == 2'd2 &&
                 flush_position <= flush_place && flush_offset <= flush_row_last));
          end else begin
            flush_live[b][a] = (flush_parity == 1'(b)) ?
                (flush_position <= flush_place && flush_offset <= flush_column) :
                (flush_row != 2'd0 && flush_position <= flush_place &&
                 flush_offset <= flush_row_last &&
                 flush_place <= POSITION_W'(flush_column) + 1'b1);
          end
        end
      end
    end
  end

  // LAST STEP
  // What the harness saw of the step now in its write cycle.
  logic step_input_q;
  logic step_row_end_q;  // a row end that is not the view's last pixel
  logic step_view_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_input_q     <= 1'b0;
      step_row_end_q   <= 1'b0;
      step_view_last_q <= 1'b0;
    end else if (u_neighbour.step_issue) begin
      step_input_q     <= u_neighbour.input_issue;
      step_row_end_q   <= u_neighbour.look_q.tag.row_end && !u_neighbour.look_q.tag.view_last;
      step_view_last_q <= u_neighbour.look_q.tag.view_last;
    end
  end

  // WATCHED PIXEL PLACE
  typedef enum logic [2:0] {
    PLACE_LOOK   = 3'd0,  // lookahead register
    PLACE_STEP   = 3'd1,  // step register, written to the payload buffer this cycle
    PLACE_BUFFER = 3'd2,
    PLACE_READ   = 3'd3,  // payload read data
    PLACE_RIGHT  = 3'd4,
    PLACE_CENTRE = 3'd5,  // emitted this cycle
    PLACE_RESULT = 3'd6,
    PLACE_OUT    = 3'd7
  } place_e;

  place_e              place_q;
  logic [COLUMN_W-1:0] watched_column_q;
  logic [COLUMN_W-1:0] watched_address_q;
  logic [1:0]          watched_rows_q;  // row ends of its view stepped after it, saturating at 2
  logic                watched_ended_q;  // its view's last pixel has had its step
  logic [ORDER_W-1:0]  rank;
  logic [COLUMN_W-1:0] watched_base;
  logic [ORDER_W-1:0]  ahead;  // unemitted pixels ahead of it
  logic                next_step_emits;  // the next step emits the pixel on the right
  entry_t              watched_entry;

  assign rank         = watched_order_q - out_order_q;
  assign watched_base = watched_ended_q ? flush_base : in_base;

  always_comb begin
    watched_entry             = '0;
    watched_entry.starved     = watched_q.starved;
    watched_entry.index       = watched_q.tag.index;
    watched_entry.row_end     = watched_q.tag.row_end;
    watched_entry.view_first  = watched_q.tag.view_first;
    watched_entry.view_last   = watched_q.tag.view_last;
    watched_entry.epoch       = watched_q.tag.epoch;
    watched_entry.air_reference   = watched_q.air_reference;
    watched_entry.drift_clear = watched_q.drift_clear;
    watched_entry.flags       = watched_q.tag.flags;
  end

  function automatic logic same_entry(entry_t entry, entry_t watched);
    return entry.starved == watched.starved && entry.index == watched.index &&
        entry.row_end == watched.row_end && entry.view_first == watched.view_first &&
        entry.view_last == watched.view_last && entry.epoch == watched.epoch &&
        entry.air_reference == watched.air_reference && entry.drift_clear == watched.drift_clear &&
        entry.flags == watched.flags;
  endfunction

  function automatic logic same_pixel(window_pixel_t pixel, corr_pixel_t watched);
    return pixel.tag.index == watched.tag.index && pixel.tag.row_end == watched.tag.row_end &&
        pixel.tag.view_first == watched.tag.view_first &&
        pixel.tag.view_last == watched.tag.view_last && pixel.tag.epoch == watched.tag.epoch &&
        pixel.tag.flags == watched.tag.flags && pixel.starved == watched.starved &&
        pixel.row_pixels == watched.row_pixels && pixel.air_reference == watched.air_reference &&
        pixel.drift_clear == watched.drift_clear;
  endfunction

  always_comb begin
    ahead = '0;
    if (!watched_ended_q) begin
      ahead = (watched_rows_q == 2'd0) ?
          flush_left + middle_left + ORDER_W'(watched_column_q) :
          flush_left + ORDER_W'(watched_column_q) -
          ((in_column == '0) ? ORDER_W'(0) : ORDER_W'(in_column) - ORDER_W'(1));
    end else if (watched_rows_q == 2'd0) begin
      ahead = flush_tail ?
          ORDER_W'(flush_row_last) + ORDER_W'(2) - ORDER_W'(flush_position) +
          ORDER_W'(watched_column_q) :
          ORDER_W'(watched_column_q) - ORDER_W'(flush_position) +
          ORDER_W'(flush_position != '0);
    end else begin
      ahead = ORDER_W'(watched_column_q) + ORDER_W'(1) - ORDER_W'(flush_position);
    end
    next_step_emits = flush_pending ?
        (flush_position == POSITION_W'(watched_column_q) + 1'b1 &&
         (watched_ended_q || !flush_last)) :
        (!watched_ended_q && issue_open && in_row != 2'd0 &&
         POSITION_W'(in_column) == POSITION_W'(watched_column_q) + 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_q           <= PLACE_LOOK;
      watched_column_q  <= '0;
      watched_address_q <= '0;
      watched_rows_q    <= '0;
      watched_ended_q   <= 1'b0;
    end else if (watch_start) begin
      place_q          <= PLACE_LOOK;
      watched_column_q <= column;
      watched_rows_q   <= '0;
      watched_ended_q  <= 1'b0;
    end else if (watching_q) begin
      case (place_q)
        PLACE_LOOK: begin
          if (u_neighbour.bypass_move) begin
            place_q <= PLACE_OUT;
          end else if (u_neighbour.input_issue) begin
            place_q           <= PLACE_STEP;
            watched_address_q <= u_neighbour.look_address;
          end
        end
        PLACE_STEP: place_q <= PLACE_BUFFER;
        PLACE_BUFFER: begin
          if (u_neighbour.payload_read &&
              u_neighbour.issue_step.address == watched_address_q) begin
            place_q <= PLACE_READ;
          end
        end
        PLACE_READ: place_q <= PLACE_RIGHT;
        PLACE_RIGHT: begin
          if (u_neighbour.window_shift) begin
            place_q <= PLACE_CENTRE;
          end
        end
        PLACE_CENTRE: place_q <= u_neighbour.result_land ? PLACE_OUT : PLACE_RESULT;
        PLACE_RESULT: begin
          if (u_neighbour.result_move) begin
            place_q <= PLACE_OUT;
          end
        end
        default: ;
      endcase
      if (u_neighbour.input_issue && !watched_ended_q && (place_q == PLACE_LOOK ||
          place_q == PLACE_STEP || place_q == PLACE_BUFFER || place_q == PLACE_READ ||
          place_q == PLACE_RIGHT)) begin
        if (u_neighbour.look_q.tag.view_last) begin
          watched_ended_q <= 1'b1;
        end else if (u_neighbour.look_q.tag.row_end && watched_rows_q != 2'd2) begin
          watched_rows_q <= watched_rows_q + 1'b1;
        end
      end
    end
  end

  // WATCHED SLOT
  // View register slot named by the payload entry of the watched pixel.
  logic watched_slot;

  always_comb begin
    case (place_q)
      PLACE_STEP: watched_slot = u_neighbour.step_payload_q.slot;
      PLACE_BUFFER:
      watched_slot = entry_t'(u_neighbour.u_payload_ram.g_array.mem[watched_address_q]).slot;
      PLACE_READ: watched_slot = u_neighbour.payload_rdata.slot;
      PLACE_RIGHT: watched_slot = u_neighbour.right_payload_q.slot;
      PLACE_CENTRE: watched_slot = u_neighbour.centre_payload_q.slot;
      default: watched_slot = 1'b0;
    endcase
  end

  // INDUCTION INVARIANTS
  // These tie the registers of the unit to the harness, so that the induction step starts only
  // from states that the reset can reach. Each is proved with the properties.
  always_comb begin
    if (rst_ni && started_q) begin
      // harness stream
      assert (row_q != 2'd3 && last_row_q != 2'd3);
      if (index_q != '0 && !wide_q) begin
        assert (row_pixels_q != '0 && 32'(row_pixels_q) <= ROW_MAX);
        assert (WIDTH_W'(column_q) < row_pixels_q);
      end
      if (index_q == '0) begin
        assert (column_q == '0 && row_q == '0);
      end else if (!wide_q) begin
        case (row_q)
          2'd0: assert ((PIX_W + 1)'(index_q) == (PIX_W + 1)'(column_q));
          2'd1:
          assert ((PIX_W + 1)'(index_q) ==
                  (PIX_W + 1)'(row_pixels_q) + (PIX_W + 1)'(column_q));
          default:
          assert ((PIX_W + 2)'(index_q) >= (PIX_W + 2)'(row_pixels_q) + (PIX_W + 2)'(row_pixels_q) +
                  (PIX_W + 2)'(column_q));
        endcase
      end
      for (int unsigned e = 0; e < 2; e++) begin
        assert (epoch_open_q[e] == (index_q != '0 && epoch_q == 1'(e)));
        if (epoch_inside_q[e]) begin
          assert (epoch_last_q[e] - out_order_q < in_flight);
        end
      end
      if (index_q != '0) begin
        assert (correct_q == (modes_q[epoch_q][MODE_CHARGE_SHARING] && !wide_q));
      end

      // lookahead register
      if (look_valid) begin
        assert (!CHECK_ORDER || u_neighbour.look_q.row_pixels == row_pixels_q);
        assert (in_flight != '0);
        assert (u_neighbour.look_q.tag == last_tag_q);
        assert (last_tag_q.epoch == epoch_q && last_tag_q.wide == wide_q);
        assert (epoch_inside_q[epoch_q] && epoch_last_q[epoch_q] == in_order_q - 1'b1);
        assert (correct_q == (modes_q[epoch_q][MODE_CHARGE_SHARING] && !wide_q));
        assert (last_tag_q.view_first == (last_column_q == '0 && last_row_q == '0) || wide_q);
        assert (last_tag_q.view_last == (index_q == '0));
        if (!wide_q) begin
          assert (WIDTH_W'(last_column_q) < row_pixels_q);
          case (last_row_q)
            2'd0: assert ((PIX_W + 1)'(last_tag_q.index) == (PIX_W + 1)'(last_column_q));
            2'd1:
            assert ((PIX_W + 1)'(last_tag_q.index) ==
                    (PIX_W + 1)'(row_pixels_q) + (PIX_W + 1)'(last_column_q));
            default:
            assert ((PIX_W + 2)'(last_tag_q.index) >= (PIX_W + 2)'(row_pixels_q) +
                    (PIX_W + 2)'(row_pixels_q) + (PIX_W + 2)'(last_column_q));
          endcase
          assert (last_tag_q.row_end ==
                  (last_tag_q.view_last || WIDTH_W'(last_column_q) == row_pixels_q - 1'b1));
        end
        if (!last_tag_q.view_last) begin
          assert (index_q == last_tag_q.index + 1'b1);
          assert (column_q == (last_tag_q.row_end ? '0 : last_column_q + 1'b1));
          assert (row_q == (!last_tag_q.row_end ? last_row_q : (last_row_q == 2'd0) ? 2'd1 : 2'd2));
        end
      end

      // pipeline and counts
      assert (!(write_cycle && emit_landing));
      assert (flying == ORDER_W'(write_cycle && step_emit) + ORDER_W'(emit_landing));
      if (write_cycle && step_emit) begin
        assert (u_neighbour.step_q.window);
      end
      assert (ORDER_W'(flying) + ORDER_W'(result_valid) + ORDER_W'(out_valid) <= ORDER_W'(2));
      if (result_valid) begin
        assert (out_valid);
      end
      assert (in_flight == ORDER_W'(out_valid) + held + ORDER_W'(look_valid));
      assert (held == ORDER_W'(result_valid) + flying + flush_left + input_left);

      // input position
      if (issue_open) begin
        assert (in_column == issue_column && in_row == issue_row);
        if (in_row != 2'd0) begin
          assert (WIDTH_W'(in_row_last) == row_pixels_q - 1'b1);
        end
      end

      // flush state
      if (flush_pending) begin
        assert (flush_column <= flush_row_last);
        if (!flush_last) begin
          assert (flush_tail && flush_position == POSITION_W'(flush_row_last) + 1'b1);
          assert (flush_column == flush_row_last && flush_row != 2'd0);
          assert (issue_open && in_row == 2'd2 && in_column == '0);
          assert (flush_parity == !in_parity && flush_base == in_base);
          assert (flush_row_last == in_row_last);
        end else begin
          assert (in_base == flush_base + flush_column + 1'b1);
          assert (in_parity == (flush_parity ^ (issue_open && in_row != 2'd0)));
          if (issue_open) begin
            assert (in_row == 2'd0 || (in_row == 2'd1 && in_column == '0));
          end
          if (flush_tail) begin
            assert (flush_row != 2'd0);
            assert (flush_position > POSITION_W'(flush_column));
            assert (flush_position <= POSITION_W'(flush_row_last) + 1'b1);
          end else begin
            assert (flush_position <= POSITION_W'(flush_column) + 1'b1);
            if (flush_row == 2'd0) begin
              assert (flush_row_last == flush_column);
            end
          end
        end
      end

      // step in its write cycle
      if (write_cycle) begin
        assert (step_write == step_input_q);
        if (step_write) begin
          if (step_view_last_q) begin
            assert (step_address == in_base - 1'b1 && u_neighbour.step_q.write_buffer == in_parity);
            assert (flush_pending && flush_last && !issue_open);
            assert (flush_tail ? flush_position == POSITION_W'(flush_column) + 1'b1 :
                    flush_position == '0);
          end else if (step_row_end_q) begin
            assert (issue_open && in_column == '0 && in_row != 2'd0);
            assert (step_address == in_base + in_row_last);
            assert (u_neighbour.step_q.write_buffer == !in_parity);
          end else begin
            assert (issue_open && in_column != '0);
            assert (step_address == in_base + in_column - 1'b1);
            assert (u_neighbour.step_q.write_buffer == in_parity);
          end
        end
      end

      // entries written by the view that will read them
      for (int unsigned a = 0; a < ROW_MAX; a++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          if (input_live[b][a]) begin
            assert (line_age_q[b][a] == 2'd0 || write_pending[b][a]);
          end
          if (flush_live[b][a]) begin
            assert (line_age_q[b][a] == flush_age_q ||
                    (write_pending[b][a] && flush_age_q == 2'd0));
          end
        end
        if (input_payload_live[a]) begin
          assert (payload_age_q[a] == 2'd0 || payload_pending[a]);
        end
        if (flush_payload_live[a]) begin
          assert (payload_age_q[a] == flush_age_q || (payload_pending[a] && flush_age_q == 2'd0));
        end
      end
      if (flush_pending && flush_last) begin
        assert (flush_age_q == (issue_open ? 2'd1 : 2'd0));
      end

      // row length of the view in its slot
      if (CHECK_ORDER && issue_open) begin
        assert (u_neighbour.view_row_pixels_q[u_neighbour.in_slot_q] == row_pixels_q);
      end

      // watched pixel
      if (watching_q) begin
        assert (!CHECK_ORDER || watched_q.row_pixels == watched_row_pixels_q);
        if (CHECK_ORDER && place_q == PLACE_LOOK) begin
          assert (watched_q.row_pixels == row_pixels_q);
        end
        if (CHECK_ORDER && place_q != PLACE_LOOK && place_q != PLACE_RESULT &&
            place_q != PLACE_OUT) begin
          assert (u_neighbour.view_row_pixels_q[watched_slot] == watched_q.row_pixels);
          if (place_q != PLACE_CENTRE && !watched_ended_q) begin
            assert (watched_slot == u_neighbour.in_slot_q);
          end else if (place_q != PLACE_CENTRE &&
                       !(place_q == PLACE_RIGHT && write_cycle && u_neighbour.step_q.window)) begin
            assert (watched_slot != u_neighbour.in_slot_q);
          end
        end
        assert (watched_rows_q != 2'd3);
        case (place_q)
          PLACE_LOOK: begin
            assert (look_valid && watched_order_q == in_order_q - 1'b1);
            assert (watched_column_q == last_column_q);
            assert (!CHECK_ORDER || last_tag_q == watched_q.tag);
            assert (watched_rows_q == '0 && !watched_ended_q);
            assert (!CHECK_ORDER || u_neighbour.look_q.starved == watched_q.starved);
            assert (!CHECK_ORDER || (u_neighbour.look_q.air_reference == watched_q.air_reference &&
                                     u_neighbour.look_q.drift_clear == watched_q.drift_clear));
          end
          PLACE_STEP: begin
            assert (write_cycle && step_write);
            assert (watched_order_q == in_order_q - 1'b1 - ORDER_W'(look_valid));
            assert (step_address == watched_address_q);
            assert (!CHECK_ORDER ||
                    same_entry(entry_t'(u_neighbour.step_payload_q), watched_entry));
          end
          PLACE_BUFFER: begin
            assert (!CHECK_ORDER || same_entry(
                    entry_t'(u_neighbour.u_payload_ram.g_array.mem[watched_address_q]),
                    watched_entry));
          end
          PLACE_READ: begin
            assert (write_cycle);
            assert (!CHECK_ORDER || same_entry(entry_t'(u_neighbour.payload_rdata), watched_entry));
            assert (rank == ORDER_W'(out_valid) + ORDER_W'(result_valid) + flying);
            assert (next_step_emits);
          end
          PLACE_RIGHT: begin
            assert (!CHECK_ORDER ||
                    same_entry(entry_t'(u_neighbour.right_payload_q), watched_entry));
            assert (rank == ORDER_W'(out_valid) + ORDER_W'(result_valid) + ORDER_W'(emit_landing));
            if (write_cycle && u_neighbour.step_q.window) begin
              assert (step_emit);
            end else begin
              assert (next_step_emits);
            end
          end
          PLACE_CENTRE: begin
            assert (emit_landing);
            assert (!CHECK_ORDER ||
                    same_entry(entry_t'(u_neighbour.centre_payload_q), watched_entry));
            assert (rank == ORDER_W'(out_valid) + ORDER_W'(result_valid));
          end
          PLACE_RESULT: begin
            assert (result_valid && rank == ORDER_W'(1));
            assert (!CHECK_ORDER || same_pixel(u_neighbour.result_q, watched_q));
          end
          default: begin
            assert (out_valid && rank == '0);
            assert (!CHECK_ORDER || same_pixel(out_pixel, watched_q));
          end
        endcase
        if (place_q == PLACE_STEP || place_q == PLACE_BUFFER || place_q == PLACE_READ ||
            place_q == PLACE_RIGHT) begin
          assert (watched_address_q == watched_base + watched_column_q);
          if (place_q == PLACE_RIGHT && write_cycle && u_neighbour.step_q.window) begin
            // the step that emits it has issued
          end else if (watched_ended_q) begin
            assert (flush_pending && flush_last);
          end else begin
            assert (issue_open);
          end
        end
        if (place_q == PLACE_STEP || place_q == PLACE_BUFFER) begin
          assert (rank == ORDER_W'(out_valid) + ORDER_W'(result_valid) + flying + ahead);
          if (!watched_ended_q) begin
            assert (watched_rows_q != 2'd2);
            if (watched_rows_q == 2'd0) begin
              assert (watched_column_q < in_column);
            end else begin
              assert (in_row != 2'd0 && watched_column_q >= in_column &&
                      watched_column_q <= in_row_last);
            end
          end else if (watched_rows_q == 2'd0) begin
            assert (watched_column_q <= flush_column);
            if (!flush_tail) begin
              assert (POSITION_W'(watched_column_q) >= flush_position);
            end
          end else begin
            assert (watched_rows_q == 2'd1 && flush_tail);
            assert (POSITION_W'(watched_column_q) >= flush_position &&
                    watched_column_q <= flush_row_last);
          end
        end
      end
    end
  end

  // BOUNDS
  localparam logic [AGE_W-1:0] WAIT_BOUND = AGE_W'(WAIT_BASE + times(WAIT_STALLS, STALL_MAX));
  localparam logic [AGE_W-1:0] LATENCY_BOUND =
      AGE_W'(LATENCY_BASE + times(LATENCY_STALLS, STALL_MAX));

  // PROGRESS POTENTIAL
  // Each potential bounds the cycles that a pixel still needs and drops by at least one in every
  // cycle: a stall at the output uses up the stall allowance, a handshake at the output moves
  // every pixel behind it one place up, and in a cycle without an output pixel a step issues,
  // writes or lands. A cycle without an output pixel always has a free place for a result, so
  // any flush step, and otherwise the lookahead pixel's step, can issue in it.
  localparam int unsigned POT_W = 10;
  localparam logic [POT_W-1:0] STALL_COST = POT_W'(STALL_MAX + 1);

  logic               flush_zero;  // the flush still owes its step at position 0, which emits none
  logic [POT_W-1:0]   flush_steps;
  logic               look_zero;  // the lookahead pixel's own step emits nothing
  logic [POT_W-1:0]   slots_used;
  logic [POT_W-1:0]   look_potential;
  logic               before_emit;  // the step that emits the watched pixel has not issued
  logic [POT_W-1:0]   watched_emits;  // emitting steps up to and including that step
  logic [POT_W-1:0]   watched_zeros;  // steps before it that emit nothing
  logic [POT_W-1:0]   spare_steps;  // first-row steps of the next view that may come before it
  logic [POT_W-1:0]   watched_potential;
  logic [ORDER_W-1:0] taken_after;  // pixels taken after the watched pixel
  logic [ORDER_W-1:0] issued_after;

  assign flush_zero  = flush_pending && flush_last && (flush_tail || flush_position == '0);
  assign flush_steps = POT_W'(flush_left) + POT_W'(flush_zero);
  assign look_zero   = last_row_q == 2'd0 || last_column_q == '0;
  assign slots_used  = POT_W'(out_valid) + POT_W'(result_valid) + POT_W'(flying);
  assign before_emit = place_q == PLACE_LOOK || place_q == PLACE_STEP ||
      place_q == PLACE_BUFFER || place_q == PLACE_READ ||
      (place_q == PLACE_RIGHT && !(write_cycle && u_neighbour.step_q.window));
  assign taken_after = in_order_q - watched_order_q - 1'b1;

  always_comb begin
    if (correct_q) begin
      look_potential = STALL_COST * (slots_used + POT_W'(flush_left) + POT_W'(!look_zero)) +
          POT_W'(2) * (flush_steps + POT_W'(1)) + POT_W'(write_cycle);
    end else begin
      look_potential = STALL_COST * (POT_W'(in_flight) - POT_W'(1)) +
          POT_W'(3) * (POT_W'(flush_left) + POT_W'(input_left)) + POT_W'(2) * POT_W'(flush_zero) +
          (write_cycle ? (step_emit ? POT_W'(2) : POT_W'(1)) : POT_W'(0)) +
          POT_W'(emit_landing) + POT_W'(1);
    end
  end

  always_comb begin
    issued_after = '0;
    if (watched_rows_q == 2'd0) begin
      issued_after = ORDER_W'(in_column) - ORDER_W'(watched_column_q) - ORDER_W'(1);
    end else begin
      issued_after = ORDER_W'(watched_row_pixels_q) - ORDER_W'(1) - ORDER_W'(watched_column_q) +
          ORDER_W'(in_column) + ((watched_rows_q == 2'd2) ? ORDER_W'(watched_row_pixels_q) : '0);
    end
    watched_emits = '0;
    watched_zeros = '0;
    spare_steps   = '0;
    case (place_q)
      PLACE_LOOK: begin
        watched_emits = POT_W'(flush_left) + POT_W'(input_left) + POT_W'(correct_q);
        watched_zeros = POT_W'(flush_zero) + (correct_q ? POT_W'(look_zero) + POT_W'(1) : '0);
        spare_steps   = correct_q ? POT_W'(ROW_MAX) : '0;
      end
      PLACE_STEP, PLACE_BUFFER: begin
        watched_emits = POT_W'(ahead) + POT_W'(1);
        if (watched_ended_q) begin
          watched_zeros = (watched_rows_q == 2'd0) ? POT_W'(flush_zero) : '0;
        end else if (watched_rows_q == 2'd0) begin
          watched_zeros = POT_W'(flush_zero) + POT_W'(1) + ((in_row == 2'd0) ?
              POT_W'(watched_row_pixels_q) - POT_W'(in_column) : '0);
        end else begin
          watched_zeros = POT_W'(flush_zero) + POT_W'(in_column == '0);
        end
      end
      PLACE_READ, PLACE_RIGHT: begin
        watched_emits = POT_W'(before_emit);
      end
      default: ;
    endcase
    if (before_emit && place_q != PLACE_LOOK) begin
      spare_steps = !watched_ended_q ? POT_W'(ROW_MAX) :
          !issue_open ? POT_W'(ROW_MAX) :
          (in_row == 2'd0) ? POT_W'(ROW_MAX) - POT_W'(in_column) : '0;
    end
    if (place_q == PLACE_LOOK && !watched_correct_q) begin
      watched_potential = STALL_COST * (POT_W'(rank) + POT_W'(1)) +
          POT_W'(3) * watched_emits + POT_W'(2) * watched_zeros +
          (write_cycle ? (step_emit ? POT_W'(2) : POT_W'(1)) : POT_W'(0)) +
          POT_W'(emit_landing) + POT_W'(1);
    end else begin
      watched_potential = STALL_COST * (POT_W'(rank) + POT_W'(1)) +
          POT_W'(2) * (watched_emits + watched_zeros + spare_steps) +
          POT_W'(write_cycle && (before_emit || place_q == PLACE_RIGHT)) +
          POT_W'(before_emit || place_q == PLACE_RIGHT || place_q == PLACE_CENTRE);
    end
  end

  always_comb begin
    if (rst_ni && started_q && CHECK_PROGRESS) begin
      assert (32'(stall_run_q) <= STALL_MAX);
      if (!out_valid) begin
        assert (stall_run_q == '0);
      end
      if (in_waiting) begin
        assert (POT_W'(wait_run_q) + look_potential <= POT_W'(WAIT_BOUND) - POT_W'(1) +
                POT_W'(stall_run_q));
      end
      if (watching_q) begin
        assert (due_q == (!watched_correct_q || watched_view_done_q ||
                          POT_W'(taken_after) >= POT_W'(watched_row_pixels_q) + POT_W'(1)));
        if (!due_q) begin
          assert (age_q == '0);
          assert (POT_W'(due_count_q) + POT_W'(taken_after) ==
                  POT_W'(watched_row_pixels_q) + POT_W'(1));
        end
        if (watched_correct_q && !watched_view_done_q) begin
          assert (watched_row_pixels_q == row_pixels_q && index_q != '0);
          assert (WIDTH_W'(watched_column_q) < watched_row_pixels_q);
        end
        if (place_q == PLACE_LOOK) begin
          assert (watched_correct_q == correct_q && watched_row_pixels_q == row_pixels_q);
        end
        if (place_q != PLACE_LOOK && place_q != PLACE_OUT) begin
          assert (watched_correct_q);
        end
        if (watched_ended_q && before_emit) begin
          assert (watched_view_done_q);
        end else if (watched_view_done_q && before_emit) begin
          assert (look_valid && last_tag_q.view_last);
        end
        if (!watched_ended_q && (place_q == PLACE_STEP || place_q == PLACE_BUFFER ||
                                 place_q == PLACE_READ || place_q == PLACE_RIGHT)) begin
          assert (taken_after == issued_after + ORDER_W'(look_valid));
          assert (watched_row_pixels_q == row_pixels_q);
          if (due_q && before_emit && !flush_pending) begin
            assert (look_valid);
          end
        end
        if (due_q) begin
          assert (POT_W'(age_q) + watched_potential <= POT_W'(LATENCY_BOUND) - POT_W'(1) +
                  POT_W'(stall_run_q));
        end
      end
    end
  end

  // RELEASE DEADLINE
  // Ready cycles are counted after the handshake that made the watched pixel due and after the
  // latest output handshake, saturating, as release_deadline of pmd_neighbour counts them.
  localparam int unsigned RELEASE_DELAY = 9;
  localparam int unsigned RELEASE_GAP = 6;
  localparam int unsigned READY_W = 4;
  localparam logic [READY_W-1:0] READY_TOP = '1;

  logic [READY_W-1:0] ready_due_q;
  logic [READY_W-1:0] ready_left_q;
  logic               left_any_q;  // an output handshake since reset
  logic               release_watched;
  logic               release_met;

  assign release_watched = watched_out && watched_correct_q && due_q;
  assign release_met = 32'(ready_due_q) < RELEASE_DELAY ||
      (left_any_q && 32'(ready_left_q) < RELEASE_GAP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_due_q  <= '0;
      ready_left_q <= '0;
      left_any_q   <= 1'b0;
    end else begin
      if (watch_start || due_now) begin
        ready_due_q <= '0;
      end else if (out_ready_i && ready_due_q != READY_TOP) begin
        ready_due_q <= ready_due_q + 1'b1;
      end
      if (out_taken) begin
        ready_left_q <= '0;
        left_any_q   <= 1'b1;
      end else if (out_ready_i && ready_left_q != READY_TOP) begin
        ready_left_q <= ready_left_q + 1'b1;
      end
    end
  end

  // OUTPUT FORM
  // What the binning unit's proofs take of their input: the pixel is held until its handshake,
  // it is one unbinned member, and its wide bit is the input's.
  logic          out_stalled_q;
  window_pixel_t out_pixel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_stalled_q <= 1'b0;
    end else begin
      out_stalled_q <= out_stalled;
    end
  end

  always_ff @(posedge clk_i) begin
    out_pixel_q <= out_pixel;
  end

  always_comb begin
    if (rst_ni && started_q && CHECK_OUTPUT) begin
      if (u_neighbour.result_valid_q) begin
        assert (u_neighbour.result_q.members == MEMBER_W'(1) && !u_neighbour.result_q.binned);
      end
      if (watching_q && place_q != PLACE_LOOK && place_q != PLACE_OUT) begin
        assert (!watched_q.tag.wide);
      end
      if (watching_q && place_q == PLACE_RESULT) begin
        assert (u_neighbour.result_q.tag.wide == watched_q.tag.wide);
      end
      if (watching_q && place_q == PLACE_OUT) begin
        assert (out_pixel.tag.wide == watched_q.tag.wide);
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && started_q) begin
      if (CHECK_ORDER) begin
        assert (32'(in_flight) <= IN_FLIGHT_MAX);
        if (out_valid) begin
          assert (in_flight != '0);
        end
        if (watching_q) begin
          assert (in_order_q - watched_order_q <= in_flight);
        end
        if (watched_out) begin
          assert (out_pixel.tag.index == watched_q.tag.index);
          assert (out_pixel.tag.row_end == watched_q.tag.row_end);
          assert (out_pixel.tag.view_first == watched_q.tag.view_first);
          assert (out_pixel.tag.view_last == watched_q.tag.view_last);
          assert (out_pixel.tag.epoch == watched_q.tag.epoch);
          assert (out_pixel.tag.flags == watched_q.tag.flags);
          assert (out_pixel.starved == watched_q.starved);
          assert (out_pixel.row_pixels == watched_q.row_pixels);
        end
      end
      if (CHECK_PROGRESS) begin
        if (in_waiting) begin
          assert (wait_run_q < WAIT_BOUND);
        end
        if (watching_q && due_q) begin
          assert (age_q < LATENCY_BOUND);
        end
      end
      if (CHECK_OUTPUT) begin
        if (out_stalled_q) begin
          assert (out_valid && out_pixel == out_pixel_q);
        end
        if (out_valid) begin
          assert (out_pixel.members == MEMBER_W'(1) && !out_pixel.binned);
        end
        if (watched_out) begin
          assert (out_pixel.tag.wide == watched_q.tag.wide);
        end
      end
      if (CHECK_RELEASE && release_watched) begin
        release_deadline_met : assert (release_met);
      end
      if (CHECK_READS) begin
        for (int unsigned b = 0; b < 2; b++) begin
          if (u_neighbour.line_read[b]) begin
            assert (read_age != AGE_OLD && line_age_q[b][read_address] == read_age);
          end
        end
        if (u_neighbour.payload_read) begin
          assert (read_age != AGE_OLD && payload_age_q[read_address] == read_age);
        end
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (rst_ni && started_q) begin
      cover (32'(in_flight) == 2 * ROW_MAX);
      cover (u_neighbour.flush_issue && u_neighbour.line_read != '0 && flush_age_q == 2'd1);
      cover (watched_out && due_count_q == (WIDTH_W + 1)'(1) && !watched_q.tag.wide);
      cover (in_waiting && wait_run_q == AGE_W'(12));
      cover (watched_out && due_q && age_q == AGE_W'(12));
    end
    if (rst_ni && started_q && CHECK_RELEASE) begin
      cover (release_watched && 32'(ready_due_q) == RELEASE_DELAY - 1);
      cover (release_watched && 32'(ready_due_q) >= RELEASE_DELAY &&
             32'(ready_left_q) == RELEASE_GAP - 1);
    end
  end

endmodule
