// Air-drift estimates of the reference columns and the offsets that a view subtracts.
module pmd_air_drift
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    // The reset also disables the assertions.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                                   update_valid_i,
    input logic        [clog2_min1(CFG.BINS)-1:0] update_bin_i,
    input logic signed [       DRIFT_VALUE_W-1:0] update_value_i,  // v of the bin
    input logic        [       DRIFT_SHIFT_W-1:0] update_shift_i,

    input  logic start_valid_i,
    input  logic start_clear_i,
    input  logic start_copy_i,
    output logic start_ready_o,

    output logic [CFG.BINS-1:0][   DRIFT_VALUE_W-1:0] offset_o,
    output logic [CFG.BINS-1:0][DRIFT_ESTIMATE_W-1:0] estimate_o
);

  // SIZES
  localparam int unsigned BINS = CFG.BINS;
  localparam int unsigned BIN_W = clog2_min1(BINS);
  localparam int unsigned DIFFERENCE_W = DRIFT_ESTIMATE_W + 1;  // (v << 16) - d, exact

  if (DRIFT_ESTIMATE_W != DRIFT_VALUE_W + DRIFT_EXTRA_W) begin : g_estimate_width
    $fatal(1, "drift estimate is not the value scaled by its extra fraction bits");
  end

  // STATE
  logic        [            BINS-1:0][DRIFT_ESTIMATE_W-1:0] estimate_q;
  logic        [            BINS-1:0][   DRIFT_VALUE_W-1:0] offset_q;
  logic                                                     start;

  // DIFFERENCE
  logic signed [DRIFT_ESTIMATE_W-1:0]                       scaled_value;
  logic signed [DRIFT_ESTIMATE_W-1:0]                       update_estimate;
  logic signed [    DIFFERENCE_W-1:0]                       difference;

  assign scaled_value    = {update_value_i, DRIFT_EXTRA_W'(0)};
  assign update_estimate = estimate_q[update_bin_i];
  assign difference      = DIFFERENCE_W'(scaled_value) - DIFFERENCE_W'(update_estimate);

  logic                            apply_q;
  logic        [        BIN_W-1:0] apply_bin_q;
  logic        [DRIFT_SHIFT_W-1:0] apply_shift_q;
  logic signed [ DIFFERENCE_W-1:0] difference_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q <= 1'b0;
    end else begin
      apply_q <= update_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_valid_i) begin
      apply_bin_q   <= update_bin_i;
      apply_shift_q <= update_shift_i;
      difference_q  <= difference;
    end
  end

  // APPLY
  // The new estimate lies between the old one and v << 16, so the sum fits the estimate width.
  logic signed [DRIFT_ESTIMATE_W-1:0] apply_estimate;
  logic signed [    DIFFERENCE_W-1:0] step;
  logic signed [    DIFFERENCE_W-1:0] sum;

  assign apply_estimate = estimate_q[apply_bin_q];
  assign step           = difference_q >>> apply_shift_q;
  assign sum            = DIFFERENCE_W'(apply_estimate) + step;

  // CLEAR AND COPY
  // A start waits while an update is being applied, so the two never write in the same cycle.
  assign start_ready_o  = !apply_q;
  assign start          = start_valid_i && start_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_q <= '0;
      offset_q   <= '0;
    end else begin
      if (start && start_clear_i) begin
        estimate_q <= '0;
      end else if (apply_q) begin
        estimate_q[apply_bin_q] <= sum[DRIFT_ESTIMATE_W-1:0];
      end
      if (start && start_copy_i) begin
        for (int unsigned b = 0; b < BINS; b++) begin
          offset_q[b] <= start_clear_i ? '0 : estimate_q[b][DRIFT_ESTIMATE_W-1-:DRIFT_VALUE_W];
        end
      end
    end
  end

  assign offset_o   = offset_q;
  assign estimate_o = estimate_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_update_bin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_valid_i |-> int'(update_bin_i) < int'(BINS))
  else $error("drift update of bin %0d", update_bin_i);

  a_update_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_valid_i |=> !(update_valid_i && update_bin_i == $past(
      update_bin_i
  )))
  else $error("two drift updates of bin %0d in consecutive cycles", update_bin_i);

  a_update_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(update_valid_i && start_valid_i))
  else $error("drift update and start in the same cycle");

  a_start_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid_i && !start_ready_o |=> start_valid_i && $stable(
      {start_clear_i, start_copy_i}
  ))
  else $error("drift start changed before its handshake");

  a_ready_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_valid_i |=> !start_ready_o)
  else $error("drift start ready while an update is unapplied");

  a_ready_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !update_valid_i |=> start_ready_o)
  else $error("drift start refused with no update unapplied");

  a_sum_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apply_q |-> sum[DIFFERENCE_W-1] == sum[DIFFERENCE_W-2])
  else $error("drift estimate of bin %0d overflows", apply_bin_q);

  a_offsets_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start && start_copy_i) |=> $stable(
      offset_q
  ))
  else $error("drift offsets changed without a copy");

  for (genvar b = 0; b < BINS; b++) begin : g_bin_checks
    logic signed [DRIFT_ESTIMATE_W-1:0] estimate;
    logic signed [DRIFT_ESTIMATE_W-1:0] scaled;
    logic signed [DRIFT_ESTIMATE_W-1:0] low;
    logic signed [DRIFT_ESTIMATE_W-1:0] high;

    assign estimate = estimate_q[b];
    assign scaled   = scaled_value;
    assign low      = (estimate < scaled) ? estimate : scaled;
    assign high     = (estimate < scaled) ? scaled : estimate;

    // An update moves the estimate toward v << 16 and never past it. The bounds are kept in
    // registers, because $past of combinational terms is sampled late on the coverage simulator.
    logic [1:0] bound_due_q;
    logic signed [DRIFT_ESTIMATE_W-1:0] low_q;
    logic signed [DRIFT_ESTIMATE_W-1:0] high_q;
    logic signed [DRIFT_ESTIMATE_W-1:0] low_due_q;
    logic signed [DRIFT_ESTIMATE_W-1:0] high_due_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bound_due_q <= '0;
      end else begin
        bound_due_q <= {bound_due_q[0], update_valid_i && update_bin_i == BIN_W'(b)};
      end
    end

    always_ff @(posedge clk_i) begin
      low_q      <= low;
      high_q     <= high;
      low_due_q  <= low_q;
      high_due_q <= high_q;
    end

    a_update_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     bound_due_q[1] |-> estimate >= low_due_q && estimate <= high_due_q)
    else $error("drift estimate of bin %0d left the range of its update", b);

    // The rule's value, taken from the estimate and the inputs of the update.
    logic signed [DRIFT_ESTIMATE_W-1:0] expected;
    logic signed [DRIFT_ESTIMATE_W-1:0] expected_q;

    assign expected = DRIFT_ESTIMATE_W'(DIFFERENCE_W'(estimate) +
        ((DIFFERENCE_W'(scaled) - DIFFERENCE_W'(estimate)) >>> update_shift_i));

    always_ff @(posedge clk_i) begin
      if (update_valid_i && update_bin_i == BIN_W'(b)) begin
        expected_q <= expected;
      end
    end

    a_update_exact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     bound_due_q[1] |-> estimate == expected_q)
    else $error("drift estimate of bin %0d is not the value of its update", b);

    a_update_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(apply_q && apply_bin_q == BIN_W'(b)) && !(start && start_clear_i)
                     |=> $stable(
        estimate_q[b]
    ))
    else $error("drift estimate of bin %0d changed without an update or clear", b);

    logic signed [DRIFT_VALUE_W-1:0] copy_value;
    logic                            copy_due_q;
    logic signed [DRIFT_VALUE_W-1:0] copy_value_q;

    assign copy_value = start_clear_i ? '0 : DRIFT_VALUE_W'(estimate >>> DRIFT_EXTRA_W);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_due_q <= 1'b0;
      end else begin
        copy_due_q <= start && start_copy_i;
      end
    end

    always_ff @(posedge clk_i) begin
      copy_value_q <= copy_value;
    end

    a_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     copy_due_q |-> offset_q[b] == copy_value_q)
    else $error("drift offset of bin %0d is not the estimate at the start", b);

    a_clear :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     start && start_clear_i |=> estimate_q[b] == '0)
    else $error("drift estimate of bin %0d not cleared at the start", b);
  end
`endif

endmodule
