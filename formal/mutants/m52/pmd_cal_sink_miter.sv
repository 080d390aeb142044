// Miter of the calibration table sink against a mutated copy, with the top level's types.
module pmd_cal_sink_miter
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG    = PMD_CFG_DEFAULT,
    parameter int unsigned BEAT_W = 16  // wider than the loader's beat index at every build
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment, shared by both copies
    input logic                          restart_i,
    input logic [                   2:0] kind_i,
    input logic [  group_width(CFG)-1:0] first_i,
    input logic [   slot_width(CFG)-1:0] slot_last_i,
    input logic                          write_i,
    input pmd_select_t                   active_select_i,
    input logic                          beat_i,
    input logic [            BEAT_W-1:0] index_i,
    input logic [                  63:0] data_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  // outputs of one copy, in port order
  typedef struct packed {
    logic              map_error;
    logic [GROUPS-1:0] map_mask;
    logic              table_write_valid;
    table_write_t      table_write;
  } outputs_t;

  outputs_t gold_out;
  outputs_t mutant_out;

  // COPIES
  pmd_cal_sink #(
      .CFG          (CFG),
      .BEAT_W       (BEAT_W),
      .table_write_t(table_write_t)
  ) gold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .restart_i          (restart_i),
      .kind_i             (kind_i),
      .first_i            (first_i),
      .slot_last_i        (slot_last_i),
      .write_i            (write_i),
      .active_select_i    (active_select_i),
      .beat_i             (beat_i),
      .index_i            (index_i),
      .data_i             (data_i),
      .map_error_o        (gold_out.map_error),
      .map_mask_o         (gold_out.map_mask),
      .table_write_valid_o(gold_out.table_write_valid),
      .table_write_o      (gold_out.table_write)
  );

  pmd_cal_sink_mutant #(
      .CFG          (CFG),
      .BEAT_W       (BEAT_W),
      .table_write_t(table_write_t)
  ) mutant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .restart_i          (restart_i),
      .kind_i             (kind_i),
      .first_i            (first_i),
      .slot_last_i        (slot_last_i),
      .write_i            (write_i),
      .active_select_i    (active_select_i),
      .beat_i             (beat_i),
      .index_i            (index_i),
      .data_i             (data_i),
      .map_error_o        (mutant_out.map_error),
      .map_mask_o         (mutant_out.map_mask),
      .table_write_valid_o(mutant_out.table_write_valid),
      .table_write_o      (mutant_out.table_write)
  );

  // The copy bit selects a half of the RATE, AIR, BAD, MAP and PILEUP storage. A COEF write has
  // no copy, so its copy bit is left free here.
  function automatic logic has_copy(pmd_table_e table_id);
    return table_id inside {TABLE_RATE, TABLE_AIR, TABLE_BAD, TABLE_MAP, TABLE_PILEUP};
  endfunction

  // PROPERTIES
  // Both copies start from any pair of corresponding states, which covers every shared start
  // state and leaves the reset free.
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
  always_comb begin
    `PMD_CORRESPOND(gold.slot_q == mutant.slot_q)
    `PMD_CORRESPOND(gold.group_q == mutant.group_q)
    `PMD_CORRESPOND(gold.air_low_q == mutant.air_low_q)
    `PMD_CORRESPOND(gold.segment_q == mutant.segment_q)
    `PMD_CORRESPOND(gold.bin_q == mutant.bin_q)
    `PMD_CORRESPOND(gold.map_mask_q == mutant.map_mask_q)
    `PMD_CORRESPOND(gold.write_valid_q == mutant.write_valid_q)
    `PMD_CORRESPOND(gold.write_q.table_id == mutant.write_q.table_id)
    `PMD_CORRESPOND(gold.write_q.addr == mutant.write_q.addr)
    `PMD_CORRESPOND(gold.write_q.data == mutant.write_q.data)
    `PMD_CORRESPOND(!has_copy(gold.write_q.table_id) || gold.write_q.copy == mutant.write_q.copy)
  end

  `undef PMD_CORRESPOND

  // OUTPUTS
  always_comb begin
    assert (gold_out.map_error == mutant_out.map_error);
    assert (gold_out.map_mask == mutant_out.map_mask);
    assert (gold_out.table_write_valid == mutant_out.table_write_valid);
    assert (gold_out.table_write.table_id == mutant_out.table_write.table_id);
    assert (gold_out.table_write.addr == mutant_out.table_write.addr);
    assert (gold_out.table_write.data == mutant_out.table_write.data);
    assert (!has_copy(gold_out.table_write.table_id) ||
            gold_out.table_write.copy == mutant_out.table_write.copy);
  end

endmodule
