// Equivalence miter of the ingress against a mutated copy, with the top level's types.
module pmd_ingress_miter
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment, shared by both copies
    input logic [CFG.BINS*COUNT_W-1:0] s_axis_tdata_i,
    input logic                        s_axis_tuser_i,
    input logic                        s_axis_tvalid_i,
    input logic                        admit_i,
    input logic [  pixel_width(CFG):0] pixels_per_view_i,
    input logic [  pixel_width(CFG):0] row_pixels_i,
    input logic [       TIMEOUT_W-1:0] close_timeout_i,
    input logic                        header_epoch_i,
    input logic                        header_new_calibration_i,
    input logic                        header_charge_sharing_i,
    input logic                        hold_header_i,
    input logic                        pix_ready_i,
    input logic                        rec_ready_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned EVENTS = 8;
  localparam int unsigned RECORDS = 4;

  // outputs of one copy, in port order
  typedef struct packed {
    logic              s_axis_tready;
    logic              header_accept;
    logic              view_active;
    logic              pix_valid;
    raw_pixel_t        pix_data;
    logic              rec_valid;
    view_record_t      rec_data;
    logic [EVENTS-1:0] events;
  } outputs_t;

  outputs_t gold_out;
  outputs_t mutant_out;

  // COPIES
  pmd_ingress #(
      .CFG          (CFG),
      .raw_pixel_t  (raw_pixel_t),
      .view_record_t(view_record_t)
  ) gold (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .s_axis_tdata_i          (s_axis_tdata_i),
      .s_axis_tuser_i          (s_axis_tuser_i),
      .s_axis_tvalid_i         (s_axis_tvalid_i),
      .s_axis_tready_o         (gold_out.s_axis_tready),
      .admit_i                 (admit_i),
      .pixels_per_view_i       (pixels_per_view_i),
      .row_pixels_i            (row_pixels_i),
      .close_timeout_i         (close_timeout_i),
      .header_epoch_i          (header_epoch_i),
      .header_new_calibration_i(header_new_calibration_i),
      .header_charge_sharing_i (header_charge_sharing_i),
      .hold_header_i           (hold_header_i),
      .header_accept_o         (gold_out.header_accept),
      .view_active_o           (gold_out.view_active),
      .pix_valid_o             (gold_out.pix_valid),
      .pix_ready_i             (pix_ready_i),
      .pix_data_o              (gold_out.pix_data),
      .rec_valid_o             (gold_out.rec_valid),
      .rec_ready_i             (rec_ready_i),
      .rec_data_o              (gold_out.rec_data),
      .ev_view_o               (gold_out.events[0]),
      .ev_orphan_o             (gold_out.events[1]),
      .ev_cut_o                (gold_out.events[2]),
      .ev_gap_o                (gold_out.events[3]),
      .ev_truncated_o          (gold_out.events[4]),
      .ev_overlong_o           (gold_out.events[5]),
      .ev_flux_fault_o         (gold_out.events[6]),
      .ev_row_wide_o           (gold_out.events[7])
  );

  pmd_ingress_mutant #(
      .CFG          (CFG),
      .raw_pixel_t  (raw_pixel_t),
      .view_record_t(view_record_t)
  ) mutant (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .s_axis_tdata_i          (s_axis_tdata_i),
      .s_axis_tuser_i          (s_axis_tuser_i),
      .s_axis_tvalid_i         (s_axis_tvalid_i),
      .s_axis_tready_o         (mutant_out.s_axis_tready),
      .admit_i                 (admit_i),
      .pixels_per_view_i       (pixels_per_view_i),
      .row_pixels_i            (row_pixels_i),
      .close_timeout_i         (close_timeout_i),
      .header_epoch_i          (header_epoch_i),
      .header_new_calibration_i(header_new_calibration_i),
      .header_charge_sharing_i (header_charge_sharing_i),
      .hold_header_i           (hold_header_i),
      .header_accept_o         (mutant_out.header_accept),
      .view_active_o           (mutant_out.view_active),
      .pix_valid_o             (mutant_out.pix_valid),
      .pix_ready_i             (pix_ready_i),
      .pix_data_o              (mutant_out.pix_data),
      .rec_valid_o             (mutant_out.rec_valid),
      .rec_ready_i             (rec_ready_i),
      .rec_data_o              (mutant_out.rec_data),
      .ev_view_o               (mutant_out.events[0]),
      .ev_orphan_o             (mutant_out.events[1]),
      .ev_cut_o                (mutant_out.events[2]),
      .ev_gap_o                (mutant_out.events[3]),
      .ev_truncated_o          (mutant_out.events[4]),
      .ev_overlong_o           (mutant_out.events[5]),
      .ev_flux_fault_o         (mutant_out.events[6]),
      .ev_row_wide_o           (mutant_out.events[7])
  );

  // PROPERTIES
  // Both copies start from any pair of corresponding states, which covers every shared start
  // state and leaves the reset free. Each register pair is a property of its own, so that the
  // solver can use each equality apart.
  // verilator lint_off PROCASSINIT
  // The proof needs a known first cycle, and this harness is never built.
  logic first_q = 1'b1;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  `define PMD_CORRESPOND(expression) \
    if (first_q) assume (expression); \
    assert (expression);

  // STATE CORRESPONDENCE
  // The flux fault flag is free while a two-beat header waits for its flux beat, because the
  // flux beat or its abort writes it again before the record can be pushed. Every other
  // register agrees, the event outputs included.
  always_comb begin
    `PMD_CORRESPOND(gold.view_open_q == mutant.view_open_q)
    `PMD_CORRESPOND(gold.flux_wait_q == mutant.flux_wait_q)
    `PMD_CORRESPOND(gold.closing_q == mutant.closing_q)
    `PMD_CORRESPOND(gold.view_active_q == mutant.view_active_q)
    `PMD_CORRESPOND(gold.seen_header_q == mutant.seen_header_q)
    `PMD_CORRESPOND(gold.view_q == mutant.view_q)
    `PMD_CORRESPOND(gold.flux_q == mutant.flux_q)
    `PMD_CORRESPOND(gold.epoch_q == mutant.epoch_q)
    `PMD_CORRESPOND(gold.remaining_q == mutant.remaining_q)
    `PMD_CORRESPOND(gold.index_q == mutant.index_q)
    `PMD_CORRESPOND(gold.column_q == mutant.column_q)
    `PMD_CORRESPOND(gold.row_last_q == mutant.row_last_q)
    `PMD_CORRESPOND(gold.received_q == mutant.received_q)
    `PMD_CORRESPOND(gold.truncated_q == mutant.truncated_q)
    `PMD_CORRESPOND(gold.overlong_q == mutant.overlong_q)
    `PMD_CORRESPOND(gold.gap_q == mutant.gap_q)
    `PMD_CORRESPOND(gold.flux_wait_q || gold.flux_fault_q == mutant.flux_fault_q)
    `PMD_CORRESPOND(gold.new_calibration_q == mutant.new_calibration_q)
    `PMD_CORRESPOND(gold.wide_q == mutant.wide_q)
    `PMD_CORRESPOND(gold.row_wide_q == mutant.row_wide_q)
    `PMD_CORRESPOND(gold.idle_count_q == mutant.idle_count_q)
    `PMD_CORRESPOND(gold.pix_valid_q == mutant.pix_valid_q)
    `PMD_CORRESPOND(gold.pix_data_q == mutant.pix_data_q)
    `PMD_CORRESPOND(gold.u_record_fifo.write_ptr_q == mutant.u_record_fifo.write_ptr_q)
    `PMD_CORRESPOND(gold.u_record_fifo.read_ptr_q == mutant.u_record_fifo.read_ptr_q)
    `PMD_CORRESPOND(gold.u_record_fifo.count_q == mutant.u_record_fifo.count_q)
    for (int r = 0; r < RECORDS; r++) begin
      `PMD_CORRESPOND(gold.u_record_fifo.entry_q[r] == mutant.u_record_fifo.entry_q[r])
    end
    `PMD_CORRESPOND(gold_out.events == mutant_out.events)
  end

  `undef PMD_CORRESPOND

  // OUTPUTS
  always_comb begin
    assert (gold_out == mutant_out);
  end

endmodule
