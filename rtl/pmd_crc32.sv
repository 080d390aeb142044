// CRC-32 (IEEE 802.3, reflected) over one little-endian 64-bit beat a cycle.
module pmd_crc32 (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        clear_i,
    input  logic        valid_i,
    input  logic [63:0] data_i,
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

  logic [31:0] state_q;
  logic [31:0] base;

  assign base = clear_i ? INIT : state_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= INIT;
    end else if (valid_i) begin
      state_q <= crc_step(base, data_i);
    end else if (clear_i) begin
      state_q <= INIT;
    end
  end

  assign crc_o = ~state_q;

  // ASSERTIONS
  a_data_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(data_i));

endmodule
