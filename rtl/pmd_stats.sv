// Event counters and per-view statistics taken from the plain beats at the compressor's input.
module pmd_stats
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    // The reset also disables the assertions.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // plain beats taken by the compressor
    input logic                           beat_i,
    input logic                           beat_last_i,
    input logic [out_data_width(CFG)-1:0] beat_data_i,

    input logic [pixel_width(CFG):0] pixels_sent_i,  // pixels counted into PIXEL_COUNT

    // ingress events
    input logic ev_view_i,
    input logic ev_orphan_i,
    input logic ev_cut_i,
    input logic ev_gap_i,
    input logic ev_truncated_i,

    output logic [       VIEW_W-1:0]            stat_view_o,
    output logic [             31:0]            stat_summary_o,
    output logic [   FLAG_CLIPPED:0][     31:0] stat_flag_count_o,
    output logic [CFG.MATERIALS-1:0][OUT_W-1:0] stat_min_o,
    output logic [CFG.MATERIALS-1:0][OUT_W-1:0] stat_max_o,
    output logic [              5:0][     31:0] counters_o
);

  // SIZES
  localparam int unsigned MATERIALS = CFG.MATERIALS;
  localparam int unsigned FLAGS_LSB = MATERIALS << $clog2(OUT_W);
  localparam int unsigned FLAG_COUNT = FLAG_CLIPPED + 1;
  localparam int unsigned BEAT_COUNT_W = pixel_width(CFG) + 1;  // up to PIXELS_MAX beats a view
  localparam int unsigned COUNTERS = 6;
  localparam int unsigned PIXEL_COUNTER = 5;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned RECEIVED_LSB = VIEW_W;
  localparam int unsigned RECEIVED_W = 16;
  localparam int unsigned SUMMARY_LSB = RECEIVED_LSB + RECEIVED_W;

  localparam logic signed [OUT_W-1:0] MATERIAL_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [OUT_W-1:0] MATERIAL_MIN = {1'b1, {(OUT_W - 1) {1'b0}}};

  // BEAT FIELDS
  logic                            pixel_beat;
  logic                            trailer_beat;
  logic [MATERIALS-1:0][OUT_W-1:0] materials;
  logic [   FLAG_W-1:0]            flags;
  logic                            padded;

  assign pixel_beat = beat_i && !beat_last_i;
  assign trailer_beat = beat_i && beat_last_i;
  assign materials = beat_data_i[FLAGS_LSB-1:0];
  assign flags = beat_data_i[FLAGS_LSB+:FLAG_W];
  assign padded = flags[FLAG_PADDED];

  // EVENT COUNTERS
  logic [PIXEL_COUNTER-1:0]                events;
  logic [     COUNTERS-1:0][COUNTER_W-1:0] counters_q;

  assign events = {ev_truncated_i, ev_gap_i, ev_cut_i, ev_orphan_i, ev_view_i};

  for (genvar k = 0; k < PIXEL_COUNTER; k++) begin : g_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counters_q[k] <= '0;
      end else if (events[k]) begin
        counters_q[k] <= counters_q[k] + COUNTER_W'(1);
      end
    end
  end

  // PIXEL_COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counters_q[PIXEL_COUNTER] <= '0;
    end else if (pixels_sent_i != '0) begin
      counters_q[PIXEL_COUNTER] <= counters_q[PIXEL_COUNTER] + COUNTER_W'(pixels_sent_i);
    end
  end

  // VIEW ACCUMULATORS
  logic [FLAG_COUNT-1:0][BEAT_COUNT_W-1:0] flag_count_q;
  logic [ MATERIALS-1:0][       OUT_W-1:0] min_q;
  logic [ MATERIALS-1:0][       OUT_W-1:0] max_q;

  for (genvar f = 0; f < FLAG_COUNT; f++) begin : g_flag_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flag_count_q[f] <= '0;
      end else if (trailer_beat) begin
        flag_count_q[f] <= '0;
      end else if (pixel_beat && flags[f]) begin
        flag_count_q[f] <= flag_count_q[f] + BEAT_COUNT_W'(1);
      end
    end
  end

  for (genvar m = 0; m < MATERIALS; m++) begin : g_range
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        min_q[m] <= MATERIAL_MAX;
        max_q[m] <= MATERIAL_MIN;
      end else if (trailer_beat) begin
        min_q[m] <= MATERIAL_MAX;
        max_q[m] <= MATERIAL_MIN;
      end else if (pixel_beat && !padded) begin
        if ($signed(materials[m]) < $signed(min_q[m])) begin
          min_q[m] <= materials[m];
        end
        if ($signed(materials[m]) > $signed(max_q[m])) begin
          max_q[m] <= materials[m];
        end
      end
    end
  end

  // SNAPSHOT
  logic [    VIEW_W-1:0]                   stat_view_q;
  logic [RECEIVED_W-1:0]                   stat_received_q;
  logic [ SUMMARY_W-1:0]                   stat_summary_q;
  logic [FLAG_COUNT-1:0][BEAT_COUNT_W-1:0] stat_flag_count_q;
  logic [ MATERIALS-1:0][       OUT_W-1:0] stat_min_q;
  logic [ MATERIALS-1:0][       OUT_W-1:0] stat_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_view_q       <= '0;
      stat_received_q   <= '0;
      stat_summary_q    <= '0;
      stat_flag_count_q <= '0;
      stat_min_q        <= '0;
      stat_max_q        <= '0;
    end else if (trailer_beat) begin
      stat_view_q       <= beat_data_i[VIEW_W-1:0];
      stat_received_q   <= beat_data_i[RECEIVED_LSB+:RECEIVED_W];
      stat_summary_q    <= beat_data_i[SUMMARY_LSB+:SUMMARY_W];
      stat_flag_count_q <= flag_count_q;
      stat_min_q        <= min_q;
      stat_max_q        <= max_q;
    end
  end

  // OUTPUTS
  assign stat_view_o    = stat_view_q;
  assign stat_summary_o = {stat_received_q, (16 - SUMMARY_W)'(0), stat_summary_q};
  assign stat_min_o     = stat_min_q;
  assign stat_max_o     = stat_max_q;
  assign counters_o     = counters_q;

  for (genvar f = 0; f < FLAG_COUNT; f++) begin : g_flag_out
    assign stat_flag_count_o[f] = 32'(stat_flag_count_q[f]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_beat_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(beat_i))
  else $error("plain beat strobe unknown");

  a_pixels_sent_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(pixels_sent_i))
  else $error("pixels sent unknown");

  a_pixels_sent_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pixels_sent_i <= BEAT_COUNT_W'(CFG.PIXELS_MAX))
  else $error("more pixels sent at one edge than PIXELS_MAX");

  for (genvar f = 0; f < FLAG_COUNT; f++) begin : g_flag_check
    a_flag_count_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     flag_count_q[f] <= BEAT_COUNT_W'(CFG.PIXELS_MAX))
    else $error("more pixel beats in a view than PIXELS_MAX");
  end
`endif

endmodule
