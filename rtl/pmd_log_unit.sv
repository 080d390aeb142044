// Natural log of a 32-bit count as unsigned Q5.20, or one signed product, one input a cycle.
module pmd_log_unit
  import pmd_pkg::*;
#(
    // The log widths are fixed, so no size here depends on the build.
    // verilator lint_off UNUSEDPARAM
    parameter pmd_cfg_t CFG   = PMD_CFG_DEFAULT,
    // verilator lint_on UNUSEDPARAM
    parameter type      tag_t = logic
) (
    input logic clk_i,
    // The reset also disables the assertions.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic advance_i,  // every stage moves when high

    input logic              in_valid_i,
    input logic [FLUX_W-1:0] in_value_i,
    input tag_t              in_tag_i,

    // The log of an entry of a block with 1 to 3 good members is raised by ln(4 / n). Any other
    // value adds nothing, which is the default for an instance without blocks.
    input logic [MEMBER_W-1:0] in_members_i = '0,

    // An entry with in_product_i set takes in_factor_i * in_gain_i instead of a log. The inputs
    // default to log entries, so that an instance without products may leave them open.
    input logic                     in_product_i = 1'b0,
    input logic signed [DIFF_W-1:0] in_factor_i = '0,
    input logic signed [GAIN_W-1:0] in_gain_i = '0,

    // entry that reaches the output on the next advance
    output logic                            next_valid_o,
    output tag_t                            next_tag_o,
    output logic signed [DIFF_W+GAIN_W-1:0] next_product_o, // when it is a product entry

    output logic             out_valid_o,
    output logic [LOG_W-1:0] out_value_o,
    output tag_t             out_tag_o
);

  // SIZES
  localparam int unsigned EXPONENT_W = $clog2(FLUX_W);
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned FRACTION_W = 16;
  localparam int unsigned BASE_W = LOG_FRAC_W;
  localparam int unsigned SLOPE_W = 12;
  localparam int unsigned FACTOR_W = DIFF_W;
  localparam int unsigned MULTIPLICAND_W = FRACTION_W + 1;
  localparam int unsigned PRODUCT_W = FACTOR_W + MULTIPLICAND_W;
  localparam int unsigned PRODUCT_KEEP_W = DIFF_W + GAIN_W;  // exact for a signed product
  localparam int unsigned LOG_PRODUCT_W = SLOPE_W + FRACTION_W;
  localparam int unsigned ROUND_SHIFT = 16;

  if (FACTOR_W <= SLOPE_W || MULTIPLICAND_W <= GAIN_W) begin : g_multiplier_narrow
    $fatal(1, "log unit multiplier narrower than its operands");
  end

  // STAGE 1: LEADING ONE AND NORMALIZING SHIFT
  logic [EXPONENT_W-1:0] leading_one;
  // The leading one and the bits below the fraction are dropped.
  // verilator lint_off UNUSEDSIGNAL
  logic [    FLUX_W-1:0] normalized;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    leading_one = '0;
    for (int unsigned b = 0; b < FLUX_W; b++) begin
      if (in_value_i[b]) begin
        leading_one = EXPONENT_W'(b);
      end
    end
  end

  // A zero input takes e = 0 and m = 0, which gives L = 0 like an input of one.
  assign normalized = in_value_i << (~leading_one);

  logic                         shift_valid_q;
  logic        [EXPONENT_W-1:0] shift_exponent_q;
  logic        [   INDEX_W-1:0] shift_index_q;
  logic        [FRACTION_W-1:0] shift_fraction_q;
  tag_t                         shift_tag_q;
  logic                         shift_product_q;
  logic        [  MEMBER_W-1:0] shift_members_q;
  logic signed [    DIFF_W-1:0] shift_factor_q;
  logic signed [    GAIN_W-1:0] shift_gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_valid_q <= 1'b0;
    end else if (advance_i) begin
      shift_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      shift_exponent_q <= leading_one;
      shift_index_q    <= normalized[FLUX_W-2-:INDEX_W];
      shift_fraction_q <= normalized[FLUX_W-2-INDEX_W-:FRACTION_W];
      shift_tag_q      <= in_tag_i;
      shift_product_q  <= in_product_i;
      shift_members_q  <= in_members_i;
      shift_factor_q   <= in_factor_i;
      shift_gain_q     <= in_gain_i;
    end
  end

  // STAGE 2: TABLE LOOKUP
  logic [ BASE_W-1:0] table_base;
  logic [SLOPE_W-1:0] table_slope;
  logic [  LOG_W-1:0] table_exponent_term;
  logic [  LOG_W-1:0] table_member_term;

  pmd_log_table u_table (
      .mantissa_i     (shift_index_q),
      .exponent_i     (shift_exponent_q),
      .members_i      (shift_members_q),
      .base_o         (table_base),
      .slope_o        (table_slope),
      .exponent_term_o(table_exponent_term),
      .member_term_o  (table_member_term)
  );

  logic                         lookup_valid_q;
  logic        [    BASE_W-1:0] lookup_base_q;
  logic        [   SLOPE_W-1:0] lookup_slope_q;
  logic        [     LOG_W-1:0] lookup_exponent_term_q;
  logic        [     LOG_W-1:0] lookup_member_term_q;
  logic        [FRACTION_W-1:0] lookup_fraction_q;
  tag_t                         lookup_tag_q;
  logic                         lookup_product_q;
  logic signed [    DIFF_W-1:0] lookup_factor_q;
  logic signed [    GAIN_W-1:0] lookup_gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
    end else if (advance_i) begin
      lookup_valid_q <= shift_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      lookup_base_q          <= table_base;
      lookup_slope_q         <= table_slope;
      lookup_exponent_term_q <= table_exponent_term;
      lookup_member_term_q   <= table_member_term;
      lookup_fraction_q      <= shift_fraction_q;
      lookup_tag_q           <= shift_tag_q;
      lookup_product_q       <= shift_product_q;
      lookup_factor_q        <= shift_factor_q;
      lookup_gain_q          <= shift_gain_q;
    end
  end

  // STAGE 3: INTERPOLATION OR SIGNED PRODUCT
  // The one multiplier takes the slope and fraction zero-extended, or the operands of a product
  // entry sign-extended.
  logic signed [      FACTOR_W-1:0] factor;
  logic signed [MULTIPLICAND_W-1:0] multiplicand;
  logic signed [     PRODUCT_W-1:0] product;

  always_comb begin
    if (lookup_product_q) begin
      factor       = lookup_factor_q;
      multiplicand = MULTIPLICAND_W'(lookup_gain_q);
    end else begin
      factor       = FACTOR_W'(lookup_slope_q);
      multiplicand = MULTIPLICAND_W'({1'b0, lookup_fraction_q});
    end
  end

  assign product = factor * multiplicand;

  logic                             multiply_valid_q;
  logic signed [PRODUCT_KEEP_W-1:0] multiply_product_q;
  logic        [         LOG_W-1:0] multiply_sum_q;
  tag_t                             multiply_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      multiply_valid_q <= 1'b0;
    end else if (advance_i) begin
      multiply_valid_q <= lookup_valid_q;
    end
  end

  // A log product is below 2^28, and a signed product of the operand widths fits the kept width.
  // The member term joins the table terms here, because this three-term sum is far shorter than
  // the multiplier beside it.
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      multiply_product_q <= product[PRODUCT_KEEP_W-1:0];
      multiply_sum_q     <= lookup_exponent_term_q + LOG_W'(lookup_base_q) + lookup_member_term_q;
      multiply_tag_q     <= lookup_tag_q;
    end
  end

  // STAGE 4: ROUNDED SUM
  // Only the bits above the rounding position are added.
  // verilator lint_off UNUSEDSIGNAL
  logic [LOG_PRODUCT_W-1:0] product_rounded;
  // verilator lint_on UNUSEDSIGNAL

  assign product_rounded = multiply_product_q[LOG_PRODUCT_W-1:0] +
      LOG_PRODUCT_W'(1 << (ROUND_SHIFT - 1));

  logic             out_valid_q;
  logic [LOG_W-1:0] out_value_q;
  tag_t             out_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance_i) begin
      out_valid_q <= multiply_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      out_value_q <= multiply_sum_q + LOG_W'(product_rounded[LOG_PRODUCT_W-1:ROUND_SHIFT]);
      out_tag_q   <= multiply_tag_q;
    end
  end

  assign next_valid_o   = multiply_valid_q;
  assign next_tag_o     = multiply_tag_q;
  assign next_product_o = multiply_product_q;
  assign out_valid_o    = out_valid_q;
  assign out_value_o    = out_value_q;
  assign out_tag_o      = out_tag_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off UNUSEDSIGNAL
  logic log_product_high;
  logic signed_product_high;
  // verilator lint_on UNUSEDSIGNAL
  logic [LOG_W:0] log_bound;

  // The rounded interpolation term is at most the slope.
  assign log_bound = (LOG_W + 1)'(lookup_exponent_term_q) + (LOG_W + 1)'(lookup_base_q) +
      (LOG_W + 1)'(lookup_member_term_q) + (LOG_W + 1)'(lookup_slope_q);
  assign log_product_high = |product[PRODUCT_W-1:LOG_PRODUCT_W];
  assign signed_product_high = product[PRODUCT_W-1:PRODUCT_KEEP_W-1] != '0 &&
      product[PRODUCT_W-1:PRODUCT_KEEP_W-1] != '1;

  a_product_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lookup_valid_q && !lookup_product_q |-> !log_product_high)
  else $error("log interpolation product overflows its kept width");

  a_signed_product_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lookup_valid_q && lookup_product_q |-> !signed_product_high)
  else $error("signed product overflows its kept width");

  a_log_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lookup_valid_q && !lookup_product_q |-> !log_bound[LOG_W])
  else $error("log with its member term overflows the log width");

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(out_valid_o))
  else $error("log output valid changed while held");

  a_output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i && out_valid_o |=> $stable(
      out_value_o
  ) && $stable(
      out_tag_o
  ))
  else $error("log output changed while held");

  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o))
  else $error("log output valid unknown");
`endif

endmodule
