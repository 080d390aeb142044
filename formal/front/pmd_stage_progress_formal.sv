// Environment and bounds shared by the progress harnesses of the front-end stages.
module pmd_stage_progress_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG            = PMD_CFG_DEFAULT,
    parameter type         tag_t          = logic,
    parameter int unsigned STALL_MAX      = 3,
    parameter int unsigned WAIT_BASE      = 1,
    parameter int unsigned WAIT_STALLS    = 1,
    parameter int unsigned LATENCY_BASE   = 6,
    parameter int unsigned LATENCY_STALLS = 3,
    parameter logic [2:0]  CHECKS         = 3'b111  // order, latency and input wait
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      in_valid_i,
    input  logic                      in_ready_i,
    input  tag_t                      in_tag_i,
    output logic [seq_width(CFG)-1:0] in_seq_o,      // seq of the next pixel offered
    input  logic                      out_valid_i,
    input  logic                      out_ready_i,
    input  logic [seq_width(CFG)-1:0] out_seq_i,
    input  logic                      watch_i,
    input  logic                      pause_valid_i, // age of pause_seq_i not counted
    input  logic [seq_width(CFG)-1:0] pause_seq_i
);

  localparam int unsigned SEQ_W = seq_width(CFG);
  localparam int unsigned AGE_W = 7;
  localparam int unsigned RUN_W = 4;

  // RESET
  // The solver takes this initial value as the first state, to hold reset in step 0 only.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // ENVIRONMENT
  // A pixel's tag is held until taken, and the stage downstream holds a valid pixel for at most
  // STALL_MAX cycles in a row.
  logic             in_taken;
  logic             out_taken;
  logic             in_waiting;
  logic             out_stalled;
  logic [SEQ_W-1:0] in_seq_q;
  logic             in_waiting_q;
  tag_t             in_tag_q;
  logic [RUN_W-1:0] stall_run_q;
  logic [AGE_W-1:0] wait_run_q;

  assign in_taken    = in_valid_i && in_ready_i;
  assign out_taken   = out_valid_i && out_ready_i;
  assign in_waiting  = in_valid_i && !in_ready_i;
  assign out_stalled = out_valid_i && !out_ready_i;
  assign in_seq_o    = in_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seq_q     <= '0;
      in_waiting_q <= 1'b0;
      in_tag_q     <= '0;
      stall_run_q  <= '0;
      wait_run_q   <= '0;
    end else begin
      if (in_taken) begin
        in_seq_q <= in_seq_q + 1'b1;
      end
      in_waiting_q <= in_waiting;
      in_tag_q     <= in_tag_i;
      stall_run_q  <= out_stalled ? stall_run_q + 1'b1 : '0;
      wait_run_q   <= in_waiting ? wait_run_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      if (in_waiting_q) begin
        assume (in_valid_i && in_tag_i == in_tag_q);
      end
      if (out_stalled) begin
        assume (32'(stall_run_q) < STALL_MAX);
      end
    end
  end

  // WATCHED PIXEL
  logic             watching_q;
  logic [SEQ_W-1:0] watched_seq_q;
  logic [AGE_W-1:0] age_q;
  logic [SEQ_W-1:0] out_seq_q;
  logic             watched_out;
  logic             watched_paused;

  assign watched_out    = watching_q && out_taken && out_seq_i == watched_seq_q;
  assign watched_paused = pause_valid_i && pause_seq_i == watched_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q    <= 1'b0;
      watched_seq_q <= '0;
      age_q         <= '0;
      out_seq_q     <= '0;
    end else begin
      if (out_taken) begin
        out_seq_q <= out_seq_q + 1'b1;
      end
      if (!watching_q) begin
        if (in_taken && watch_i) begin
          watching_q    <= 1'b1;
          watched_seq_q <= in_seq_q;
          age_q         <= '0;
        end
      end else begin
        if (!watched_paused) begin
          age_q <= age_q + 1'b1;
        end
        if (watched_out) begin
          watching_q <= 1'b0;
        end
      end
    end
  end

  // BOUNDS
  localparam logic [AGE_W-1:0] WAIT_BOUND = AGE_W'(WAIT_BASE + times(WAIT_STALLS, STALL_MAX));
  localparam logic [AGE_W-1:0] LATENCY_BOUND =
      AGE_W'(LATENCY_BASE + times(LATENCY_STALLS, STALL_MAX));

  // PROPERTIES
  always_comb begin
    if (rst_ni && started_q) begin
      if (CHECKS[0] && in_waiting) begin
        assert (wait_run_q < WAIT_BOUND);
      end
      if (CHECKS[1] && watching_q) begin
        assert (age_q < LATENCY_BOUND);
      end
      if (CHECKS[2] && out_taken) begin
        assert (out_seq_i == out_seq_q);
      end
    end
  end

  // REACHED CASES
  always_comb begin
    if (rst_ni && started_q) begin
      cover (in_waiting && wait_run_q == WAIT_BOUND - 1'b1);
      cover (watched_out && age_q == LATENCY_BOUND - 1'b1);
    end
  end

endmodule
