// Checks that the single-port wrapper tiles each memory with the macro of least footprint.
module ram_tiling_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    output int chosen,
    output int expected
);

  // CATALOGUE
  // Depth, width and footprint with the placement halo, in units of 0.01 um2.
  localparam int unsigned KINDS = 4;
  localparam int unsigned MACRO_DEPTH[KINDS] = '{256, 256, 256, 2048};
  localparam int unsigned MACRO_WIDTH[KINDS] = '{32, 64, 128, 39};
  localparam longint unsigned FOOTPRINT[KINDS] = '{56856, 95312, 182336, 415070};

  function automatic int cheapest();
    longint unsigned cost[KINDS];
    int best;
    for (int kind = 0; kind < KINDS; kind++) begin
      cost[kind] = longint'((DEPTH + MACRO_DEPTH[kind] - 1) / MACRO_DEPTH[kind]) *
          longint'((WIDTH + MACRO_WIDTH[kind] - 1) / MACRO_WIDTH[kind]) * FOOTPRINT[kind];
    end
    best = 0;
    for (int kind = 1; kind < KINDS; kind++) begin
      if (cost[kind] < cost[best]) begin
        best = kind;
      end
    end
    return best;
  endfunction

  logic             clk = 1'b0;
  logic [WIDTH-1:0] rdata;

  pmd_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk),
      .en_i   (1'b0),
      .we_i   (1'b0),
      .addr_i ('0),
      .wdata_i('0),
      .rdata_o(rdata)
  );

  assign chosen   = u_ram.g_macro.KIND;
  assign expected = cheapest();

endmodule

module tb_ram_tiling;

  localparam int unsigned CASES = 6;

  int chosen  [CASES];
  int expected[CASES];
  int errors;

  // block memories at several builds, and shapes where each macro wins
  ram_tiling_check #(4096, 64) u_air (
      .chosen  (chosen[0]),
      .expected(expected[0])
  );
  ram_tiling_check #(4096, 96) u_air_bins6 (
      .chosen  (chosen[1]),
      .expected(expected[1])
  );
  ram_tiling_check #(4096, 32) u_air_bins2 (
      .chosen  (chosen[2]),
      .expected(expected[2])
  );
  ram_tiling_check #(256, 100) u_wide (
      .chosen  (chosen[3]),
      .expected(expected[3])
  );
  ram_tiling_check #(8192, 39) u_deep (
      .chosen  (chosen[4]),
      .expected(expected[4])
  );
  ram_tiling_check #(512, 48) u_map (
      .chosen  (chosen[5]),
      .expected(expected[5])
  );

  initial begin
    errors = 0;
    #1;
    for (int index = 0; index < CASES; index++) begin
      $display("case %0d: macro kind %0d, cheapest %0d", index, chosen[index], expected[index]);
      if (chosen[index] != expected[index]) begin
        errors++;
      end
    end
    if (errors != 0) begin
      $error("%0d memories not tiled with the cheapest macro", errors);
    end
    $display("RAM tiling checks finished: %0d errors", errors);
    $finish;
  end

endmodule
