// Reset synchronizer: asserts asynchronously and releases two clocks after rst_ni rises.
module pmd_reset_sync (
    input  logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The release assertion samples rst_ni, and no logic does.
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  release_after_two :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni, 1) && $past(rst_ni, 2))
  else $error("reset released early");
`endif

endmodule
