// Flop-based FIFO with valid/ready on both sides.
module pmd_fifo #(
    parameter type         data_t = logic,
    parameter int unsigned DEPTH  = 4
) (
    input  logic  clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input  logic  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic  in_valid_i,
    output logic  in_ready_o,
    input  data_t in_data_i,
    output logic  out_valid_o,
    input  logic  out_ready_i,
    output data_t out_data_o
);

  localparam int unsigned PTR_W = pmd_pkg::clog2_min1(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);

  // STORAGE
  data_t               entry_q     [DEPTH];
  logic  [  PTR_W-1:0] write_ptr_q;
  logic  [  PTR_W-1:0] read_ptr_q;
  logic  [COUNT_W-1:0] count_q;
  logic                push;
  logic                pop;

  assign in_ready_o = (count_q != COUNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = entry_q[read_ptr_q];

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[write_ptr_q] <= in_data_i;
    end
  end

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH)
  else $error("count %0d above depth", count_q);

  pointers_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(write_ptr_q) < DEPTH && 32'(read_ptr_q) < DEPTH)
  else $error("pointer out of range");

  never_written_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q < COUNT_W'(DEPTH))
  else $error("write into a full FIFO");

  never_read_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0)
  else $error("read from an empty FIFO");

  output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("output changed while stalled");
`endif

endmodule
