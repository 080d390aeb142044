// Simulation model of the 64 x 21 single-port SRAM macro; read data holds until the next read.
`include "pmd_macro_read_x.svh"

module fakeram7_64x21 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [20:0] wd_in,
    output logic [20:0] rd_out
);

  logic [20:0] mem[64];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
    `PMD_READ_X(ce_in !== 1'b1 || we_in !== 1'b0, rd_out)
  end

endmodule
