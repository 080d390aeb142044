// The including module has the free inputs of pmd_binning_queue_formal and declares CFG,
// STALL_MAX, ROW_MAX, COLUMN_W, WIDTH_W, RUN_W and FLIGHT_W, and the functions free_pixel and
// free_params that give the fields of an input pixel and of the parameters that no rule sets,
// before it includes this file.

  // PARAMETERS
  pmd_params_t [1:0] params;

  always_comb begin
    params = free_params();
    for (int unsigned e = 0; e < 2; e++) begin
      params[e].modes[MODE_BINNING] = binning_i[e];
    end
  end

  // INPUT STREAM
  window_pixel_t in_pixel;
  logic          in_ready;
  logic          out_valid;

  `include "pmd_pixel_env.svh"

  logic [PIX_W-1:0] row_q;
  logic [PIX_W-1:0] row;

  assign row = view_first ? '0 : row_q;

  always_comb begin
    in_pixel                = free_pixel();
    in_pixel.tag.index      = in_tag.index;
    in_pixel.tag.row_end    = in_tag.row_end;
    in_pixel.tag.view_first = in_tag.view_first;
    in_pixel.tag.view_last  = in_tag.view_last;
    in_pixel.tag.epoch      = in_tag.epoch;
    in_pixel.tag.wide       = in_tag.wide;
    in_pixel.tag.bad        = in_bad_i;
    in_pixel.tag.flags      = in_tag.flags;
    in_pixel.row_pixels     = row_pixels;
    in_pixel.binned         = 1'b0;
    in_pixel.members        = MEMBER_W'(1);
  end

  // DESIGN UNDER PROOF
  window_pixel_t                    out_pixel;
  logic                             merge_valid;
  logic                             merge_epoch;
  logic signed [FLIGHT_DELTA_W-1:0] merge_delta;

  pmd_binning #(
      .CFG           (CFG),
      .window_pixel_t(window_pixel_t)
  ) u_binning (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (in_ready),
      .in_data_i    (in_pixel),
      .out_valid_o  (out_valid),
      .out_ready_i  (out_ready_i),
      .out_data_o   (out_pixel),
      .params_i     (params),
      .merge_valid_o(merge_valid),
      .merge_epoch_o(merge_epoch),
      .merge_delta_o(merge_delta)
  );

  // IN-FLIGHT COUNT
  // One for every pixel taken, the unit's merge delta and minus one for every beat out, per epoch.
  logic [1:0][FLIGHT_W-1:0] flight_q;
  logic [1:0][FLIGHT_W-1:0] flight;
  logic [1:0]               epoch_open_q;
  logic [1:0]               binning_q;

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      flight[e] = flight_q[e];
      if (in_taken && epoch == 1'(e)) begin
        flight[e] = flight[e] + 1'b1;
      end
      if (merge_valid && merge_epoch == 1'(e)) begin
        flight[e] = flight[e] + FLIGHT_W'(merge_delta);
      end
      if (out_taken && out_pixel.tag.epoch == 1'(e)) begin
        flight[e] = flight[e] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q        <= '0;
      flight_q     <= '0;
      epoch_open_q <= '0;
    end else begin
      if (in_taken) begin
        row_q               <= in_view_last_i ? '0 : row_end ? row + 1'b1 : row;
        epoch_open_q[epoch] <= !in_view_last_i;
      end
      flight_q <= flight;
    end
  end

  always_ff @(posedge clk_i) begin
    binning_q <= binning_i;
  end

  // MODE CHANGES
  // The binning mode of an epoch holds while a view of that epoch is open or waits at the input
  // and while a pixel or block of that epoch is in flight, so it changes only between views.
  always_comb begin
    if (started_q) begin
      for (int unsigned e = 0; e < 2; e++) begin
        if (epoch_open_q[e] || flight_q[e] != '0 || (in_waiting_q && in_pixel_q.tag.epoch == 1'(e)))
        begin
          assume (binning_i[e] == binning_q[e]);
        end
      end
    end
  end
