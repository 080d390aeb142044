// Equivalence miter of the rate corrector against a mutated copy, with the top level's types.
module pmd_rate_corr_miter
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment, shared by both copies
    input logic in_valid_i,
    input logic [seq_width(CFG)+pixel_width(CFG)+4+FLAG_W-1:0] in_tag_i,
    input logic [FLUX_W-1:0] in_flux_i,
    input logic [CFG.BINS-1:0][COUNT_W-1:0] in_count_i,
    input logic out_ready_i,
    input pmd_params_t [1:0] params_i,
    input pmd_select_t [1:0] select_i,
    input logic table_write_valid_i,
    input logic [$bits(pmd_table_e)+1+table_addr_width(CFG)+table_data_width(CFG)-1:0] table_write_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam logic [1:0] OP_BIN = 2'd3;
  localparam int unsigned RATE_DEPTH = 4 * RATE_SEGMENTS;  // two copies of two words a segment

  raw_pixel_t   in_pixel;
  table_write_t table_write;

  assign in_pixel    = {in_tag_i, in_flux_i, in_count_i};
  assign table_write = table_write_i;

  // COPIES
  logic        gold_in_ready;
  logic        gold_out_valid;
  corr_pixel_t gold_out;
  logic        mutant_in_ready;
  logic        mutant_out_valid;
  corr_pixel_t mutant_out;

  pmd_rate_corr #(
      .CFG          (CFG),
      .raw_pixel_t  (raw_pixel_t),
      .corr_pixel_t (corr_pixel_t),
      .table_write_t(table_write_t)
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
      .select_i           (select_i),
      .table_write_valid_i(table_write_valid_i),
      .table_write_i      (table_write)
  );

  pmd_rate_corr_mutant #(
      .CFG          (CFG),
      .raw_pixel_t  (raw_pixel_t),
      .corr_pixel_t (corr_pixel_t),
      .table_write_t(table_write_t)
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

  `define PMD_CORRESPOND(expression) \
    if (first_q) assume (expression); \
    assert (expression);

  // STATE CORRESPONDENCE
  // The bin index and the starved flag it picks are free in a T1, T2 or idle slot, so they need
  // to agree only while their stage holds a bin product. Every other register agrees.
  always_comb begin
    `PMD_CORRESPOND(gold.phase_q == mutant.phase_q)
    `PMD_CORRESPOND(gold.current_q == mutant.current_q)
    `PMD_CORRESPOND(gold.live_q == mutant.live_q)
    `PMD_CORRESPOND(gold.context_q[0] == mutant.context_q[0])
    `PMD_CORRESPOND(gold.context_q[1] == mutant.context_q[1])
    `PMD_CORRESPOND(gold.starved_raw_q[0] == mutant.starved_raw_q[0])
    `PMD_CORRESPOND(gold.starved_raw_q[1] == mutant.starved_raw_q[1])
    `PMD_CORRESPOND(gold.saturated_q == mutant.saturated_q)
    `PMD_CORRESPOND(gold.total_q == mutant.total_q)
    `PMD_CORRESPOND(gold.shift_q == mutant.shift_q)
    `PMD_CORRESPOND(gold.copy_q == mutant.copy_q)
    `PMD_CORRESPOND(gold.dxf_q == mutant.dxf_q)
    `PMD_CORRESPOND(gold.rate_read_data == mutant.rate_read_data)
    `PMD_CORRESPOND(gold.operand_a_q == mutant.operand_a_q)
    `PMD_CORRESPOND(gold.operand_b_q == mutant.operand_b_q)
    `PMD_CORRESPOND(gold.operand_kind_q == mutant.operand_kind_q)
    `PMD_CORRESPOND(gold.operand_context_q == mutant.operand_context_q)
    `PMD_CORRESPOND(gold.product_q == mutant.product_q)
    `PMD_CORRESPOND(gold.product_kind_q == mutant.product_kind_q)
    `PMD_CORRESPOND(gold.product_context_q == mutant.product_context_q)
    `PMD_CORRESPOND(gold.addend_q == mutant.addend_q)
    `PMD_CORRESPOND(gold.gain_q == mutant.gain_q)
    `PMD_CORRESPOND(gold.assembly_q == mutant.assembly_q)
    `PMD_CORRESPOND(gold.assembly_done_q == mutant.assembly_done_q)
    `PMD_CORRESPOND(gold.out_q == mutant.out_q)
    `PMD_CORRESPOND(gold.out_valid_q == mutant.out_valid_q)
    `PMD_CORRESPOND(gold.operand_kind_q != OP_BIN || gold.operand_bin_q == mutant.operand_bin_q)
    `PMD_CORRESPOND(
        gold.operand_kind_q != OP_BIN || gold.operand_starved_q == mutant.operand_starved_q)
    `PMD_CORRESPOND(gold.product_kind_q != OP_BIN || gold.product_bin_q == mutant.product_bin_q)
    `PMD_CORRESPOND(
        gold.product_kind_q != OP_BIN || gold.product_starved_q == mutant.product_starved_q)
  end

  // rate table RAM, both copies
  for (genvar word = 0; word < RATE_DEPTH; word++) begin : g_rate_word
    always_comb begin
      `PMD_CORRESPOND(gold.u_rate_ram.g_array.mem[word] == mutant.u_rate_ram.g_array.mem[word])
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
