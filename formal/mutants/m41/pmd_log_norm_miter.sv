// Equivalence miter of the log stage against a copy whose log unit is mutated, with the top level's types.
module pmd_log_norm_miter
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG  = PMD_CFG_DEFAULT,
    parameter int unsigned IN_W = 1024  // at least a window pixel
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment, shared by both copies
    input logic in_valid_i,
    input logic [IN_W-1:0] in_data_i,
    input logic out_ready_i,
    input pmd_params_t [1:0] params_i,
    input logic [1:0][2*CFG.BINS*GAIN_W-1:0] gains_i,
    input pmd_select_t [1:0] select_i,
    input logic table_write_valid_i,
    input logic [$bits(pmd_table_e)+1+table_addr_width(CFG)+table_data_width(CFG)-1:0] table_write_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam logic [2:0] SLOT_BIN = 3'd2;
  localparam logic [2:0] SLOT_EDGE = 3'd3;
  localparam logic [2:0] SLOT_CORNER = 3'd4;

  window_pixel_t      in_pixel;
  gain_set_t    [1:0] gains;
  table_write_t       table_write;

  assign in_pixel    = window_pixel_t'(in_data_i[$bits(window_pixel_t)-1:0]);
  assign gains       = gains_i;
  assign table_write = table_write_i;

  if ($bits(window_pixel_t) > IN_W) begin : g_input_narrow
    $fatal(1, "miter input narrower than a window pixel");
  end

  // ENVIRONMENT
  // The register block refuses a FLUX_REF of 0, and the count-rate correction starves every bin
  // whose corrected count is 0, so the log unit meets a zero input only in a starved bin or in a
  // product slot.
  always_comb begin
    assume (params_i[0].flux_ref != '0);
    assume (params_i[1].flux_ref != '0);
    for (int unsigned b = 0; b < CFG.BINS; b++) begin
      assume (!in_valid_i || in_pixel.correct || in_pixel.count[b] != '0 || in_pixel.starved[b]);
    end
  end

  // COPIES
  logic        gold_in_ready;
  logic        gold_out_valid;
  line_pixel_t gold_out;
  logic        mutant_in_ready;
  logic        mutant_out_valid;
  line_pixel_t mutant_out;

  pmd_log_norm #(
      .CFG           (CFG),
      .window_pixel_t(window_pixel_t),
      .line_pixel_t  (line_pixel_t),
      .gain_set_t    (gain_set_t),
      .table_write_t (table_write_t)
  ) gold (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_valid_i         (in_valid_i),
      .in_ready_o         (gold_in_ready),
      .in_data_i          (in_pixel),
      .out_valid_o        (gold_out_valid),
      .out_ready_i        (out_ready_i),
      .out_data_o         (gold_out),
      .params_i           (params_i),
      .gains_i            (gains),
      .select_i           (select_i),
      .table_write_valid_i(table_write_valid_i),
      .table_write_i      (table_write)
  );

  pmd_log_norm_mutant #(
      .CFG           (CFG),
      .window_pixel_t(window_pixel_t),
      .line_pixel_t  (line_pixel_t),
      .gain_set_t    (gain_set_t),
      .table_write_t (table_write_t)
  ) mutant (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_valid_i         (in_valid_i),
      .in_ready_o         (mutant_in_ready),
      .in_data_i          (in_pixel),
      .out_valid_o        (mutant_out_valid),
      .out_ready_i        (out_ready_i),
      .out_data_o         (mutant_out),
      .params_i           (params_i),
      .gains_i            (gains),
      .select_i           (select_i),
      .table_write_valid_i(table_write_valid_i),
      .table_write_i      (table_write)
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

  // A slot whose log value is never read: a product, or a starved bin, which leaves as 0xFFFF.
  function automatic logic unread(logic [2:0] kind, logic starved);
    return kind == SLOT_EDGE || kind == SLOT_CORNER || (kind == SLOT_BIN && starved);
  endfunction

  `define PMD_CORRESPOND(expression) \
    if (first_q) assume (expression); \
    assert (expression);

  // STATE CORRESPONDENCE
  // The exponent of a zero input and the log values that follow from it are free while their
  // stage holds an invalid or unread slot. Every other register agrees, and in the original a
  // valid slot of the operand register that is read has a nonzero value.
  always_comb begin
    `PMD_CORRESPOND(gold.step_q == mutant.step_q)
    `PMD_CORRESPOND(gold.corner_flight_q == mutant.corner_flight_q)
    `PMD_CORRESPOND(gold.norm_select_q == mutant.norm_select_q)
    `PMD_CORRESPOND(gold.share_sum_q == mutant.share_sum_q)
    `PMD_CORRESPOND(gold.operand_valid_q == mutant.operand_valid_q)
    `PMD_CORRESPOND(gold.operand_q == mutant.operand_q)
    `PMD_CORRESPOND(gold.operand_slot_q == mutant.operand_slot_q)
    `PMD_CORRESPOND(gold.operand_product_q == mutant.operand_product_q)
    `PMD_CORRESPOND(gold.operand_factor_q == mutant.operand_factor_q)
    `PMD_CORRESPOND(gold.operand_gain_q == mutant.operand_gain_q)
    `PMD_CORRESPOND(gold.air_copy_q == mutant.air_copy_q)
    `PMD_CORRESPOND(gold.norm_q[0] == mutant.norm_q[0])
    `PMD_CORRESPOND(gold.norm_q[1] == mutant.norm_q[1])
    `PMD_CORRESPOND(gold.subtract_valid_q == mutant.subtract_valid_q)
    `PMD_CORRESPOND(gold.subtract_bin_q == mutant.subtract_bin_q)
    `PMD_CORRESPOND(gold.subtract_starved_q == mutant.subtract_starved_q)
    `PMD_CORRESPOND(gold.subtract_empty_q == mutant.subtract_empty_q)
    `PMD_CORRESPOND(gold.subtract_updating_q == mutant.subtract_updating_q)
    `PMD_CORRESPOND(gold.subtract_pixel_q == mutant.subtract_pixel_q)
    `PMD_CORRESPOND(!gold.subtract_valid_q || gold.subtract_starved_q ||
                    gold.subtract_level_q == mutant.subtract_level_q)
    `PMD_CORRESPOND(gold.pixel_open_q == mutant.pixel_open_q)
    `PMD_CORRESPOND(gold.start_pending_q == mutant.start_pending_q)
    `PMD_CORRESPOND(gold.start_tail_q == mutant.start_tail_q)
    `PMD_CORRESPOND(gold.start_clear_q == mutant.start_clear_q)
    `PMD_CORRESPOND(gold.start_copy_q == mutant.start_copy_q)
    `PMD_CORRESPOND(gold.u_air_drift.estimate_q == mutant.u_air_drift.estimate_q)
    `PMD_CORRESPOND(gold.u_air_drift.offset_q == mutant.u_air_drift.offset_q)
    `PMD_CORRESPOND(gold.u_air_drift.apply_q == mutant.u_air_drift.apply_q)
    `PMD_CORRESPOND(!gold.u_air_drift.apply_q ||
                    gold.u_air_drift.apply_bin_q == mutant.u_air_drift.apply_bin_q)
    `PMD_CORRESPOND(!gold.u_air_drift.apply_q ||
                    gold.u_air_drift.apply_shift_q == mutant.u_air_drift.apply_shift_q)
    `PMD_CORRESPOND(!gold.u_air_drift.apply_q ||
                    gold.u_air_drift.difference_q == mutant.u_air_drift.difference_q)
    `PMD_CORRESPOND(gold.assembly_q == mutant.assembly_q)
    `PMD_CORRESPOND(gold.empty_seen_q == mutant.empty_seen_q)
    `PMD_CORRESPOND(gold.out_valid_q == mutant.out_valid_q)
    `PMD_CORRESPOND(gold.out_data_q == mutant.out_data_q)
    `PMD_CORRESPOND(!gold.operand_valid_q ||
                    unread(gold.operand_slot_q.kind, gold.operand_slot_q.starved) ||
                    gold.operand_q != '0)

    `PMD_CORRESPOND(gold.u_log_unit.shift_valid_q == mutant.u_log_unit.shift_valid_q)
    `PMD_CORRESPOND(gold.u_log_unit.shift_index_q == mutant.u_log_unit.shift_index_q)
    `PMD_CORRESPOND(gold.u_log_unit.shift_fraction_q == mutant.u_log_unit.shift_fraction_q)
    `PMD_CORRESPOND(gold.u_log_unit.shift_tag_q == mutant.u_log_unit.shift_tag_q)
    `PMD_CORRESPOND(gold.u_log_unit.shift_product_q == mutant.u_log_unit.shift_product_q)
    `PMD_CORRESPOND(gold.u_log_unit.shift_members_q == mutant.u_log_unit.shift_members_q)
    `PMD_CORRESPOND(gold.u_log_unit.shift_factor_q == mutant.u_log_unit.shift_factor_q)
    `PMD_CORRESPOND(gold.u_log_unit.shift_gain_q == mutant.u_log_unit.shift_gain_q)
    `PMD_CORRESPOND(!gold.u_log_unit.shift_valid_q ||
                    unread(gold.u_log_unit.shift_tag_q.kind, gold.u_log_unit.shift_tag_q.starved) ||
                    gold.u_log_unit.shift_exponent_q == mutant.u_log_unit.shift_exponent_q)

    `PMD_CORRESPOND(gold.u_log_unit.lookup_valid_q == mutant.u_log_unit.lookup_valid_q)
    `PMD_CORRESPOND(gold.u_log_unit.lookup_base_q == mutant.u_log_unit.lookup_base_q)
    `PMD_CORRESPOND(gold.u_log_unit.lookup_slope_q == mutant.u_log_unit.lookup_slope_q)
    `PMD_CORRESPOND(gold.u_log_unit.lookup_fraction_q == mutant.u_log_unit.lookup_fraction_q)
    `PMD_CORRESPOND(gold.u_log_unit.lookup_tag_q == mutant.u_log_unit.lookup_tag_q)
    `PMD_CORRESPOND(gold.u_log_unit.lookup_product_q == mutant.u_log_unit.lookup_product_q)
    `PMD_CORRESPOND(gold.u_log_unit.lookup_member_term_q == mutant.u_log_unit.lookup_member_term_q)
    `PMD_CORRESPOND(gold.u_log_unit.lookup_factor_q == mutant.u_log_unit.lookup_factor_q)
    `PMD_CORRESPOND(gold.u_log_unit.lookup_gain_q == mutant.u_log_unit.lookup_gain_q)
    `PMD_CORRESPOND(!gold.u_log_unit.lookup_valid_q ||
                    unread(gold.u_log_unit.lookup_tag_q.kind, gold.u_log_unit.lookup_tag_q.starved) ||
                    gold.u_log_unit.lookup_exponent_term_q ==
                    mutant.u_log_unit.lookup_exponent_term_q)

    `PMD_CORRESPOND(gold.u_log_unit.multiply_valid_q == mutant.u_log_unit.multiply_valid_q)
    `PMD_CORRESPOND(gold.u_log_unit.multiply_product_q == mutant.u_log_unit.multiply_product_q)
    `PMD_CORRESPOND(gold.u_log_unit.multiply_tag_q == mutant.u_log_unit.multiply_tag_q)
    `PMD_CORRESPOND(!gold.u_log_unit.multiply_valid_q ||
                    unread(gold.u_log_unit.multiply_tag_q.kind,
                           gold.u_log_unit.multiply_tag_q.starved) ||
                    gold.u_log_unit.multiply_sum_q == mutant.u_log_unit.multiply_sum_q)

    `PMD_CORRESPOND(gold.u_log_unit.out_valid_q == mutant.u_log_unit.out_valid_q)
    `PMD_CORRESPOND(gold.u_log_unit.out_tag_q == mutant.u_log_unit.out_tag_q)
    `PMD_CORRESPOND(!gold.u_log_unit.out_valid_q ||
                    unread(gold.u_log_unit.out_tag_q.kind, gold.u_log_unit.out_tag_q.starved) ||
                    gold.u_log_unit.out_value_q == mutant.u_log_unit.out_value_q)
  end

  // air RAMs, both copies
  for (genvar c = 0; c < 2; c++) begin : g_air_copy
    always_comb begin
      `PMD_CORRESPOND(gold.g_air_copy[c].u_air_ram.rdata_o ==
                      mutant.g_air_copy[c].u_air_ram.rdata_o)
    end

    for (genvar word = 0; word < CFG.PIXELS_MAX; word++) begin : g_air_word
      always_comb begin
        `PMD_CORRESPOND(gold.g_air_copy[c].u_air_ram.g_array.mem[word] ==
                        mutant.g_air_copy[c].u_air_ram.g_array.mem[word])
      end
    end
  end

  `undef PMD_CORRESPOND

  // OUTPUTS
  always_comb begin
    assert (gold_in_ready == mutant_in_ready);
    assert (gold_out_valid == mutant_out_valid);
    assert (gold_out == mutant_out);
  end

endmodule
