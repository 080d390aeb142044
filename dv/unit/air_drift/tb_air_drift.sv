// Air-drift unit with flat ports for cocotb.
module tb_air_drift
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // updates
    input logic                                   update_valid_i,
    input logic        [clog2_min1(CFG.BINS)-1:0] update_bin_i,
    input logic signed [       DRIFT_VALUE_W-1:0] update_value_i,
    input logic        [       DRIFT_SHIFT_W-1:0] update_shift_i,

    // first pixel of a view
    input  logic start_valid_i,
    input  logic start_clear_i,
    input  logic start_copy_i,
    output logic start_ready_o,

    // state, bin b at [W*b+W-1:W*b]
    output logic [   CFG.BINS*DRIFT_VALUE_W-1:0] offset_o,
    output logic [CFG.BINS*DRIFT_ESTIMATE_W-1:0] estimate_o
);

  logic [CFG.BINS-1:0][   DRIFT_VALUE_W-1:0] offset;
  logic [CFG.BINS-1:0][DRIFT_ESTIMATE_W-1:0] estimate;

  pmd_air_drift #(
      .CFG(CFG)
  ) u_air_drift (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .update_valid_i(update_valid_i),
      .update_bin_i  (update_bin_i),
      .update_value_i(update_value_i),
      .update_shift_i(update_shift_i),
      .start_valid_i (start_valid_i),
      .start_clear_i (start_clear_i),
      .start_copy_i  (start_copy_i),
      .start_ready_o (start_ready_o),
      .offset_o      (offset),
      .estimate_o    (estimate)
  );

  assign offset_o   = offset;
  assign estimate_o = estimate;

endmodule
