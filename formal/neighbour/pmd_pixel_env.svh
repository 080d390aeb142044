// The including module declares CFG, STALL_MAX, ROW_MAX, COLUMN_W, WIDTH_W and RUN_W, the
// free inputs of the input stream and out_ready_i, and in_pixel, in_ready and out_valid before
// it includes this file. It fills in_pixel from in_tag and row_pixels and states its own
// assumptions on the modes.

  // RESET
  // The solver takes this initial value as the first state, to hold reset in step 0 only.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // INPUT STREAM
  // The harness numbers the pixels of a view and draws the view's row width, epoch and wide bit
  // with its first pixel.
  logic [PIX_W-1:0]    index_q;
  logic [COLUMN_W-1:0] column_q;
  logic [WIDTH_W-1:0]  row_pixels_q;
  logic                epoch_q;
  logic                wide_q;
  logic                view_first;
  logic [WIDTH_W-1:0]  row_pixels;
  logic [COLUMN_W-1:0] column;
  logic                epoch;
  logic                wide;
  logic                row_end;
  tag_t                in_tag;

  assign view_first = index_q == '0;
  assign row_pixels = view_first ? in_row_pixels_i : row_pixels_q;
  assign column     = view_first ? '0 : column_q;
  assign epoch      = view_first ? in_epoch_i : epoch_q;
  assign wide       = view_first ? in_wide_i : wide_q;
  assign row_end    = in_view_last_i ||
      (wide ? in_row_end_i : WIDTH_W'(column) == row_pixels - 1'b1);

  always_comb begin
    in_tag            = '0;
    in_tag.index      = index_q;
    in_tag.row_end    = row_end;
    in_tag.view_first = view_first;
    in_tag.view_last  = in_view_last_i;
    in_tag.epoch      = epoch;
    in_tag.wide       = wide;
    in_tag.flags      = in_flags_i;
  end

  // HANDSHAKES
  logic               in_taken;
  logic               out_taken;
  logic               in_waiting;
  logic               out_stalled;
  logic               in_waiting_q;
  logic [RUN_W-1:0]   stall_run_q;
  var type (in_pixel) in_pixel_q;

  assign in_taken    = in_valid_i && in_ready;
  assign out_taken   = out_valid && out_ready_i;
  assign in_waiting  = in_valid_i && !in_ready;
  assign out_stalled = out_valid && !out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q      <= '0;
      column_q     <= '0;
      row_pixels_q <= '0;
      epoch_q      <= 1'b0;
      wide_q       <= 1'b0;
      in_waiting_q <= 1'b0;
      in_pixel_q   <= '0;
      stall_run_q  <= '0;
    end else begin
      if (in_taken) begin
        index_q  <= in_view_last_i ? '0 : index_q + 1'b1;
        column_q <= row_end ? '0 : column + 1'b1;
        if (view_first) begin
          row_pixels_q <= in_row_pixels_i;
          epoch_q      <= in_epoch_i;
          wide_q       <= in_wide_i;
        end
      end
      in_waiting_q <= in_waiting;
      in_pixel_q   <= in_pixel;
      stall_run_q  <= out_stalled ? stall_run_q + 1'b1 : '0;
    end
  end

  // ENVIRONMENT
  // Reset in the first step only, a waiting input held, output stalls of at most STALL_MAX cycles,
  // rows of 1 to ROW_MAX pixels and views of at most PIXELS_MAX pixels.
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
    end
  end
