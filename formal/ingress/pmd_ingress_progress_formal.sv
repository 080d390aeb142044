// Formal harness: input wait of the ingress with its outputs stalled for a bounded time.
`include "pmd_ingress_env.svh"

module pmd_ingress_progress_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG       = PMD_CFG_DEFAULT,
    parameter int unsigned STALL_MAX = 3,
    parameter int unsigned GAP_BASE  = 2
) (
    input logic clk_i,
    input logic rst_ni,

    `PMD_INGRESS_INPUTS
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned DATA_W = BINS * COUNT_W;
  localparam int unsigned RUN_W = 6;
  localparam logic [PIX_W:0] PIXELS_MAX = (PIX_W + 1)'(CFG.PIXELS_MAX);

  // DESIGN UNDER PROOF
  // Only its handshakes take part in this proof.
  `PMD_INGRESS_OUTPUTS_T

  ingress_outputs_t dut;

  `PMD_INGRESS_UNIT(pmd_ingress, u_ingress, dut)

  // RESET
  // The solver takes this initial value as the first state, to hold reset in step 0 only.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // HANDSHAKES
  logic              beat_waiting;
  logic              beat_taken;
  logic              pixel_waiting;
  logic              handed_on;
  logic              pix_stalled;
  logic              rec_stalled;
  logic              counted;
  logic              beat_waiting_q;
  logic              tuser_q;
  logic [DATA_W-1:0] tdata_q;
  logic [ RUN_W-1:0] pix_stall_run_q;
  logic [ RUN_W-1:0] rec_stall_run_q;
  logic [ RUN_W-1:0] stall_max_q;  // longest run of either stall so far
  logic [ RUN_W-1:0] stall_seen;
  logic [ RUN_W-1:0] pixel_wait_q;
  logic [ RUN_W-1:0] gap_q;

  assign beat_waiting = s_axis_tvalid_i && !dut.s_axis_tready;
  assign beat_taken = s_axis_tvalid_i && dut.s_axis_tready;
  assign pixel_waiting = beat_waiting && admit_i && !s_axis_tuser_i;
  assign handed_on = dut.pix_valid && pix_ready_i;
  assign pix_stalled = dut.pix_valid && !pix_ready_i;
  assign rec_stalled = dut.rec_valid && !rec_ready_i;
  // a header under a hold is left out, because the hold is released by software
  assign counted = beat_waiting && admit_i && !(s_axis_tuser_i && hold_header_i);

  always_comb begin
    stall_seen = stall_max_q;
    if (pix_stalled && pix_stall_run_q >= stall_seen) begin
      stall_seen = pix_stall_run_q + 1'b1;
    end
    if (rec_stalled && rec_stall_run_q >= stall_seen) begin
      stall_seen = rec_stall_run_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_waiting_q  <= 1'b0;
      tuser_q         <= 1'b0;
      tdata_q         <= '0;
      pix_stall_run_q <= '0;
      rec_stall_run_q <= '0;
      stall_max_q     <= '0;
      pixel_wait_q    <= '0;
      gap_q           <= '0;
    end else begin
      beat_waiting_q  <= beat_waiting;
      tuser_q         <= s_axis_tuser_i;
      tdata_q         <= s_axis_tdata_i;
      pix_stall_run_q <= pix_stalled ? pix_stall_run_q + 1'b1 : '0;
      rec_stall_run_q <= rec_stalled ? rec_stall_run_q + 1'b1 : '0;
      stall_max_q     <= stall_seen;
      pixel_wait_q    <= pixel_waiting ? pixel_wait_q + 1'b1 : '0;
      if (!beat_waiting || !admit_i || handed_on) begin
        gap_q <= '0;
      end else if (counted) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // ENVIRONMENT
  // A beat is held with its data until it is taken, and the rate corrector and the packer each
  // stall a valid output for at most STALL_MAX cycles in a row. Every other input is free.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      if (beat_waiting_q) begin
        assume (s_axis_tvalid_i && s_axis_tuser_i == tuser_q && s_axis_tdata_i == tdata_q);
      end
      if (pix_stalled) begin
        assume (32'(pix_stall_run_q) < STALL_MAX);
      end
      if (rec_stalled) begin
        assume (32'(rec_stall_run_q) < STALL_MAX);
      end
    end
    assume (pixels_per_view_i >= 1 && pixels_per_view_i <= PIXELS_MAX);
    assume (row_pixels_i >= 1 && row_pixels_i <= PIXELS_MAX);
  end

  // BOUNDS
  localparam logic [RUN_W-1:0] PIXEL_WAIT_BOUND = RUN_W'(STALL_MAX);
  localparam logic [RUN_W-1:0] GAP_BOUND = RUN_W'(GAP_BASE + STALL_MAX);

  // PROPERTIES
  // A pixel beat waits only for the output register, and any beat waits at most GAP_BASE cycles
  // more than the longest stall so far for its handshake or for the next pixel or pad handed on.
  always_comb begin
    if (rst_ni && started_q) begin
      if (pixel_waiting) begin
        assert (pixel_wait_q < pix_stall_run_q + 1'b1);
        assert (pixel_wait_q < PIXEL_WAIT_BOUND);
      end
      if (counted && !handed_on) begin
        assert (gap_q < stall_seen + RUN_W'(GAP_BASE));
        assert (gap_q < GAP_BOUND);
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (rst_ni && started_q) begin
      cover (pixel_waiting && pixel_wait_q == PIXEL_WAIT_BOUND - 1'b1);
      cover (counted && !handed_on && gap_q == GAP_BOUND - 1'b1);
    end
  end

endmodule
