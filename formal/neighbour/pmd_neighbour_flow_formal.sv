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
    parameter bit          CHECK_READS    = 1'b1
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

  // RESET
  // The solver takes this initial value as the first state, to hold reset in step 0 only.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // INPUT STREAM
  // The harness numbers the pixels of a view and draws the view's row width, epoch, wide bit
  // and flux with its first pixel.
  logic [PIX_W-1:0]    index_q;
  logic [COLUMN_W-1:0] column_q;
  logic [WIDTH_W-1:0]  row_pixels_q;
  logic                epoch_q;
  logic                wide_q;
  logic [FLUX_W-1:0]   flux_q;
  logic                view_first;
  logic [WIDTH_W-1:0]  row_pixels;
  logic [COLUMN_W-1:0] column;
  logic                wide;
  logic                row_end;
  corr_pixel_t         in_pixel;

  assign view_first = index_q == '0;
  assign row_pixels = view_first ? in_row_pixels_i : row_pixels_q;
  assign column     = view_first ? '0 : column_q;
  assign wide       = view_first ? in_wide_i : wide_q;
  assign row_end    = in_view_last_i ||
      (wide ? in_row_end_i : WIDTH_W'(column) == row_pixels - 1'b1);

  always_comb begin
    in_pixel                = '0;
    in_pixel.tag.index      = index_q;
    in_pixel.tag.row_end    = row_end;
    in_pixel.tag.view_first = view_first;
    in_pixel.tag.view_last  = in_view_last_i;
    in_pixel.tag.epoch      = view_first ? in_epoch_i : epoch_q;
    in_pixel.tag.wide       = wide;
    in_pixel.tag.flags      = in_flags_i;
    in_pixel.flux           = view_first ? in_flux_i : flux_q;
    in_pixel.starved        = in_starved_i;
    in_pixel.count          = in_count_i;
  end

  // DESIGN UNDER PROOF
  table_write_t  table_write;
  logic          in_ready;
  logic          out_valid;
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

  // HANDSHAKES AND COUNTS
  logic               in_taken;
  logic               out_taken;
  logic               in_waiting;
  logic               out_stalled;
  logic [ORDER_W-1:0] in_order_q;  // pixels taken, modulo 2^ORDER_W
  logic [ORDER_W-1:0] out_order_q;
  logic [ORDER_W-1:0] in_flight;
  logic               in_waiting_q;
  corr_pixel_t        in_pixel_q;
  logic [RUN_W-1:0]   stall_run_q;
  logic [AGE_W-1:0]   wait_run_q;

  assign in_taken    = in_valid_i && in_ready;
  assign out_taken   = out_valid && out_ready_i;
  assign in_waiting  = in_valid_i && !in_ready;
  assign out_stalled = out_valid && !out_ready_i;
  assign in_flight   = in_order_q - out_order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q      <= '0;
      column_q     <= '0;
      row_pixels_q <= '0;
      epoch_q      <= 1'b0;
      wide_q       <= 1'b0;
      flux_q       <= '0;
      in_order_q   <= '0;
      out_order_q  <= '0;
      in_waiting_q <= 1'b0;
      in_pixel_q   <= '0;
      stall_run_q  <= '0;
      wait_run_q   <= '0;
    end else begin
      if (in_taken) begin
        in_order_q <= in_order_q + 1'b1;
        index_q    <= in_view_last_i ? '0 : index_q + 1'b1;
        column_q   <= row_end ? '0 : column + 1'b1;
        if (view_first) begin
          row_pixels_q <= in_row_pixels_i;
          epoch_q      <= in_epoch_i;
          wide_q       <= in_wide_i;
          flux_q       <= in_flux_i;
        end
      end
      if (out_taken) begin
        out_order_q <= out_order_q + 1'b1;
      end
      in_waiting_q <= in_waiting;
      in_pixel_q   <= in_pixel;
      stall_run_q  <= out_stalled ? stall_run_q + 1'b1 : '0;
      wait_run_q   <= in_waiting ? wait_run_q + 1'b1 : '0;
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

  // ENVIRONMENT
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      if (in_waiting_q) begin
        assume (in_valid_i && in_pixel == in_pixel_q);
      end
      if (out_stalled) begin
        assume (32'(stall_run_q) < STALL_MAX);
      end
      if (view_first && !in_wide_i) begin
        assume (in_row_pixels_i != '0 && 32'(in_row_pixels_i) <= ROW_MAX);
      end
      if (32'(index_q) == CFG.PIXELS_MAX - 1) begin
        assume (in_view_last_i);
      end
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
      watching_q      <= 1'b0;
      due_q           <= 1'b0;
      watched_order_q <= '0;
      due_count_q     <= '0;
      age_q           <= '0;
      watched_q       <= '0;
    end else begin
      if (watch_start) begin
        watching_q      <= 1'b1;
        due_q           <= !watched_correct || in_pixel.tag.view_last;
        watched_order_q <= in_order_q;
        due_count_q     <= (WIDTH_W + 1)'(row_pixels) + 1'b1;
        age_q           <= '0;
        watched_q       <= in_pixel;
      end else if (watching_q) begin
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

  // BOUNDS
  localparam logic [AGE_W-1:0] WAIT_BOUND = AGE_W'(WAIT_BASE + times(WAIT_STALLS, STALL_MAX));
  localparam logic [AGE_W-1:0] LATENCY_BOUND =
      AGE_W'(LATENCY_BASE + times(LATENCY_STALLS, STALL_MAX));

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
    end
  end

endmodule
