// Formal harness: the units on the table write bus, with the copy bit of a write kept or cleared.
module pmd_table_copy_units
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG        = PMD_CFG_DEFAULT,
    parameter int unsigned CLEAR_COPY = 0,  // 0 keeps every copy bit, 1 and 2 change some
    parameter int unsigned FREE_W     = 8192,
    parameter int unsigned OUT_W      = 4096
) (
    input  logic              clk_i,
    input  logic [FREE_W-1:0] free_i,  // every other input of the units
    output logic [ OUT_W-1:0] out_o
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  // INPUTS
  typedef struct packed {
    logic                                table_write_valid;
    table_write_t                        table_write;
    pmd_params_t [1:0]                   params;
    pmd_select_t [1:0]                   select;
    gain_set_t [1:0]                     gains;
    logic                                raw_valid;
    raw_pixel_t                          raw_pixel;
    logic                                corr_ready;
    logic                                corr_valid;
    corr_pixel_t                         corr_pixel;
    logic                                window_ready;
    logic                                window_valid;
    window_pixel_t                       window_pixel;
    logic                                line_ready;
    logic [LANE_W-1:0]                   phase;
    coef_request_t [LANES-1:0]           coef_request;
    logic                                map_req_valid;
    logic [PIX_W-1:0]                    map_req_index;
    logic                                map_req_copy;
  } inputs_t;

  // OUTPUTS
  typedef struct packed {
    logic                       raw_ready;
    logic                       corr_valid;
    corr_pixel_t                corr_pixel;
    logic                       corr_ready;
    logic                       window_valid;
    window_pixel_t              window_pixel;
    logic                       window_ready;
    logic                       line_valid;
    line_pixel_t                line_pixel;
    coef_response_t [LANES-1:0] coef_response;
    logic [GROUP_W-1:0]         map_rsp_group;
  } outputs_t;

  if ($bits(inputs_t) > FREE_W || $bits(outputs_t) > OUT_W) begin : g_ports_narrow
    $fatal(1, "harness ports narrower than the units' inputs or outputs");
  end

  inputs_t      in;
  outputs_t     out;
  table_write_t table_write;

  assign in    = inputs_t'(free_i[$bits(inputs_t)-1:0]);
  assign out_o = OUT_W'(out);

  // COPY BIT
  // RATE, AIR, BAD, MAP and PILEUP have two copies each. Build 1 clears the copy bit of every
  // other table id (COEF and the unused codes). Build 2 inverts it for the tables with copies,
  // which must change the units, so that a harness that cannot see the bit is caught.
  logic has_copy;

  assign has_copy = in.table_write.table_id inside
      {TABLE_RATE, TABLE_AIR, TABLE_BAD, TABLE_MAP, TABLE_PILEUP};

  always_comb begin
    table_write = in.table_write;
    if (CLEAR_COPY == 1 && !has_copy) begin
      table_write.copy = 1'b0;
    end else if (CLEAR_COPY == 2 && has_copy) begin
      table_write.copy = !in.table_write.copy;
    end
  end

  // RESET
  // The reset is held inactive, because the proof cuts every register into a free input and its
  // next value. A reset only loads constants, the same in both builds, and no logic reads it
  // otherwise, so the free register values cover every state that a reset leaves.
  logic reset_n;

  assign reset_n = 1'b1;

  // UNITS
  pmd_rate_corr #(
      .CFG          (CFG),
      .raw_pixel_t  (raw_pixel_t),
      .corr_pixel_t (corr_pixel_t),
      .table_write_t(table_write_t)
  ) u_rate_corr (
      .clk_i              (clk_i),
      .rst_ni             (reset_n),
      .in_valid_i         (in.raw_valid),
      .in_ready_o         (out.raw_ready),
      .in_data_i          (in.raw_pixel),
      .out_valid_o        (out.corr_valid),
      .out_ready_i        (in.corr_ready),
      .out_data_o         (out.corr_pixel),
      .params_i           (in.params),
      .select_i           (in.select),
      .table_write_valid_i(in.table_write_valid),
      .table_write_i      (table_write)
  );

  pmd_neighbour #(
      .CFG           (CFG),
      .corr_pixel_t  (corr_pixel_t),
      .window_pixel_t(window_pixel_t),
      .table_write_t (table_write_t)
  ) u_neighbour (
      .clk_i              (clk_i),
      .rst_ni             (reset_n),
      .in_valid_i         (in.corr_valid),
      .in_ready_o         (out.corr_ready),
      .in_data_i          (in.corr_pixel),
      .out_valid_o        (out.window_valid),
      .out_ready_i        (in.window_ready),
      .out_data_o         (out.window_pixel),
      .params_i           (in.params),
      .select_i           (in.select),
      .table_write_valid_i(in.table_write_valid),
      .table_write_i      (table_write)
  );

  pmd_log_norm #(
      .CFG           (CFG),
      .window_pixel_t(window_pixel_t),
      .line_pixel_t  (line_pixel_t),
      .gain_set_t    (gain_set_t),
      .table_write_t (table_write_t)
  ) u_log_norm (
      .clk_i              (clk_i),
      .rst_ni             (reset_n),
      .in_valid_i         (in.window_valid),
      .in_ready_o         (out.window_ready),
      .in_data_i          (in.window_pixel),
      .out_valid_o        (out.line_valid),
      .out_ready_i        (in.line_ready),
      .out_data_o         (out.line_pixel),
      .params_i           (in.params),
      .gains_i            (in.gains),
      .select_i           (in.select),
      .table_write_valid_i(in.table_write_valid),
      .table_write_i      (table_write)
  );

  pmd_coef_store #(
      .CFG            (CFG),
      .coef_request_t (coef_request_t),
      .coef_response_t(coef_response_t),
      .table_write_t  (table_write_t)
  ) u_coef_store (
      .clk_i              (clk_i),
      .rst_ni             (reset_n),
      .phase_i            (in.phase),
      .req_i              (in.coef_request),
      .rsp_o              (out.coef_response),
      .map_req_valid_i    (in.map_req_valid),
      .map_req_index_i    (in.map_req_index),
      .map_req_copy_i     (in.map_req_copy),
      .map_rsp_group_o    (out.map_rsp_group),
      .table_write_valid_i(in.table_write_valid),
      .table_write_i      (table_write)
  );

endmodule
