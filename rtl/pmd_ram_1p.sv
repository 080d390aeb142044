// Single-port RAM wrapper: one read or write a cycle, read data one cycle later.
module pmd_ram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                                  clk_i,
    input  logic                                  en_i,
    input  logic                                  we_i,
    input  logic [pmd_pkg::clog2_min1(DEPTH)-1:0] addr_i,
    input  logic [                     WIDTH-1:0] wdata_i,
    output logic [                     WIDTH-1:0] rdata_o
);


  // STORAGE
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem[addr_i] <= wdata_i;
    end
  end

  // read data holds until the next read
  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_o <= mem[addr_i];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge clk_i) en_i |-> 32'(addr_i) < DEPTH)
  else $error("address %0d out of range", addr_i);
`endif

endmodule
