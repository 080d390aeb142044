// Formal harness: block order and exactly-once delivery of the neighbour and binning units.
module pmd_binning_pair_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG           = PMD_CFG_DEFAULT,
    parameter int unsigned STALL_MAX     = 3,
    parameter int unsigned TABLE_WRITE_W = $bits(pmd_table_e) + 1 + table_addr_width(CFG) +
        table_data_width(CFG)
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                            in_valid_i,
    input logic                            in_view_last_i,
    input logic                            in_row_end_i,
    input logic [column_width(CFG):0]      in_row_pixels_i,
    input logic                            in_epoch_i,
    input logic                            in_wide_i,
    input logic [FLUX_W-1:0]               in_flux_i,
    input logic [FLAG_W-1:0]               in_flags_i,
    input logic [CFG.BINS-1:0]             in_starved_i,
    input logic [CFG.BINS-1:0][CORR_W-1:0] in_count_i,
    input logic                            out_ready_i,
    input pmd_params_t [1:0]               params_i,
    input pmd_select_t [1:0]               select_i,
    input logic                            table_write_valid_i,
    input logic [TABLE_WRITE_W-1:0]        table_write_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned ROW_MAX = CFG.ROW_MAX;
  localparam int unsigned COLUMN_W = column_width(CFG);
  localparam int unsigned WIDTH_W = COLUMN_W + 1;
  localparam int unsigned COUNT_W = PIX_W + 1;
  localparam int unsigned VIEWS = 8;  // views between the pair's input and output
  localparam int unsigned VIEW_W = $clog2(VIEWS);
  localparam int unsigned RUN_W = 4;

  // INPUT STREAM
  corr_pixel_t in_pixel;
  logic        in_ready;
  logic        out_valid;

  `include "pmd_pixel_env.svh"

  logic [PIX_W-1:0]  row_q;
  logic [PIX_W-1:0]  row;
  logic [FLUX_W-1:0] flux_q;

  assign row = view_first ? '0 : row_q;

  always_comb begin
    in_pixel            = '0;
    in_pixel.tag        = in_tag;
    in_pixel.flux       = view_first ? in_flux_i : flux_q;
    in_pixel.row_pixels = row_pixels;
    in_pixel.starved    = in_starved_i;
    in_pixel.count      = in_count_i;
  end

  // UNITS UNDER PROOF
  table_write_t                     table_write;
  logic                             middle_valid;
  logic                             middle_ready;
  window_pixel_t                    middle_pixel;
  window_pixel_t                    out_pixel;
  logic                             merge_valid;
  logic                             merge_epoch;
  logic signed [FLIGHT_DELTA_W-1:0] merge_delta;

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
      .out_valid_o        (middle_valid),
      .out_ready_i        (middle_ready),
      .out_data_o         (middle_pixel),
      .params_i           (params_i),
      .select_i           (select_i),
      .table_write_valid_i(table_write_valid_i),
      .table_write_i      (table_write)
  );

  pmd_binning #(
      .CFG           (CFG),
      .window_pixel_t(window_pixel_t)
  ) u_binning (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (middle_valid),
      .in_ready_o   (middle_ready),
      .in_data_i    (middle_pixel),
      .out_valid_o  (out_valid),
      .out_ready_i  (out_ready_i),
      .out_data_o   (out_pixel),
      .params_i     (params_i),
      .merge_valid_o(merge_valid),
      .merge_epoch_o(merge_epoch),
      .merge_delta_o(merge_delta)
  );

  // VIEWS INSIDE
  // Every view is entered when its last pixel enters, with its epoch, its binned bit and the
  // beats it owes: BW x BH blocks if binned, its pixels otherwise.
  typedef struct packed {
    logic               epoch;
    logic               binned;
    logic [COUNT_W-1:0] beats;
    logic [COLUMN_W:0]  pairs;  // BW
  } view_t;

  view_t [VIEWS-1:0]  view_q;
  logic [VIEW_W:0]    views_in_q;  // views whose last pixel has entered, modulo 2 x VIEWS
  logic [VIEW_W:0]    views_out_q;  // views whose last beat has left
  logic [VIEW_W:0]    views_open;  // views entered at the input and not yet ended at the output
  logic               in_binned;
  logic [COLUMN_W:0]  pairs;
  logic [COUNT_W-1:0] block_rows;
  view_t              head;
  logic               ended;
  logic [COUNT_W-1:0] beat_q;  // index of the next beat of the output view
  logic [COLUMN_W:0]  beat_column_q;  // its block column, if binned

  assign in_binned  = params_i[epoch].modes[MODE_BINNING] && !wide;
  assign pairs      = (COLUMN_W + 1)'((row_pixels + 1'b1) >> 1);
  assign block_rows = COUNT_W'((row + 2'd2) >> 1);
  assign views_open = views_in_q - views_out_q + (VIEW_W + 1)'(!view_first);
  assign ended      = views_in_q != views_out_q;  // the output view's last pixel has entered

  // An output view whose last pixel has not entered is the one open at the input.
  always_comb begin
    head = view_q[VIEW_W'(views_out_q)];
    if (!ended) begin
      head.epoch  = epoch_q;
      head.binned = params_i[epoch_q].modes[MODE_BINNING] && !wide_q;
      head.beats  = '0;
      head.pairs  = (COLUMN_W + 1)'((row_pixels_q + 1'b1) >> 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q         <= '0;
      flux_q        <= '0;
      views_in_q    <= '0;
      views_out_q   <= '0;
      beat_q        <= '0;
      beat_column_q <= '0;
    end else begin
      if (in_taken) begin
        row_q <= in_view_last_i ? '0 : row_end ? row + 1'b1 : row;
        if (view_first) begin
          flux_q <= in_flux_i;
        end
        if (in_view_last_i) begin
          view_q[VIEW_W'(views_in_q)] <= '{
              epoch: epoch,
              binned: in_binned,
              beats: in_binned ? COUNT_W'(block_rows * COUNT_W'(pairs)) : COUNT_W'(index_q) + 1'b1,
              pairs: pairs
          };
          views_in_q <= views_in_q + 1'b1;
        end
      end
      if (out_taken) begin
        if (out_pixel.tag.view_last) begin
          views_out_q   <= views_out_q + 1'b1;
          beat_q        <= '0;
          beat_column_q <= '0;
        end else begin
          beat_q        <= beat_q + 1'b1;
          beat_column_q <= (beat_column_q + 1'b1 == head.pairs) ? '0 : beat_column_q + 1'b1;
        end
      end
    end
  end

  // ENVIRONMENT
  // The modes of both epochs hold while a view is open at the input, waits there, or has beats
  // still to leave the pair. This is narrower than the specification, which lets the mode of an
  // epoch change whenever none of its own pixels is inside.
  logic [1:0][MODE_W-1:0] modes_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < 2; e++) begin
      modes_q[e] <= params_i[e].modes;
    end
  end

  always_comb begin
    if (started_q) begin
      if (views_open != '0 || in_waiting_q) begin
        for (int unsigned e = 0; e < 2; e++) begin
          assume (params_i[e].modes == modes_q[e]);
        end
      end
      if (32'(views_in_q - views_out_q) >= VIEWS - 1) begin
        assume (!in_valid_i || !view_first);
      end
    end
  end

  // PROPERTIES
  // Beats leave view by view in input order, each view's beats with consecutive indices from 0
  // up to its last, BW x BH - 1 for a binned view, so every block leaves exactly once.
  always_comb begin
    if (started_q && rst_ni && out_taken) begin
      assert (ended || !view_first);
      assert (out_pixel.tag.epoch == head.epoch);
      assert (out_pixel.binned == head.binned);
      assert (COUNT_W'(out_pixel.tag.index) == beat_q);
      assert (out_pixel.tag.view_first == (beat_q == '0));
      assert (out_pixel.tag.view_last == (ended && beat_q + 1'b1 == head.beats));
      if (head.binned) begin
        assert (out_pixel.tag.row_end == (beat_column_q + 1'b1 == head.pairs));
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_q && rst_ni) begin
      cover (out_taken && out_pixel.tag.view_last && head.binned && head.beats == COUNT_W'(4));
    end
  end

endmodule
