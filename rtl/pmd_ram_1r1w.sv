// Two-port RAM wrapper with one read port and one write port.
module pmd_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                                  clk_i,
    input  logic                                  re_i,
    input  logic [pmd_pkg::clog2_min1(DEPTH)-1:0] raddr_i,
    output logic [                     WIDTH-1:0] rdata_o,
    input  logic                                  we_i,
    input  logic [pmd_pkg::clog2_min1(DEPTH)-1:0] waddr_i,
    input  logic [                     WIDTH-1:0] wdata_i
);

  // STORAGE
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  no_read_write_collision :
  assert property (@(posedge clk_i) !(re_i && we_i && raddr_i == waddr_i))
  else $error("read and write of address %0d in one cycle", raddr_i);

  read_address_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < DEPTH)
  else $error("read address %0d out of range", raddr_i);

  write_address_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < DEPTH)
  else $error("write address %0d out of range", waddr_i);
`endif

endmodule
