// Free inputs, outputs and instance of the ingress, shared by its harnesses and its miter.

// The including module declares CFG and includes pmd_payload.svh before it uses the types.

`ifndef PMD_INGRESS_ENV_SVH
`define PMD_INGRESS_ENV_SVH

// free choices of the environment
`define PMD_INGRESS_INPUTS \
    input logic [CFG.BINS*pmd_pkg::COUNT_W-1:0] s_axis_tdata_i, \
    input logic                                 s_axis_tuser_i, \
    input logic                                 s_axis_tvalid_i, \
    input logic                                 admit_i, \
    input logic [  pmd_pkg::pixel_width(CFG):0] pixels_per_view_i, \
    input logic [  pmd_pkg::pixel_width(CFG):0] row_pixels_i, \
    input logic [       pmd_pkg::TIMEOUT_W-1:0] close_timeout_i, \
    input logic                                 header_epoch_i, \
    input logic                                 header_new_calibration_i, \
    input logic                                 header_row_modes_i, \
    input logic                                 header_drift_clear_i, \
    input logic [ pmd_pkg::DRIFT_COLUMNS_W-1:0] header_drift_left_i, \
    input logic [ pmd_pkg::DRIFT_COLUMNS_W-1:0] header_drift_right_i, \
    input logic                                 hold_header_i, \
    input logic                                 pix_ready_i, \
    input logic                                 rec_ready_i

// outputs of one ingress, in port order
`define PMD_INGRESS_OUTPUTS_T \
  typedef struct packed { \
    logic         s_axis_tready; \
    logic         header_accept; \
    logic         view_active; \
    logic         pix_valid; \
    raw_pixel_t   pix_data; \
    logic         rec_valid; \
    view_record_t rec_data; \
    logic [7:0]   events; \
  } ingress_outputs_t;

`define PMD_INGRESS_UNIT(unit, name, outputs) \
  unit #( \
      .CFG          (CFG), \
      .raw_pixel_t  (raw_pixel_t), \
      .view_record_t(view_record_t) \
  ) name ( \
      .clk_i                   (clk_i), \
      .rst_ni                  (rst_ni), \
      .s_axis_tdata_i          (s_axis_tdata_i), \
      .s_axis_tuser_i          (s_axis_tuser_i), \
      .s_axis_tvalid_i         (s_axis_tvalid_i), \
      .s_axis_tready_o         (outputs.s_axis_tready), \
      .admit_i                 (admit_i), \
      .pixels_per_view_i       (pixels_per_view_i), \
      .row_pixels_i            (row_pixels_i), \
      .close_timeout_i         (close_timeout_i), \
      .header_epoch_i          (header_epoch_i), \
      .header_new_calibration_i(header_new_calibration_i), \
      .header_row_modes_i      (header_row_modes_i), \
      .header_drift_clear_i    (header_drift_clear_i), \
      .header_drift_left_i     (header_drift_left_i), \
      .header_drift_right_i    (header_drift_right_i), \
      .hold_header_i           (hold_header_i), \
      .header_accept_o         (outputs.header_accept), \
      .view_active_o           (outputs.view_active), \
      .pix_valid_o             (outputs.pix_valid), \
      .pix_ready_i             (pix_ready_i), \
      .pix_data_o              (outputs.pix_data), \
      .rec_valid_o             (outputs.rec_valid), \
      .rec_ready_i             (rec_ready_i), \
      .rec_data_o              (outputs.rec_data), \
      .ev_view_o               (outputs.events[0]), \
      .ev_orphan_o             (outputs.events[1]), \
      .ev_cut_o                (outputs.events[2]), \
      .ev_gap_o                (outputs.events[3]), \
      .ev_truncated_o          (outputs.events[4]), \
      .ev_overlong_o           (outputs.events[5]), \
      .ev_flux_fault_o         (outputs.events[6]), \
      .ev_row_wide_o           (outputs.events[7]) \
  );

`endif
