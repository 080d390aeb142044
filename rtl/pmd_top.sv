// Material-decomposition front end: count frames in, material line integrals out.
module pmd_top
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG    = PMD_CFG_DEFAULT,
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned ID_W   = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // counter frames
    input  logic [CFG.BINS*COUNT_W-1:0] s_axis_tdata,
    input  logic                        s_axis_tuser,
    input  logic                        s_axis_tvalid,
    output logic                        s_axis_tready,

    // material line integrals and trailers
    output logic [out_data_width(CFG)-1:0] m_axis_tdata,
    output logic                           m_axis_tlast,
    output logic                           m_axis_tvalid,
    input  logic                           m_axis_tready,

    // calibration read master
    output logic [      ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [      ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // registers
    input  logic [  APB_ADDR_W-1:0] s_apb_paddr,
    input  logic                    s_apb_psel,
    input  logic                    s_apb_penable,
    input  logic                    s_apb_pwrite,
    input  logic [  APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] s_apb_pstrb,
    input  logic [             2:0] s_apb_pprot,
    output logic [  APB_DATA_W-1:0] s_apb_prdata,
    output logic                    s_apb_pready,
    output logic                    s_apb_pslverr,

    output logic irq_o
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  // CONFIGURATION CHECKS
  if (CFG.BINS < 2 || CFG.BINS > 6) begin : g_bins_unsupported
    $fatal(1, "BINS %0d is not supported (2 to 6)", CFG.BINS);
  end

  if (CFG.MATERIALS < 1 || CFG.MATERIALS > 8) begin : g_materials_unsupported
    $fatal(1, "MATERIALS %0d is not supported (1 to 8)", CFG.MATERIALS);
  end

  if (CFG.MAX_DEGREE < 2 || CFG.MAX_DEGREE > 4) begin : g_degree_unsupported
    $fatal(1, "MAX_DEGREE %0d is not supported (2 to 4)", CFG.MAX_DEGREE);
  end

  if (CFG.LANES != 4 && CFG.LANES != 8 && CFG.LANES != 16) begin : g_lanes_unsupported
    $fatal(1, "LANES %0d is not supported (4, 8 or 16)", CFG.LANES);
  end

  if (CFG.PIXELS_MAX < 256 || CFG.PIXELS_MAX > 16384 || (CFG.PIXELS_MAX & (CFG.PIXELS_MAX - 1)) != 0)
  begin : g_pixels_unsupported
    $fatal(1, "PIXELS_MAX %0d is not supported (a power of two from 256 to 16384)", CFG.PIXELS_MAX);
  end

  if (CFG.GROUPS < 2 || CFG.GROUPS > 256 || (CFG.GROUPS & (CFG.GROUPS - 1)) != 0)
  begin : g_groups_unsupported
    $fatal(1, "GROUPS %0d is not supported (a power of two from 2 to 256)", CFG.GROUPS);
  end

  if (CFG.ROW_MAX < 4 || CFG.ROW_MAX > CFG.PIXELS_MAX || (CFG.ROW_MAX & (CFG.ROW_MAX - 1)) != 0)
  begin : g_row_max_unsupported
    $fatal(1, "ROW_MAX %0d is not supported (a power of two from 4 to PIXELS_MAX)", CFG.ROW_MAX);
  end

  if (ADDR_W > 64) begin : g_addr_unsupported
    $fatal(1, "ADDR_W %0d is not supported (up to 64)", ADDR_W);
  end

  // RESET
  logic rst_n;

  pmd_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // NETS
  logic                                                               admit;
  logic                                                               raw_valid;
  logic                                                               raw_ready;
  raw_pixel_t                                                         raw_pixel;
  logic                                                               corr_valid;
  logic                                                               corr_ready;
  corr_pixel_t                                                        corr_pixel;
  logic                                                               window_valid;
  logic                                                               window_ready;
  window_pixel_t                                                      window_pixel;
  logic                                                               block_valid;
  logic                                                               block_ready;
  window_pixel_t                                                      block_pixel;
  logic                                                               line_valid;
  logic                                                               line_ready;
  line_pixel_t                                                        line_pixel;
  logic                                                               clean_valid;
  logic                                                               clean_ready;
  line_pixel_t                                                        clean_pixel;
  logic                                                               record_valid;
  logic                                                               record_ready;
  view_record_t                                                       record;

  logic                                                               header_accept;
  logic                                                               header_epoch;
  logic                                                               header_new_calibration;
  logic                                                               header_row_modes;
  logic                                                               hold_header;
  logic                                                               view_active;
  logic                                                               ev_view;
  logic                                                               ev_orphan;
  logic                                                               ev_cut;
  logic                                                               ev_gap;
  logic                                                               ev_truncated;
  logic                                                               ev_overlong;
  logic                                                               ev_flux_fault;
  logic                                                               ev_row_wide;

  logic                                                               map_req_valid;
  logic            [     PIX_W-1:0]                                   map_req_index;
  logic                                                               map_req_copy;
  logic            [   GROUP_W-1:0]                                   map_rsp_group;

  logic            [     LANES-1:0]                                   lane_ready;
  logic            [     LANES-1:0]                                   issue;
  logic            [     LANES-1:0]                                   issue_set;
  lane_operand_t   [     LANES-1:0][            1:0]                  operand;
  logic                                                               credit_return;

  logic            [    LANE_W-1:0]                                   phase;
  coef_request_t   [     LANES-1:0]                                   coef_request;
  coef_response_t  [     LANES-1:0]                                   coef_response;

  logic                                                               result_valid;
  result_t                                                            result;

  logic                                                               pack_valid;
  logic                                                               pack_ready;
  logic            [out_data_width(CFG)-1:0]                          pack_data;
  logic                                                               pack_last;
  logic                                                               pack_row_end;
  logic                                                               pack_epoch;
  logic            [     PIX_W:0]                                     pixels_sent;
  logic            [    VIEW_W-1:0]                                   compress_view;
  logic            [VIEW_BITS_W-1:0]                                  compress_length;

  logic                                                               pixel_done;
  logic                                                               pixel_done_epoch;

  logic                                                               table_write_valid;
  table_write_t                                                       table_write;

  pmd_params_t     [           1:0]                                   params;
  pmd_select_t     [           1:0]                                   select;
  logic            [           1:0][  MATERIALS-1:0][OUT_SHIFT_W-1:0] out_shift;
  gain_set_t       [           1:0]                                   gains;
  logic            [           1:0][     GROUPS-1:0]                  group_mask;
  logic                                                               active_epoch;
  logic                                                               calibrated;

  logic                                                               enable;
  logic            [       PIX_W:0]                                   pixels_per_view;
  logic            [       PIX_W:0]                                   row_pixels;
  logic            [ TIMEOUT_W-1:0]                                   close_timeout;
  pmd_params_t                                                        staged_params;
  logic            [ MATERIALS-1:0][OUT_SHIFT_W-1:0]                  staged_out_shift;
  gain_set_t                                                          staged_gains;
  logic            [          63:0]                                   desc_base;
  logic            [           7:0]                                   desc_count;
  logic                                                               quiesce;
  logic                                                               load_request;

  logic                                                               load_start;
  logic                                                               load_busy;
  logic                                                               load_done;
  logic                                                               load_error;
  pmd_load_error_e                                                    load_error_code;
  logic            [           7:0]                                   load_error_index;
  pmd_select_t                                                        load_tables;
  logic                                                               load_map_mask_valid;
  logic            [    GROUPS-1:0]                                   load_map_mask;
  pmd_select_t     [           1:0]                                   loaded;
  logic                                                               hold_request;
  logic                                                               hold_granted;
  logic                                                               load_lost;

  logic                                                               commit_pending;
  logic                                                               start_held;
  logic                                                               ev_commit;
  logic                                                               in_flight;

  logic            [    VIEW_W-1:0]                                   stat_view;
  logic            [          31:0]                                   stat_summary;
  logic            [FLAG_CLIPPED:0][           31:0]                  stat_flag_count;
  logic            [ MATERIALS-1:0][      OUT_W-1:0]                  stat_min;
  logic            [ MATERIALS-1:0][      OUT_W-1:0]                  stat_max;
  logic            [           5:0][           31:0]                  counters;

  assign admit = enable & calibrated;
  assign header_row_modes = params[header_epoch].modes[MODE_CHARGE_SHARING] |
      params[header_epoch].modes[MODE_BINNING];

  // header drift fields, and the drift state that the registers read
  logic                                             header_drift_clear;
  logic [DRIFT_COLUMNS_W-1:0]                       header_drift_left;
  logic [DRIFT_COLUMNS_W-1:0]                       header_drift_right;
  logic [           BINS-1:0][   DRIFT_VALUE_W-1:0] drift_offset;
  logic [           BINS-1:0][DRIFT_ESTIMATE_W-1:0] drift_estimate;

  assign header_drift_left  = params[header_epoch].drift_left;
  assign header_drift_right = params[header_epoch].drift_right;

  // INGRESS AND VIEW CHECKER
  pmd_ingress #(
      .CFG          (CFG),
      .raw_pixel_t  (raw_pixel_t),
      .view_record_t(view_record_t)
  ) u_ingress (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .s_axis_tdata_i          (s_axis_tdata),
      .s_axis_tuser_i          (s_axis_tuser),
      .s_axis_tvalid_i         (s_axis_tvalid),
      .s_axis_tready_o         (s_axis_tready),
      .admit_i                 (admit),
      .pixels_per_view_i       (pixels_per_view),
      .row_pixels_i            (row_pixels),
      .close_timeout_i         (close_timeout),
      .header_epoch_i          (header_epoch),
      .header_new_calibration_i(header_new_calibration),
      .header_row_modes_i      (header_row_modes),
      .header_drift_clear_i    (header_drift_clear),
      .header_drift_left_i     (header_drift_left),
      .header_drift_right_i    (header_drift_right),
      .hold_header_i           (hold_header),
      .header_accept_o         (header_accept),
      .view_active_o           (view_active),
      .pix_valid_o             (raw_valid),
      .pix_ready_i             (raw_ready),
      .pix_data_o              (raw_pixel),
      .rec_valid_o             (record_valid),
      .rec_ready_i             (record_ready),
      .rec_data_o              (record),
      .ev_view_o               (ev_view),
      .ev_orphan_o             (ev_orphan),
      .ev_cut_o                (ev_cut),
      .ev_gap_o                (ev_gap),
      .ev_truncated_o          (ev_truncated),
      .ev_overlong_o           (ev_overlong),
      .ev_flux_fault_o         (ev_flux_fault),
      .ev_row_wide_o           (ev_row_wide)
  );

  // COUNT-RATE CORRECTOR
  pmd_rate_corr #(
      .CFG          (CFG),
      .raw_pixel_t  (raw_pixel_t),
      .corr_pixel_t (corr_pixel_t),
      .table_write_t(table_write_t)
  ) u_rate_corr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .in_valid_i         (raw_valid),
      .in_ready_o         (raw_ready),
      .in_data_i          (raw_pixel),
      .out_valid_o        (corr_valid),
      .out_ready_i        (corr_ready),
      .out_data_o         (corr_pixel),
      .params_i           (params),
      .select_i           (select),
      .table_write_valid_i(table_write_valid),
      .table_write_i      (table_write)
  );

  // NEIGHBOUR WINDOW
  pmd_neighbour #(
      .CFG           (CFG),
      .corr_pixel_t  (corr_pixel_t),
      .window_pixel_t(window_pixel_t),
      .table_write_t (table_write_t)
  ) u_neighbour (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .in_valid_i         (corr_valid),
      .in_ready_o         (corr_ready),
      .in_data_i          (corr_pixel),
      .out_valid_o        (window_valid),
      .out_ready_i        (window_ready),
      .out_data_o         (window_pixel),
      .params_i           (params),
      .select_i           (select),
      .table_write_valid_i(table_write_valid),
      .table_write_i      (table_write)
  );

  // 2X2 BINNING
  logic                             merge_valid;
  logic                             merge_epoch;
  logic signed [FLIGHT_DELTA_W-1:0] merge_delta;

  pmd_binning #(
      .CFG           (CFG),
      .window_pixel_t(window_pixel_t)
  ) u_binning (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .in_valid_i   (window_valid),
      .in_ready_o   (window_ready),
      .in_data_i    (window_pixel),
      .out_valid_o  (block_valid),
      .out_ready_i  (block_ready),
      .out_data_o   (block_pixel),
      .params_i     (params),
      .merge_valid_o(merge_valid),
      .merge_epoch_o(merge_epoch),
      .merge_delta_o(merge_delta)
  );

  // LOG AND NORMALIZATION
  pmd_log_norm #(
      .CFG           (CFG),
      .window_pixel_t(window_pixel_t),
      .line_pixel_t  (line_pixel_t),
      .gain_set_t    (gain_set_t),
      .table_write_t (table_write_t)
  ) u_log_norm (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .in_valid_i         (block_valid),
      .in_ready_o         (block_ready),
      .in_data_i          (block_pixel),
      .out_valid_o        (line_valid),
      .out_ready_i        (line_ready),
      .out_data_o         (line_pixel),
      .params_i           (params),
      .gains_i            (gains),
      .select_i           (select),
      .table_write_valid_i(table_write_valid),
      .table_write_i      (table_write),
      .drift_offset_o     (drift_offset),
      .drift_estimate_o   (drift_estimate)
  );

  // BAD-PIXEL REPLACER
  pmd_badpix #(
      .CFG         (CFG),
      .line_pixel_t(line_pixel_t)
  ) u_badpix (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (line_valid),
      .in_ready_o (line_ready),
      .in_data_i  (line_pixel),
      .out_valid_o(clean_valid),
      .out_ready_i(clean_ready),
      .out_data_o (clean_pixel)
  );

  // PIXEL DISTRIBUTOR
  pmd_distrib #(
      .CFG           (CFG),
      .line_pixel_t  (line_pixel_t),
      .lane_operand_t(lane_operand_t)
  ) u_distrib (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .in_valid_i     (clean_valid),
      .in_ready_o     (clean_ready),
      .in_data_i      (clean_pixel),
      .params_i       (params),
      .select_i       (select),
      .map_req_valid_o(map_req_valid),
      .map_req_index_o(map_req_index),
      .map_req_copy_o (map_req_copy),
      .map_rsp_group_i(map_rsp_group),
      .lane_ready_i   (lane_ready),
      .issue_o        (issue),
      .issue_set_o    (issue_set),
      .operand_o      (operand),
      .credit_return_i(credit_return)
  );

  // HORNER ARRAY
  pmd_horner_array #(
      .CFG            (CFG),
      .lane_operand_t (lane_operand_t),
      .result_t       (result_t),
      .coef_request_t (coef_request_t),
      .coef_response_t(coef_response_t)
  ) u_horner_array (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .issue_i       (issue),
      .issue_set_i   (issue_set),
      .operand_i     (operand),
      .lane_ready_o  (lane_ready),
      .phase_o       (phase),
      .coef_req_o    (coef_request),
      .coef_rsp_i    (coef_response),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  // COEFFICIENT STORE
  pmd_coef_store #(
      .CFG            (CFG),
      .coef_request_t (coef_request_t),
      .coef_response_t(coef_response_t),
      .table_write_t  (table_write_t)
  ) u_coef_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .phase_i            (phase),
      .req_i              (coef_request),
      .rsp_o              (coef_response),
      .map_req_valid_i    (map_req_valid),
      .map_req_index_i    (map_req_index),
      .map_req_copy_i     (map_req_copy),
      .map_rsp_group_o    (map_rsp_group),
      .table_write_valid_i(table_write_valid),
      .table_write_i      (table_write)
  );

  // OUTPUT REORDER AND PACKER
  pmd_out_pack #(
      .CFG          (CFG),
      .result_t     (result_t),
      .view_record_t(view_record_t)
  ) u_out_pack (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .result_valid_i    (result_valid),
      .result_i          (result),
      .rec_valid_i       (record_valid),
      .rec_ready_o       (record_ready),
      .rec_data_i        (record),
      .out_shift_i       (out_shift),
      .out_data_o        (pack_data),
      .out_last_o        (pack_last),
      .out_valid_o       (pack_valid),
      .out_ready_i       (pack_ready),
      .out_row_end_o     (pack_row_end),
      .out_epoch_o       (pack_epoch),
      .credit_return_o   (credit_return),
      .pixel_done_o      (pixel_done),
      .pixel_done_epoch_o(pixel_done_epoch)
  );

  // SINOGRAM COMPRESSOR
  logic [1:0] compress;

  assign compress = {params[1].modes[MODE_COMPRESS], params[0].modes[MODE_COMPRESS]};

  pmd_compress #(
      .CFG(CFG)
  ) u_compress (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .in_valid_i       (pack_valid),
      .in_ready_o       (pack_ready),
      .in_data_i        (pack_data),
      .in_last_i        (pack_last),
      .in_row_end_i     (pack_row_end),
      .in_epoch_i       (pack_epoch),
      .compress_i       (compress),
      .m_axis_tdata_o   (m_axis_tdata),
      .m_axis_tlast_o   (m_axis_tlast),
      .m_axis_tvalid_o  (m_axis_tvalid),
      .m_axis_tready_i  (m_axis_tready),
      .pixels_sent_o    (pixels_sent),
      .compress_view_o  (compress_view),
      .compress_length_o(compress_length)
  );

  // CALIBRATION LOADER
  pmd_cal_loader #(
      .CFG          (CFG),
      .ADDR_W       (ADDR_W),
      .ID_W         (ID_W),
      .table_write_t(table_write_t)
  ) u_cal_loader (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .m_axi_arid_o       (m_axi_arid),
      .m_axi_araddr_o     (m_axi_araddr),
      .m_axi_arlen_o      (m_axi_arlen),
      .m_axi_arsize_o     (m_axi_arsize),
      .m_axi_arburst_o    (m_axi_arburst),
      .m_axi_arcache_o    (m_axi_arcache),
      .m_axi_arprot_o     (m_axi_arprot),
      .m_axi_arvalid_o    (m_axi_arvalid),
      .m_axi_arready_i    (m_axi_arready),
      .m_axi_rid_i        (m_axi_rid),
      .m_axi_rdata_i      (m_axi_rdata),
      .m_axi_rresp_i      (m_axi_rresp),
      .m_axi_rlast_i      (m_axi_rlast),
      .m_axi_rvalid_i     (m_axi_rvalid),
      .m_axi_rready_o     (m_axi_rready),
      .start_i            (load_start),
      .desc_base_i        (desc_base),
      .desc_count_i       (desc_count),
      .degree_i           (staged_params.degree),
      .pileup_i           (staged_params.modes[MODE_PILEUP]),
      .binning_i          (staged_params.modes[MODE_BINNING]),
      .active_binning_i   (params[active_epoch].modes[MODE_BINNING]),
      .quiesce_i          (quiesce),
      .active_select_i    (select[active_epoch]),
      .active_mask_i      (group_mask[active_epoch]),
      .calibrated_i       (calibrated),
      .hold_request_o     (hold_request),
      .hold_granted_i     (hold_granted),
      .table_write_valid_o(table_write_valid),
      .table_write_o      (table_write),
      .busy_o             (load_busy),
      .done_o             (load_done),
      .error_o            (load_error),
      .error_code_o       (load_error_code),
      .error_index_o      (load_error_index),
      .lost_o             (load_lost),
      .tables_o           (load_tables),
      .map_mask_valid_o   (load_map_mask_valid),
      .map_mask_o         (load_map_mask),
      .loaded_o           (loaded)
  );

  // VIEW SEQUENCER
  pmd_view_seq #(
      .CFG       (CFG),
      .gain_set_t(gain_set_t)
  ) u_view_seq (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_n),
      .load_request_i          (load_request),
      .staged_params_i         (staged_params),
      .staged_out_shift_i      (staged_out_shift),
      .staged_gains_i          (staged_gains),
      .load_start_o            (load_start),
      .load_busy_i             (load_busy),
      .load_done_i             (load_done),
      .load_error_i            (load_error),
      .load_lost_i             (load_lost),
      .load_tables_i           (load_tables),
      .load_map_mask_valid_i   (load_map_mask_valid),
      .load_map_mask_i         (load_map_mask),
      .hold_request_i          (hold_request),
      .hold_granted_o          (hold_granted),
      .header_accept_i         (header_accept),
      .view_active_i           (view_active),
      .header_epoch_o          (header_epoch),
      .header_new_calibration_o(header_new_calibration),
      .header_drift_clear_o    (header_drift_clear),
      .hold_header_o           (hold_header),
      .pixel_in_i              (raw_valid & raw_ready),
      .pixel_in_epoch_i        (raw_pixel.tag.epoch),
      .pixel_out_i             (pixel_done),
      .pixel_out_epoch_i       (pixel_done_epoch),
      .pixel_merge_i           (merge_valid),
      .pixel_merge_epoch_i     (merge_epoch),
      .pixel_merge_delta_i     (merge_delta),
      .params_o                (params),
      .select_o                (select),
      .out_shift_o             (out_shift),
      .gains_o                 (gains),
      .group_mask_o            (group_mask),
      .active_epoch_o          (active_epoch),
      .calibrated_o            (calibrated),
      .commit_pending_o        (commit_pending),
      .start_held_o            (start_held),
      .in_flight_o             (in_flight),
      .ev_commit_o             (ev_commit)
  );

  // STATISTICS
  pmd_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .beat_i           (pack_valid & pack_ready),
      .beat_last_i      (pack_last),
      .beat_data_i      (pack_data),
      .pixels_sent_i    (pixels_sent),
      .ev_view_i        (ev_view),
      .ev_orphan_i      (ev_orphan),
      .ev_cut_i         (ev_cut),
      .ev_gap_i         (ev_gap),
      .ev_truncated_i   (ev_truncated),
      .stat_view_o      (stat_view),
      .stat_summary_o   (stat_summary),
      .stat_flag_count_o(stat_flag_count),
      .stat_min_o       (stat_min),
      .stat_max_o       (stat_max),
      .counters_o       (counters)
  );

  // REGISTERS
  pmd_regs #(
      .CFG       (CFG),
      .gain_set_t(gain_set_t)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .paddr_i           (s_apb_paddr),
      .psel_i            (s_apb_psel),
      .penable_i         (s_apb_penable),
      .pwrite_i          (s_apb_pwrite),
      .pwdata_i          (s_apb_pwdata),
      .pstrb_i           (s_apb_pstrb),
      .pprot_i           (s_apb_pprot),
      .prdata_o          (s_apb_prdata),
      .pready_o          (s_apb_pready),
      .pslverr_o         (s_apb_pslverr),
      .enable_o          (enable),
      .pixels_per_view_o (pixels_per_view),
      .row_pixels_o      (row_pixels),
      .close_timeout_o   (close_timeout),
      .staged_params_o   (staged_params),
      .staged_out_shift_o(staged_out_shift),
      .staged_gains_o    (staged_gains),
      .desc_base_o       (desc_base),
      .desc_count_o      (desc_count),
      .quiesce_o         (quiesce),
      .load_request_o    (load_request),
      .calibrated_i      (calibrated),
      .active_epoch_i    (active_epoch),
      .active_degree_i   (params[active_epoch].degree),
      .active_modes_i    (params[active_epoch].modes),
      .view_active_i     (view_active),
      .in_flight_i       (in_flight),
      .hold_header_i     (hold_header),
      .load_busy_i       (load_busy | start_held),
      .commit_pending_i  (commit_pending),
      .load_error_code_i (load_error_code),
      .load_error_index_i(load_error_index),
      .loaded_i          (loaded),
      .ev_load_done_i    (load_done),
      .ev_load_error_i   (load_error),
      .ev_commit_i       (ev_commit),
      .ev_truncated_i    (ev_truncated),
      .ev_overlong_i     (ev_overlong),
      .ev_orphan_i       (ev_orphan),
      .ev_gap_i          (ev_gap),
      .ev_flux_fault_i   (ev_flux_fault),
      .ev_row_wide_i     (ev_row_wide),
      .counters_i        (counters),
      .stat_view_i       (stat_view),
      .stat_summary_i    (stat_summary),
      .stat_flag_count_i (stat_flag_count),
      .stat_min_i        (stat_min),
      .stat_max_i        (stat_max),
      .drift_offset_i    (drift_offset),
      .drift_estimate_i  (drift_estimate),
      .compress_view_i   (compress_view),
      .compress_length_i (compress_length),
      .irq_o             (irq_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Issue to the packer's output handshake with that output never held, from the slowest lane,
  // one trailer and one beat for each credit ahead. The record of a view is present by then,
  // because the next header has closed the view before any of its pixels is issued.
  localparam int unsigned FETCH_MAX = 32'(times(rows(CFG), LANES));
  localparam int unsigned PROGRESS_BOUND = FETCH_MAX + (LANES << 2) + COEF_LATENCY + 7;

  logic [$clog2(LANES + LANES + 1)-1:0] lane_pixels_q;  // issued, result not yet at the packer
  logic [31:0] cycle_q;
  logic [31:0] stall_cycle_q;  // last cycle with the packer's output held
  logic stalled_q;
  logic [(LANES + LANES)-1:0][31:0] issue_cycle_q;
  logic [SEQ_W-1:0] issued_q;
  logic [SEQ_W-1:0] departed_q;
  logic [31:0] oldest_issue;

  assign oldest_issue = issue_cycle_q[departed_q];

  always_ff @(posedge clk_i) begin
    if (issue != '0) begin
      issue_cycle_q[issued_q] <= cycle_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lane_pixels_q <= '0;
      cycle_q       <= '0;
      stall_cycle_q <= '0;
      stalled_q     <= 1'b0;
      issued_q      <= '0;
      departed_q    <= '0;
    end else begin
      if ((issue != '0) && !result_valid) begin
        lane_pixels_q <= lane_pixels_q + 1'b1;
      end else if ((issue == '0) && result_valid) begin
        lane_pixels_q <= lane_pixels_q - 1'b1;
      end
      cycle_q <= cycle_q + 1'b1;
      if (pack_valid && !pack_ready) begin
        stall_cycle_q <= cycle_q;
        stalled_q     <= 1'b1;
      end
      if (issue != '0) begin
        issued_q <= issued_q + 1'b1;
      end
      if (pixel_done) begin
        departed_q <= departed_q + 1'b1;
      end
    end
  end

  credits_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      32'(u_distrib.credit_q) + 32'(lane_pixels_q) + $countones(
      u_out_pack.occupied_q
  ) + 32'(pack_valid && !pack_last) == LANES + LANES);

  pixel_progress :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      pixel_done && !(stalled_q && stall_cycle_q >= oldest_issue)
      |-> cycle_q - oldest_issue <= PROGRESS_BOUND);

  // Distributor input to the packer's output handshake, the sum of the distributor's
  // input-to-issue bound and the issue-to-beat bound above, with the packer's output never held
  // from the input handshake on.
  localparam int unsigned ENTERED_DEPTH = LANES << 2;  // holds the queue and every credit

  logic [ENTERED_DEPTH-1:0][31:0] input_cycle_q;
  logic [$clog2(ENTERED_DEPTH)-1:0] entered_q;
  logic [$clog2(ENTERED_DEPTH)-1:0] left_q;
  logic [31:0] oldest_input;

  assign oldest_input = input_cycle_q[left_q];

  always_ff @(posedge clk_i) begin
    if (clean_valid && clean_ready) begin
      input_cycle_q[entered_q] <= cycle_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      entered_q <= '0;
      left_q    <= '0;
    end else begin
      if (clean_valid && clean_ready) begin
        entered_q <= entered_q + 1'b1;
      end
      if (pixel_done) begin
        left_q <= left_q + 1'b1;
      end
    end
  end

  pixel_progress_from_input :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      pixel_done && !(stalled_q && stall_cycle_q >= oldest_input)
      |-> cycle_q - oldest_input <= u_distrib.ISSUE_WAIT_BOUND + PROGRESS_BOUND);

  // IN-FLIGHT ACCOUNTING
  // The counts of each epoch are split where the pixels are: handed to the count-rate
  // corrector and not yet taken by the binning unit, taken and not yet in a formed beat, and
  // beats past the binning unit that have not left the packer. A block absorbs its members that
  // are pixels of the view, 1 - merge_delta of them, so the view sequencer's count is the sum.
  logic raw_take;
  logic window_take;
  logic block_take;

  assign raw_take    = raw_valid && raw_ready;
  assign window_take = window_valid && window_ready;
  assign block_take  = block_valid && block_ready;

  merge_with_block :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      merge_valid == (block_take && block_pixel.binned))
  else $error("merge without a block beat, or a block beat without a merge");

  merge_of_block :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      merge_valid |-> merge_epoch == block_pixel.tag.epoch && merge_delta >= -3 && merge_delta <= 1)
  else
    $error(
        "merge of epoch %0d by %0d for a block of epoch %0d",
        merge_epoch,
        merge_delta,
        block_pixel.tag.epoch
    );

  for (genvar e = 0; e < 2; e++) begin : g_epoch_flight
    int   front_q;  // pixels handed on, not yet at the binning unit
    int   held_q;  // pixels taken by the binning unit, not yet in a formed beat
    int   back_q;  // beats past the binning unit
    int   absorbed;
    logic window_binned;
    int   owed_q;  // binned views with every pixel in the binning unit and blocks still to leave

    assign window_binned = params[e].modes[MODE_BINNING] && !window_pixel.tag.wide;

    always_comb begin
      absorbed = 0;
      if (block_take && block_pixel.tag.epoch == 1'(e)) begin
        absorbed = block_pixel.binned ? 1 - int'(merge_delta) : 1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        front_q <= 0;
        held_q  <= 0;
        back_q  <= 0;
        owed_q  <= 0;
      end else begin
        front_q <= front_q + int'(raw_take && raw_pixel.tag.epoch == 1'(e)) -
            int'(window_take && window_pixel.tag.epoch == 1'(e));
        held_q <= held_q + int'(window_take && window_pixel.tag.epoch == 1'(e)) - absorbed;
        back_q <= back_q + int'(block_take && block_pixel.tag.epoch == 1'(e)) -
            int'(pixel_done && pixel_done_epoch == 1'(e));
        owed_q <= owed_q + int'(window_take && window_pixel.tag.epoch == 1'(e) &&
            window_pixel.tag.view_last && window_binned) - int'(block_take &&
            block_pixel.tag.epoch == 1'(e) && block_pixel.binned && block_pixel.tag.view_last);
      end
    end

    in_flight_split :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        32'(u_view_seq.in_flight_q[e]) == front_q + held_q + back_q)
    else
      $error(
          "epoch %0d in flight %0d, pixels %0d + %0d + beats %0d",
          e,
          u_view_seq.in_flight_q[e],
          front_q,
          held_q,
          back_q
      );

    in_flight_parts_positive :
    assert property (@(posedge clk_i) disable iff (!rst_n) front_q >= 0 && held_q >= 0 && back_q >= 0)
    else $error("epoch %0d in-flight part below zero", e);

    // Blocks still to form after the view's last pixel may carry no count of their own, so the
    // count must not reach zero before they leave, or a table copy that they read could be
    // rewritten. Each such view keeps a pixel counted inside the binning unit until its last
    // block leaves it, which needs no latency of the stages after the unit.
    owed_blocks_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        owed_q >= 0 && (owed_q != 0 -> u_view_seq.in_flight_q[e] != '0))
    else $error("epoch %0d owes blocks with nothing in flight", e);

    owed_views_held :
    assert property (@(posedge clk_i) disable iff (!rst_n) held_q >= owed_q)
    else $error("epoch %0d holds %0d pixels for %0d views owing blocks", e, held_q, owed_q);
  end

  // The beats of each view leaving the binning unit absorb exactly the pixels that the view
  // brought in. The binning unit may take the next view's first pixels before the last blocks
  // of a view leave, so the counts are kept a view apart.
  int view_taken_q;  // pixels of the view entering the binning unit
  int view_absorbed_q;  // pixels absorbed by the beats of the view leaving it
  int view_absorbed;

  int unsigned view_pixels_q[$];  // pixel counts of the views between the two ends

  always_comb begin
    view_absorbed = block_pixel.tag.view_first ? 0 : view_absorbed_q;
    if (block_take) begin
      view_absorbed = view_absorbed + (block_pixel.binned ? 1 - int'(merge_delta) : 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      view_taken_q    <= 0;
      view_absorbed_q <= 0;
      view_pixels_q.delete();
    end else begin
      if (window_take) begin
        view_taken_q <= window_pixel.tag.view_last ? 0 : view_taken_q + 1;
        if (window_pixel.tag.view_last) begin
          view_pixels_q.push_back(view_taken_q + 1);
        end
      end
      if (block_take) begin
        view_absorbed_q <= view_absorbed;
        if (block_pixel.tag.view_last && view_pixels_q.size() != 0) begin
          void'(view_pixels_q.pop_front());
        end
      end
    end
  end

  view_pixels_absorbed :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      block_take && block_pixel.tag.view_last |->
      view_pixels_q.size() != 0 && view_absorbed == int'(view_pixels_q[0]))
  else $error("view left with %0d pixels absorbed", view_absorbed);

  // COMPRESSOR PORTS
  // Each view's mode is that of its epoch at its first beat from the packer. A view without
  // compression leaves m_axis exactly as the packer gave it, and a compressed view's trailer is
  // its plain trailer with COMPRESSED set, after data beats that end in the view field.
  localparam int unsigned AXIS_W = out_data_width(CFG);
  localparam int unsigned COMPRESSED_BIT = VIEW_W + 16 + SUM_COMPRESSED;
  localparam int unsigned FIELD_W = VIEW_FIELD_W / 2;
  localparam longint unsigned FIELD_BITS = 64'(VIEW_FIELD_W);
  localparam longint unsigned BEAT_BITS = 64'(AXIS_W);

  typedef struct packed {
    logic [AXIS_W-1:0]  data;
    logic               last;
    logic [FIELD_W-1:0] first_row;  // view field of a compressed trailer
    logic [FIELD_W-1:0] pixels;
  } expected_beat_t;

  logic                    pack_take;
  logic                    axis_take;
  logic                    view_open_q;  // first beat of the view at the packer's output taken
  logic                    view_compressed_q;
  logic                    view_compressed;
  int                      view_beats_q;  // pixel beats of that view taken
  int                      view_first_row_q;  // pixels up to its first row end, 0 before it
  int                      expected_pixels_sent;
  logic                    view_modes_q[$];  // mode of each view from its first beat to its trailer
  expected_beat_t          expected_q[$];  // plain beats and compressed trailers still to leave
  logic                    head_compressed;  // mode of the view at the head of m_axis
  logic                    compressed_trailer;
  int                      data_beats_q;  // data beats of the compressed view on m_axis
  logic [VIEW_FIELD_W-1:0] field_q;  // top bits of its last data beat
  int                      sent_beats_q;  // data beats of the last compressed view sent

  assign pack_take = pack_valid && pack_ready;
  assign axis_take = m_axis_tvalid && m_axis_tready;
  assign view_compressed = view_open_q ? view_compressed_q : compress[pack_epoch];
  assign compressed_trailer = axis_take && m_axis_tlast && head_compressed;

  always_comb begin
    head_compressed = (view_modes_q.size() != 0) && view_modes_q[0];
    expected_pixels_sent = 0;
    if (pack_take && !view_compressed && !pack_last) begin
      expected_pixels_sent = 1;
    end else if (pack_take && view_compressed && pack_last) begin
      expected_pixels_sent = view_beats_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      view_open_q       <= 1'b0;
      view_compressed_q <= 1'b0;
      view_beats_q      <= 0;
      view_first_row_q  <= 0;
      data_beats_q      <= 0;
      field_q           <= '0;
      sent_beats_q      <= 0;
      view_modes_q.delete();
      expected_q.delete();
    end else begin
      if (pack_take) begin
        view_open_q       <= !pack_last;
        view_compressed_q <= view_compressed;
        view_beats_q      <= pack_last ? 0 : view_beats_q + 1;
        if (pack_last) begin
          view_first_row_q <= 0;
        end else if (pack_row_end && view_first_row_q == 0) begin
          view_first_row_q <= view_beats_q + 1;
        end
        if (!view_open_q) begin
          view_modes_q.push_back(view_compressed);
        end
        if (!view_compressed || pack_last) begin
          expected_q.push_back('{
              data: pack_data | (AXIS_W'(view_compressed) << COMPRESSED_BIT),
              last: pack_last,
              first_row: FIELD_W'(view_first_row_q),
              pixels: FIELD_W'(view_beats_q)
          });
        end
      end

      if (axis_take && view_modes_q.size() != 0) begin
        if (head_compressed && !m_axis_tlast) begin
          data_beats_q <= data_beats_q + 1;
          field_q      <= m_axis_tdata[AXIS_W-1-:VIEW_FIELD_W];
        end else if (expected_q.size() != 0) begin
          void'(expected_q.pop_front());
        end
        if (m_axis_tlast) begin
          data_beats_q <= 0;
          void'(view_modes_q.pop_front());
        end
        if (compressed_trailer) begin
          sent_beats_q <= data_beats_q;
        end
      end
    end
  end

  plain_trailer_clear :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      pack_valid && pack_last |-> !pack_data[COMPRESSED_BIT])
  else $error("trailer from the packer with COMPRESSED set");

  pixels_sent_counted :
  assert property (@(posedge clk_i) disable iff (!rst_n) int'(pixels_sent) == expected_pixels_sent)
  else $error("%0d pixels sent, %0d expected", pixels_sent, expected_pixels_sent);

  axis_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      axis_take |-> view_modes_q.size() != 0 && ((head_compressed && !m_axis_tlast) ||
      (expected_q.size() != 0 && m_axis_tdata == expected_q[0].data &&
      m_axis_tlast == expected_q[0].last)))
  else $error("m_axis beat %h (last %0d) not the one expected", m_axis_tdata, m_axis_tlast);

  view_field_of_view :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      compressed_trailer |-> data_beats_q != 0 && expected_q.size() != 0 &&
      field_q == {expected_q[0].first_row, expected_q[0].pixels})
  else $error("view field %h does not match the view", field_q);

  compress_status_update :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      compressed_trailer |=> compress_view == $past(m_axis_tdata[VIEW_W-1:0]) &&
      64'(compress_length) + FIELD_BITS + BEAT_BITS > 64'(sent_beats_q) * BEAT_BITS &&
      64'(compress_length) + FIELD_BITS <= 64'(sent_beats_q) * BEAT_BITS)
  else $error("COMPRESS_LENGTH %0d after %0d data beats", compress_length, sent_beats_q);

  compress_status_kept :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !compressed_trailer |=> $stable(compress_view) && $stable(compress_length))
  else $error("compression status changed without a compressed trailer");

  // TABLE OWNERSHIP
  function automatic logic select_of(pmd_select_t selects, pmd_table_e table_id);
    unique case (table_id)
      TABLE_RATE:   return selects.rate;
      TABLE_AIR:    return selects.air;
      TABLE_BAD:    return selects.bad;
      TABLE_MAP:    return selects.map;
      TABLE_PILEUP: return selects.pileup;
      default:      return 1'b0;
    endcase
  endfunction

  table_write_owned :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      table_write_valid && table_write.table_id != TABLE_COEF |->
      load_busy && !commit_pending &&
      table_write.copy != select_of(select[active_epoch], table_write.table_id));

  // Neither epoch that still has pixels in flight may see its copy of a table rewritten, and an
  // epoch that runs pile-up correction selects a loaded PILEUP copy.
  for (genvar e = 0; e < 2; e++) begin : g_epoch_tables
    logic live;

    assign live = (active_epoch == 1'(e)) || (u_view_seq.in_flight_q[e] != '0);

    table_write_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        table_write_valid && table_write.table_id != TABLE_COEF && live |->
        table_write.copy != select_of(select[e], table_write.table_id));

    pileup_copy_loaded :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        live && params[e].modes[MODE_PILEUP] |-> loaded[select[e].pileup].pileup);
  end

  // a pending commit that enables pile-up installs a loaded PILEUP copy
  pending_pileup_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      commit_pending && params[!active_epoch].modes[MODE_PILEUP] |->
      loaded[select[active_epoch].pileup ^ load_tables.pileup].pileup);

  live_group_write :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      table_write_valid && table_write.table_id == TABLE_COEF &&
      group_mask[active_epoch][table_write.addr[GROUP_W-1:0]] |->
      hold_request && !view_active && !in_flight);

  // DRIFT CLEAR
  // Each header's clear reaches the log unit on the first beat of its own view and on no other.
  logic drift_clears_q[$];  // clear of each view whose first beat has not reached the log unit

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      drift_clears_q.delete();
    end else begin
      if (header_accept) begin
        drift_clears_q.push_back(header_drift_clear);
      end
      if (block_take && block_pixel.tag.view_first && drift_clears_q.size() != 0) begin
        void'(drift_clears_q.pop_front());
      end
    end
  end

  drift_clear_first_beat :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      block_valid && block_pixel.drift_clear |-> block_pixel.tag.view_first)
  else $error("drift clear on beat %0d of a view", block_pixel.tag.index);

  drift_clear_of_header :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      block_take && block_pixel.tag.view_first |->
      drift_clears_q.size() != 0 && block_pixel.drift_clear == drift_clears_q[0])
  else $error("view's first beat carries drift clear %0d", block_pixel.drift_clear);

  // PASS DELAY
  // A pixel of a view with every mode but compression off that enters the empty neighbour unit,
  // with no pixel and no block still to form in the binning unit, is offered to the log unit
  // exactly LOG_PASS_DELAY cycles later. The log unit raises its ready only with a pixel offered,
  // so the delay is counted to TVALID. The binning unit numbers its beats again, so the tag's
  // sequence number is not compared.
  localparam int unsigned LOG_PASS_DELAY = 3;
  localparam logic [MODE_W-1:0] FRONT_MODES = ~(MODE_W'(1) << MODE_COMPRESS);

  logic corr_take;
  int   window_inside_q;  // pixels in the neighbour unit

  assign corr_take = corr_valid && corr_ready;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      window_inside_q <= 0;
    end else begin
      window_inside_q <= window_inside_q + int'(corr_take) - int'(window_take);
    end
  end

  log_pass_delay_exact :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      corr_take && (params[corr_pixel.tag.epoch].modes & FRONT_MODES) == '0 &&
      window_inside_q == 0 && g_epoch_flight[0].held_q == 0 && g_epoch_flight[1].held_q == 0 &&
      g_epoch_flight[0].owed_q == 0 && g_epoch_flight[1].owed_q == 0 |->
      ##1 !block_valid [* LOG_PASS_DELAY - 1] ##1 block_valid &&
      block_pixel.tag.index == $past(
      corr_pixel.tag.index, LOG_PASS_DELAY
  ) && block_pixel.tag.epoch == $past(
      corr_pixel.tag.epoch, LOG_PASS_DELAY
  ))
  else $error("pixel with every mode off reached the log unit late or early");
`endif

endmodule
