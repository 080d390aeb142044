// Input wait and pixel latency of an in-order valid/ready stage, checked in simulation only.
module pmd_progress_check #(
    parameter int unsigned WAIT_BASE      = 0,
    parameter int unsigned WAIT_STALLS    = 1,
    parameter int unsigned LATENCY_BASE   = 0,
    parameter int unsigned LATENCY_STALLS = 1,
    parameter int unsigned TRACK_DEPTH    = 8   // pixels inside the stage, at most
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic in_ready_i,
    input logic out_valid_i,
    input logic out_ready_i,
    input logic exempt_i     // cycle left out of the latency of the pixels inside
);

  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);

  // factor times value by repeated addition, since the factors are small and no multiply is wanted
  function automatic logic [31:0] scaled(int unsigned factor, logic [31:0] value);
    logic [31:0] sum;
    sum = '0;
    for (int unsigned step = 0; step < factor; step++) begin
      sum = sum + value;
    end
    return sum;
  endfunction

  // Both bounds grow with R, the longest run of output stall seen so far.
  logic                         in_take;
  logic                         out_take;
  logic                         out_stalled;
  logic [           31:0]       cycle_q;
  logic [           31:0]       exempt_total_q;
  logic [           31:0]       stall_run_q;
  logic [           31:0]       stall_max_q;
  logic [           31:0]       stall_seen;
  logic [           31:0]       wait_run_q;
  logic [           31:0]       wait_bound;
  logic [           31:0]       latency;
  logic [           31:0]       latency_bound;
  logic [TRACK_DEPTH-1:0][31:0] entry_cycle_q;
  logic [TRACK_DEPTH-1:0][31:0] entry_exempt_q;
  logic [    TRACK_W-1:0]       entered_q;
  logic [    TRACK_W-1:0]       departed_q;

  assign in_take = in_valid_i && in_ready_i;
  assign out_take = out_valid_i && out_ready_i;
  assign out_stalled = out_valid_i && !out_ready_i;
  assign stall_seen = (out_stalled && stall_run_q >= stall_max_q) ? stall_run_q + 1 : stall_max_q;
  assign wait_bound = 32'(WAIT_BASE) + scaled(WAIT_STALLS, stall_seen);
  assign latency_bound = 32'(LATENCY_BASE) + scaled(LATENCY_STALLS, stall_seen);
  assign latency = cycle_q - entry_cycle_q[departed_q] -
      (exempt_total_q - entry_exempt_q[departed_q]);

  // ENTRY RING
  // Pixels leave in order, so the entry cycle of the oldest one is at the departure index.
  always_ff @(posedge clk_i) begin
    if (in_take) begin
      entry_cycle_q[entered_q]  <= cycle_q;
      entry_exempt_q[entered_q] <= exempt_total_q + 32'(exempt_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q        <= '0;
      exempt_total_q <= '0;
      stall_run_q    <= '0;
      stall_max_q    <= '0;
      wait_run_q     <= '0;
      entered_q      <= '0;
      departed_q     <= '0;
    end else begin
      cycle_q        <= cycle_q + 1;
      exempt_total_q <= exempt_total_q + 32'(exempt_i);
      stall_run_q    <= out_stalled ? stall_run_q + 1 : '0;
      stall_max_q    <= stall_seen;
      wait_run_q     <= (in_valid_i && !in_ready_i) ? wait_run_q + 1 : '0;
      if (in_take) begin
        entered_q <= entered_q + 1'b1;
      end
      if (out_take) begin
        departed_q <= departed_q + 1'b1;
      end
    end
  end

  // ASSERTIONS
  input_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_i |-> wait_run_q < wait_bound)
  else $error("input held for %0d cycles with output stalls of %0d", wait_run_q + 1, stall_seen);

  latency_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_take |-> latency <= latency_bound)
  else $error("pixel left after more than %0d cycles", latency_bound);

  entries_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      TRACK_W'(entered_q - departed_q) != TRACK_W'(TRACK_DEPTH - 1) || !in_take)
  else $error("more pixels inside the stage than the check tracks");

endmodule
