// AXI4 read slave of the loader proofs, answering each burst in order with free timing and responses.
module pmd_axi_slave_formal #(
    parameter int unsigned DEPTH = 4  // bursts held, the loader's limit
) (
    input logic clk_i,
    input logic rst_ni,

    // address channel
    input logic       ar_take_i,  // ARVALID and ARREADY
    input logic [7:0] ar_len_i,

    // free choices
    input logic rvalid_wanted_i,

    // read data channel
    output logic rvalid_o,
    output logic rlast_o,

    // bookkeeping
    output logic [$clog2(DEPTH+1)-1:0] bursts_o,   // accepted, last beat not yet sent
    output logic [                8:0] owed_o,     // beats still to send
    output logic                       overflow_o
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned POINTER_W = $clog2(DEPTH);

  logic [DEPTH-1:0][3:0] length_q;  // ARLEN of each held burst
  logic [POINTER_W-1:0] head_q;
  logic [POINTER_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic [3:0] beat_q;  // beat of the head burst
  logic pop;

  // A beat is sent only for a burst accepted in an earlier cycle.
  assign rvalid_o = rvalid_wanted_i && (count_q != '0);
  assign rlast_o = rvalid_o && (beat_q == length_q[head_q]);
  assign pop = rlast_o;
  assign overflow_o = ar_take_i && !pop && (count_q == COUNT_W'(DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      beat_q   <= '0;
    end else begin
      if (ar_take_i) begin
        length_q[tail_q] <= ar_len_i[3:0];
        tail_q           <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
        beat_q <= '0;
      end else if (rvalid_o) begin
        beat_q <= beat_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(ar_take_i) - COUNT_W'(pop);
    end
  end

  // BEATS OWED
  always_comb begin
    owed_o = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (COUNT_W'(entry) < count_q) begin
        owed_o = owed_o + 9'(length_q[POINTER_W'(head_q+POINTER_W'(entry))]) + 9'd1;
      end
    end
    if (count_q != '0) begin
      owed_o = owed_o - 9'(beat_q);
    end
  end

  assign bursts_o = count_q;

endmodule
