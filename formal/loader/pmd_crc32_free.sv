// CRC stand-in for the loader proofs: the result is a free value every cycle.
module pmd_crc32 (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic valid_i,
    input logic [63:0] data_i,
    output logic [31:0] crc_o
);

  // The solver may return any CRC, so every descriptor can pass or fail its CRC check.
  (* anyseq *) logic [31:0] value;

  assign crc_o = value;

endmodule
