// Coefficient group valid bits with degree tags, and the group checks of a list.
module pmd_cal_groups
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // descriptor range
    input  logic [           7:0] first_i,
    input  logic [           8:0] end_i,
    input  logic                  live_check_i,
    input  logic [CFG.GROUPS-1:0] active_mask_i,
    output logic [CFG.GROUPS-1:0] range_o,
    output logic                  live_o,

    // valid bits
    input logic                list_start_i,
    input logic                clear_i,
    input logic                set_i,
    input logic                write_i,
    input logic [DEGREE_W-1:0] degree_i,

    // end of list
    input  logic [CFG.GROUPS-1:0] new_mask_i,
    output logic                  invalid_o
);

  localparam int unsigned GROUPS = CFG.GROUPS;

  logic [GROUPS-1:0]               ones;
  logic [GROUPS-1:0]               range_q;
  logic                            live_q;
  logic [GROUPS-1:0]               valid_q;
  logic [GROUPS-1:0][DEGREE_W-1:0] degree_q;
  logic [GROUPS-1:0]               touched_q;  // CRC matched in this pass
  logic [GROUPS-1:0]               usable;
  logic                            invalid_q;

  assign ones = '1;

  // RANGE AND LIVE CHECK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q <= '0;
      live_q  <= 1'b0;
    end else begin
      range_q <= (ones << first_i) & ~(ones << end_i);
      live_q  <= live_check_i && |(range_q & active_mask_i);
    end
  end

  // VALID BITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      degree_q  <= '0;
      touched_q <= '0;
    end else begin
      if (list_start_i) begin
        touched_q <= '0;
      end
      if (clear_i && write_i) begin
        valid_q <= valid_q & ~range_q;
      end
      if (set_i) begin
        touched_q <= touched_q | range_q;
        if (write_i) begin
          valid_q <= valid_q | range_q;
          for (int unsigned g = 0; g < GROUPS; g++) begin
            if (range_q[g]) begin
              degree_q[g] <= degree_i;
            end
          end
        end
      end
    end
  end

  // A group counts as usable in a verify pass once its CRC has matched, because
  // the write pass will load it with the same data.
  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      usable[g] = touched_q[g] || (valid_q[g] && degree_q[g] == degree_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      invalid_q <= 1'b0;
    end else begin
      invalid_q <= |(new_mask_i & ~usable);
    end
  end

  assign range_o   = range_q;
  assign live_o    = live_q;
  assign invalid_o = invalid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_clear_or_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(clear_i && set_i));

  a_set_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      set_i && write_i |=> (valid_q & range_q) == range_q);
`endif

endmodule
