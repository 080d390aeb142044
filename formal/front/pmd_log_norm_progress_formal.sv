// Formal harness: input wait and latency of the log and normalization stage.
module pmd_log_norm_progress_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG       = PMD_CFG_DEFAULT,
    parameter int unsigned STALL_MAX = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                                            in_valid_i,
    input logic        [pixel_width(CFG)+4+FLAG_W-1:0]     in_tag_i,  // all of the tag but seq
    input logic        [                FLUX_W-1:0]        in_flux_i,
    input logic        [              CFG.BINS-1:0]        in_starved_i,
    input logic        [              CFG.BINS-1:0][CORR_W-1:0] in_count_i,
    input logic                                            out_ready_i,
    input pmd_params_t [                       1:0]        params_i,
    input pmd_select_t [                       1:0]        select_i,
    input logic                                            table_write_valid_i,
    input logic [$bits(pmd_table_e)+1+table_addr_width(CFG)+table_data_width(CFG)-1:0] table_write_i,
    input logic                                            watch_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned AGE_W = 7;
  localparam int unsigned RUN_W = 4;
  localparam int unsigned WAIT_BASE = 1;
  localparam int unsigned WAIT_STALLS = 2;
  localparam int unsigned LATENCY_BASE = 3;
  localparam int unsigned LATENCY_STALLS = 4;

  // RESET
  // The solver takes this initial value as the first state, to hold reset in step 0 only.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // DESIGN UNDER PROOF
  corr_pixel_t  in_pixel;
  table_write_t table_write;
  logic         in_ready;
  logic         out_valid;
  line_pixel_t  out_pixel;
  logic [SEQ_W-1:0] in_seq_q;

  assign table_write = table_write_i;

  always_comb begin
    in_pixel         = '0;
    in_pixel.tag     = {in_seq_q, in_tag_i};
    in_pixel.flux    = in_flux_i;
    in_pixel.starved = in_starved_i;
    in_pixel.count   = in_count_i;
  end

  pmd_log_norm #(
      .CFG          (CFG),
      .corr_pixel_t (corr_pixel_t),
      .line_pixel_t (line_pixel_t),
      .table_write_t(table_write_t)
  ) u_log_norm (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_valid_i         (in_valid_i),
      .in_ready_o         (in_ready),
      .in_data_i          (in_pixel),
      .out_valid_o        (out_valid),
      .out_ready_i        (out_ready_i),
      .out_data_o         (out_pixel),
      .params_i           (params_i),
      .select_i           (select_i),
      .table_write_valid_i(table_write_valid_i),
      .table_write_i      (table_write)
  );

  // ENVIRONMENT
  // A pixel is held with its data until taken, and the stage downstream holds a valid pixel for
  // at most STALL_MAX cycles in a row.
  logic             in_taken;
  logic             out_taken;
  logic             in_waiting;
  logic             out_stalled;
  logic             in_waiting_q;
  tag_t             in_tag_q;
  logic [RUN_W-1:0] stall_run_q;
  logic [AGE_W-1:0] wait_run_q;

  assign in_taken    = in_valid_i && in_ready;
  assign out_taken   = out_valid && out_ready_i;
  assign in_waiting  = in_valid_i && !in_ready;
  assign out_stalled = out_valid && !out_ready_i;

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
      in_tag_q     <= in_pixel.tag;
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
        assume (in_valid_i && in_pixel.tag == in_tag_q);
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

  assign watched_out = watching_q && out_taken && out_pixel.tag.seq == watched_seq_q;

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
        age_q <= age_q + 1'b1;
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
      if (in_waiting) begin
        assert (wait_run_q < WAIT_BOUND);
      end
      if (watching_q) begin
        assert (age_q < LATENCY_BOUND);
      end
      if (out_taken) begin
        assert (out_pixel.tag.seq == out_seq_q);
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
