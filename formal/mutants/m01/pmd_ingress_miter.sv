// Equivalence miter of the ingress against a mutated copy, with the top level's types.
`include "pmd_ingress_env.svh"

module pmd_ingress_miter
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment, shared by both copies
    `PMD_INGRESS_INPUTS
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned RECORDS = 4;

  `PMD_INGRESS_OUTPUTS_T

  ingress_outputs_t gold_out;
  ingress_outputs_t mutant_out;

  // COPIES
  `PMD_INGRESS_UNIT(pmd_ingress, gold, gold_out)

  `PMD_INGRESS_UNIT(pmd_ingress_mutant, mutant, mutant_out)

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
    `PMD_CORRESPOND(gold.row_pixels_q == mutant.row_pixels_q)
    `PMD_CORRESPOND(gold.row_wide_q == mutant.row_wide_q)
    `PMD_CORRESPOND(gold.drift_clear_q == mutant.drift_clear_q)
    `PMD_CORRESPOND(gold.drift_left_q == mutant.drift_left_q)
    `PMD_CORRESPOND(gold.drift_right_q == mutant.drift_right_q)
    `PMD_CORRESPOND(gold.left_column_q == mutant.left_column_q)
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
