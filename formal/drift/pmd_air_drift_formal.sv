// Formal harness: estimates, clears and copies of the air-drift unit against a model of the rule.
module pmd_air_drift_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   update_valid_i,
    input logic        [clog2_min1(CFG.BINS)-1:0] update_bin_i,
    input logic signed [       DRIFT_VALUE_W-1:0] update_value_i,
    input logic        [       DRIFT_SHIFT_W-1:0] update_shift_i,
    input logic                                   start_valid_i,
    input logic                                   start_clear_i,
    input logic                                   start_copy_i
);

  // SIZES
  localparam int unsigned BINS = CFG.BINS;
  localparam int unsigned BIN_W = clog2_min1(BINS);
  localparam int unsigned WIDE_W = DRIFT_ESTIMATE_W + 1;

  // DESIGN UNDER PROOF
  logic                                       start_ready;
  logic [BINS-1:0][   DRIFT_VALUE_W-1:0] offset;
  logic [BINS-1:0][DRIFT_ESTIMATE_W-1:0] estimate;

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
      .start_ready_o (start_ready),
      .offset_o      (offset),
      .estimate_o    (estimate)
  );

  // RESET
  // The solver takes this initial value as the first state, to hold reset in step 0 only.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // ENVIRONMENT
  // The rules that the log stage keeps at this boundary, each proved there.
  logic             update_q;
  logic [BIN_W-1:0] update_bin_q;
  logic             start_waiting_q;
  logic             start_clear_q;
  logic             start_copy_q;
  logic             start;

  assign start = start_valid_i && start_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_q        <= 1'b0;
      update_bin_q    <= '0;
      start_waiting_q <= 1'b0;
      start_clear_q   <= 1'b0;
      start_copy_q    <= 1'b0;
    end else begin
      update_q        <= update_valid_i;
      update_bin_q    <= update_bin_i;
      start_waiting_q <= start_valid_i && !start_ready;
      start_clear_q   <= start_clear_i;
      start_copy_q    <= start_copy_i;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      if (update_valid_i) begin
        assume (32'(update_bin_i) < BINS);
        assume (!start_valid_i);
      end
      if (update_valid_i && update_q) begin
        assume (update_bin_i != update_bin_q);
      end
      if (start_waiting_q) begin
        assume (start_valid_i && start_clear_i == start_clear_q && start_copy_i == start_copy_q);
      end
    end
  end

  // MODEL
  // d = d + (((v << 16) - d) >>> DRIFT.SHIFT), taken at the update. The start clears d, then
  // copies o = d >>> 16.
  function automatic logic signed [WIDE_W-1:0] next_estimate(
      logic signed [DRIFT_ESTIMATE_W-1:0] old_estimate, logic signed [DRIFT_VALUE_W-1:0] value,
      logic [DRIFT_SHIFT_W-1:0] shift);
    logic signed [WIDE_W-1:0] error;
    error = (WIDE_W'(value) <<< DRIFT_EXTRA_W) - WIDE_W'(old_estimate);
    return WIDE_W'(old_estimate) + (error >>> shift);
  endfunction

  logic signed [BINS-1:0][DRIFT_ESTIMATE_W-1:0] model_q;
  logic signed [BINS-1:0][   DRIFT_VALUE_W-1:0] model_offset_q;
  logic signed [DRIFT_ESTIMATE_W-1:0]           before_q;  // bin in flight, before its update
  logic signed [          WIDE_W-1:0]           model_next;

  assign model_next = next_estimate(model_q[update_bin_i], update_value_i, update_shift_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q        <= '0;
      model_offset_q <= '0;
      before_q       <= '0;
    end else begin
      if (start && start_clear_i) begin
        model_q <= '0;
      end else if (update_valid_i) begin
        model_q[update_bin_i] <= model_next[DRIFT_ESTIMATE_W-1:0];
      end
      if (update_valid_i) begin
        before_q <= model_q[update_bin_i];
      end
      if (start && start_copy_i) begin
        for (int unsigned b = 0; b < BINS; b++) begin
          model_offset_q[b] <= start_clear_i ? '0 :
              DRIFT_VALUE_W'(model_q[b] >>> DRIFT_EXTRA_W);
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni && started_q) begin
      // the rule's estimate always fits
      if (update_valid_i) begin
        assert (model_next[WIDE_W-1] == model_next[WIDE_W-2]);
      end

      // an update is in the estimate one cycle after it is handed over, and not before
      for (int unsigned b = 0; b < BINS; b++) begin
        if (update_q && update_bin_q == BIN_W'(b)) begin
          assert (estimate[b] == before_q);
        end else begin
          assert (estimate[b] == model_q[b]);
        end
      end

      // a start is taken exactly when no update is unapplied
      assert (start_ready == !update_q);

      // offsets change only at a copy and then hold the estimates after every earlier update
      for (int unsigned b = 0; b < BINS; b++) begin
        assert (offset[b] == model_offset_q[b]);
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (rst_ni && started_q) begin
      cover (start && start_copy_i && !start_clear_i && model_offset_q[0] != '0 &&
             model_q[0] != '0 && offset[1] != '0);
      cover (start_waiting_q && start && start_clear_i && start_copy_i);
      cover (update_valid_i && update_shift_i == '0 && update_value_i < 0);
    end
  end

endmodule
