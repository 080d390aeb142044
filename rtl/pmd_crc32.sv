// CRC-32 (IEEE 802.3, reflected) over one little-endian 64-bit beat a cycle.
module pmd_crc32 (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic clear_i,
    input logic valid_i,
    input logic [63:0] data_i,
    output logic [31:0] crc_o
);

  localparam logic [31:0] POLY = 32'hEDB8_8320;
  localparam logic [31:0] INIT = 32'hFFFF_FFFF;

  // eight bytes, least significant bit first
  function automatic logic [31:0] crc_step(logic [31:0] state, logic [63:0] data);
    logic [31:0] crc;
    logic        feedback;
    crc = state;
    for (int unsigned i = 0; i < 64; i++) begin
      feedback = crc[0] ^ data[i];
      crc = {1'b0, crc[31:1]};
      if (feedback) begin
        crc = crc ^ POLY;
      end
    end
    return crc;
  endfunction

  // The step is linear, so each next-state bit is the parity of a constant
  // selection of state and data bits. Written this way it synthesizes as a
  // balanced XOR tree rather than the 64-deep chain of the serial form.
  function automatic logic [31:0][31:0] state_taps();
    logic [31:0][31:0] taps;
    logic [31:0] column;
    for (int unsigned i = 0; i < 32; i++) begin
      column = crc_step(32'(1) << i, '0);
      for (int unsigned j = 0; j < 32; j++) begin
        taps[j][i] = column[j];
      end
    end
    return taps;
  endfunction

  function automatic logic [31:0][63:0] data_taps();
    logic [31:0][63:0] taps;
    logic [31:0] column;
    for (int unsigned i = 0; i < 64; i++) begin
      column = crc_step('0, 64'(1) << i);
      for (int unsigned j = 0; j < 32; j++) begin
        taps[j][i] = column[j];
      end
    end
    return taps;
  endfunction

  localparam logic [31:0][31:0] STATE_TAPS = state_taps();
  localparam logic [31:0][63:0] DATA_TAPS = data_taps();

  logic [31:0] state_q;
  logic [31:0] next;

  always_comb begin
    for (int unsigned j = 0; j < 32; j++) begin
      next[j] = ^(state_q & STATE_TAPS[j]) ^ ^(data_i & DATA_TAPS[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= INIT;
    end else if (clear_i) begin
      state_q <= INIT;
    end else if (valid_i) begin
      state_q <= next;
    end
  end

  assign crc_o = ~state_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(data_i));

  a_clear_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(clear_i && valid_i));
`endif

endmodule
