// Coefficient banks behind the lane rotators, and the double-buffered group map.
module pmd_coef_store
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT,
    parameter type coef_request_t = struct packed {
      logic                            valid;
      logic [bank_addr_width(CFG)-1:0] addr;
    },
    parameter type coef_response_t = logic [COEF_W-1:0],
    parameter type table_write_t = struct packed {
      pmd_table_e                       table_id;
      logic                             copy;
      logic [table_addr_width(CFG)-1:0] addr;
      logic [table_data_width(CFG)-1:0] data;
    },
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned LANE_W = clog2_min1(CFG.LANES),
    localparam int unsigned PIX_W = pixel_width(CFG),
    localparam int unsigned GROUP_W = group_width(CFG)
) (
    input logic clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // lane fetch
    input  logic           [LANE_W-1:0] phase_i,
    input  coef_request_t  [ LANES-1:0] req_i,
    output coef_response_t [ LANES-1:0] rsp_o,

    // group map lookup
    input  logic               map_req_valid_i,
    input  logic [  PIX_W-1:0] map_req_index_i,
    input  logic               map_req_copy_i,
    output logic [GROUP_W-1:0] map_rsp_group_o,

    // table writes
    input logic         table_write_valid_i,
    input table_write_t table_write_i
);

  // SIZES
  localparam int unsigned ROWS = rows(CFG);
  localparam int unsigned ROW_W = row_width(CFG);
  localparam int unsigned SLOT_W = slot_width(CFG);
  localparam int unsigned SLOT_ROW_W = SLOT_W - LANE_W;  // row bits of a slot number
  localparam int unsigned BANK_ADDR_W = bank_addr_width(CFG);
  // A macro line can hold two words, and a line must never be shared by two groups, because the
  // loader writes one group while the lanes read another. The row's low bit therefore picks the
  // word of a line, and the bank port address is {row[ROW_W-1:1], group, row[0]}.
  localparam int unsigned BANK_DEPTH = ((ROWS + 1) >> 1) << (GROUP_W + 1);
  localparam int unsigned COPIES = 2;
  localparam int unsigned MAP_ENTRIES = 8;  // groups in one map word
  localparam int unsigned MAP_ENTRY_W = 3;
  localparam int unsigned MAP_DEPTH = (CFG.PIXELS_MAX + MAP_ENTRIES - 1) >> MAP_ENTRY_W;
  localparam int unsigned MAP_ADDR_W = PIX_W - MAP_ENTRY_W;
  localparam int unsigned MAP_WORD_W = GROUP_W << MAP_ENTRY_W;
  localparam int unsigned MAP_BYTE_W = 8;
  localparam int unsigned MAP_DATA_W = MAP_BYTE_W << MAP_ENTRY_W;  // map bits of a table write
  localparam int unsigned PAIR_DATA_LSB = 32;  // odd slot of a coefficient write

  typedef logic [MAP_ENTRIES-1:0][GROUP_W-1:0] map_word_t;

  function automatic logic [BANK_ADDR_W-1:0] bank_port_addr(logic [BANK_ADDR_W-1:0] addr);
    logic [BANK_ADDR_W-1:0] high_rows;
    high_rows = (addr >> (GROUP_W + 1)) << (GROUP_W + 1);
    return high_rows | BANK_ADDR_W'({addr[GROUP_W-1:0], addr[GROUP_W]});
  endfunction

  // REQUEST ROTATION
  coef_request_t [LANES-1:0] bank_request;

  pmd_rotator #(
      .CFG    (CFG),
      .data_t (coef_request_t),
      .INVERSE(1'b0)
  ) u_request_rotator (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(phase_i),
      .data_i (req_i),
      .data_o (bank_request)
  );

  logic [LANES-1:0]                  read_enable_q;
  logic [LANES-1:0][BANK_ADDR_W-1:0] read_addr_q;
  logic [      1:0][     LANE_W-1:0] phase_q;  // request phase, one and two cycles late

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_enable_q <= '0;
      phase_q       <= '0;
    end else begin
      for (int unsigned bank = 0; bank < LANES; bank++) begin
        read_enable_q[bank] <= bank_request[bank].valid;
      end
      phase_q <= {phase_q[0], phase_i};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      read_addr_q[bank] <= bank_request[bank].addr;
    end
  end

  // COEFFICIENT WRITES
  logic                               coef_write;
  logic [     SLOT_W-1:0]             write_slot;
  logic [      ROW_W-1:0]             write_row;
  logic [BANK_ADDR_W-1:0]             write_addr;
  logic [      LANES-1:0]             bank_write;
  logic [            1:0][COEF_W-1:0] write_pair;

  assign coef_write = table_write_valid_i && (table_write_i.table_id == TABLE_COEF);
  assign write_slot = table_write_i.addr[GROUP_W+:SLOT_W];
  assign write_row = ROW_W'(write_slot[LANE_W+:SLOT_ROW_W]);
  assign write_addr = {write_row, table_write_i.addr[GROUP_W-1:0]};
  assign write_pair[0] = table_write_i.data[0+:COEF_W];
  assign write_pair[1] = table_write_i.data[PAIR_DATA_LSB+:COEF_W];

  // The slot of a write is even, so its pair sits in banks 2i and 2i + 1.
  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      bank_write[bank] = coef_write && ((LANE_W'(bank) >> 1) == (write_slot[LANE_W-1:0] >> 1));
    end
  end

  // BANKS
  logic [LANES-1:0][COEF_W-1:0] bank_data;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    pmd_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(COEF_W)
    ) u_bank (
        .clk_i  (clk_i),
        .re_i   (read_enable_q[bank]),
        .raddr_i(bank_port_addr(read_addr_q[bank])),
        .rdata_o(bank_data[bank]),
        .we_i   (bank_write[bank]),
        .waddr_i(bank_port_addr(write_addr)),
        .wdata_i(write_pair[bank&1])
    );
  end

  // RESPONSE ROTATION
  // Bank data returns two cycles after its request, so it rotates back with that cycle's phase.
  coef_response_t [LANES-1:0] bank_response;
  coef_response_t [LANES-1:0] lane_response;
  coef_response_t [LANES-1:0] rsp_q;

  always_comb begin
    for (int unsigned bank = 0; bank < LANES; bank++) begin
      bank_response[bank] = coef_response_t'(bank_data[bank]);
    end
  end

  pmd_rotator #(
      .CFG    (CFG),
      .data_t (coef_response_t),
      .INVERSE(1'b1)
  ) u_response_rotator (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(phase_q[1]),
      .data_i (bank_response),
      .data_o (lane_response)
  );

  always_ff @(posedge clk_i) begin
    rsp_q <= lane_response;
  end

  assign rsp_o = rsp_q;

  // GROUP MAP
  logic                                        map_write;
  logic      [MAP_ENTRIES-1:0][MAP_BYTE_W-1:0] map_bytes;
  map_word_t                                   map_write_word;
  logic      [     COPIES-1:0]                 map_write_hit;
  logic      [     COPIES-1:0]                 map_read_hit;
  map_word_t [     COPIES-1:0]                 map_read_word;
  logic      [MAP_ENTRY_W-1:0]                 map_entry_q;
  logic                                        map_copy_q;
  logic      [    GROUP_W-1:0]                 map_group_q;

  assign map_write = table_write_valid_i && (table_write_i.table_id == TABLE_MAP);
  assign map_bytes = table_write_i.data[MAP_DATA_W-1:0];

  always_comb begin
    for (int unsigned entry = 0; entry < MAP_ENTRIES; entry++) begin
      map_write_word[entry] = map_bytes[entry][GROUP_W-1:0];
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_map
    logic [MAP_ADDR_W-1:0] map_addr;
    logic [MAP_WORD_W-1:0] map_rdata;

    assign map_write_hit[copy] = map_write && (table_write_i.copy == copy[0]);
    assign map_read_hit[copy] = map_req_valid_i && (map_req_copy_i == copy[0]);
    assign map_addr = map_write_hit[copy] ? table_write_i.addr[MAP_ADDR_W-1:0]
                                          : map_req_index_i[PIX_W-1:MAP_ENTRY_W];
    assign map_read_word[copy] = map_word_t'(map_rdata);

    pmd_ram_1p #(
        .DEPTH(MAP_DEPTH),
        .WIDTH(MAP_WORD_W)
    ) u_map (
        .clk_i  (clk_i),
        .en_i   (map_write_hit[copy] || map_read_hit[copy]),
        .we_i   (map_write_hit[copy]),
        .addr_i (map_addr),
        .wdata_i(map_write_word),
        .rdata_o(map_rdata)
    );
  end

  always_ff @(posedge clk_i) begin
    map_entry_q <= map_req_index_i[MAP_ENTRY_W-1:0];
    map_copy_q  <= map_req_copy_i;
    map_group_q <= map_read_word[map_copy_q][map_entry_q];
  end

  assign map_rsp_group_o = map_group_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [LANE_W:0] request_count;

  always_comb begin
    request_count = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      request_count = request_count + req_i[lane].valid;
    end
  end

  // every bank read comes from exactly one lane request
  a_reads_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> $countones(
      read_enable_q
  ) == $past(
      request_count
  ));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_lane_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i[lane].valid |=> read_enable_q[LANE_W'(lane)+$past(
        phase_i
    )] && read_addr_q[LANE_W'(lane)+$past(
        phase_i
    )] == $past(
        req_i[lane].addr
    ));
  end

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank_check
    a_read_write_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(read_enable_q[bank] && bank_write[bank] && read_addr_q[bank] == write_addr));

    a_read_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_enable_q[bank] |-> 32'(read_addr_q[bank][BANK_ADDR_W-1:GROUP_W]) < ROWS);
  end

  a_map_port_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (map_read_hit & map_write_hit) == '0);

  a_coef_write_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coef_write |-> !write_slot[0]);

  a_coef_write_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    coef_write |-> 32'(write_slot[SLOT_W-1:LANE_W]) < ROWS);
`endif

endmodule
