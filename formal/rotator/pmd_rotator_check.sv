// Proof harness for the request and response rotators.
module pmd_rotator_check
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT,
    localparam int unsigned LANES = CFG.LANES,
    localparam int unsigned LANE_W = clog2_min1(CFG.LANES),
    localparam int unsigned DATA_W = 6
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [LANE_W-1:0]             phase_i,
    input logic [ LANES-1:0][DATA_W-1:0] data_i
);

  typedef logic [LANE_W-1:0] label_t;
  typedef logic [DATA_W-1:0] data_t;

  // LABELS
  label_t [LANES-1:0] lane_label;
  label_t [LANES-1:0] bank_label;
  label_t [LANES-1:0] returned_label;
  label_t [LANES-1:0] bank_id;
  label_t [LANES-1:0] served_bank;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_label
    assign lane_label[lane] = LANE_W'(lane);
    assign bank_id[lane]    = LANE_W'(lane);
  end

  pmd_rotator #(
      .CFG    (CFG),
      .data_t (label_t),
      .INVERSE(1'b0)
  ) u_label_request (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(phase_i),
      .data_i (lane_label),
      .data_o (bank_label)
  );

  pmd_rotator #(
      .CFG    (CFG),
      .data_t (label_t),
      .INVERSE(1'b1)
  ) u_label_response (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(phase_i),
      .data_i (bank_label),
      .data_o (returned_label)
  );

  pmd_rotator #(
      .CFG    (CFG),
      .data_t (label_t),
      .INVERSE(1'b1)
  ) u_bank_response (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(phase_i),
      .data_i (bank_id),
      .data_o (served_bank)
  );

  // FREE PAYLOADS
  data_t [LANES-1:0] request_data;
  data_t [LANES-1:0] round_trip;
  data_t [LANES-1:0] response_data;
  data_t [LANES-1:0] reverse_trip;

  pmd_rotator #(
      .CFG    (CFG),
      .data_t (data_t),
      .INVERSE(1'b0)
  ) u_data_request (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(phase_i),
      .data_i (data_i),
      .data_o (request_data)
  );

  pmd_rotator #(
      .CFG    (CFG),
      .data_t (data_t),
      .INVERSE(1'b1)
  ) u_data_response (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(phase_i),
      .data_i (request_data),
      .data_o (round_trip)
  );

  pmd_rotator #(
      .CFG    (CFG),
      .data_t (data_t),
      .INVERSE(1'b1)
  ) u_data_response_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(phase_i),
      .data_i (data_i),
      .data_o (response_data)
  );

  pmd_rotator #(
      .CFG    (CFG),
      .data_t (data_t),
      .INVERSE(1'b0)
  ) u_data_request_second (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_i(phase_i),
      .data_i (response_data),
      .data_o (reverse_trip)
  );

  // PROPERTY TERMS
  logic [LANES-1:0] request_rotates;  // lane l lands on bank (l + phase) mod LANES
  logic [LANES-1:0] request_distinct;  // no bank gets two lanes
  logic [LANES-1:0] response_rotates;  // bank (l + phase) mod LANES returns to lane l
  logic [LANES-1:0] response_distinct;  // no lane gets two banks
  logic [LANES-1:0] labels_return;  // response undoes request on the lane labels

  always_comb begin
    request_distinct  = '1;
    response_distinct = '1;
    for (int unsigned first = 0; first < LANES; first++) begin
      request_rotates[first] = bank_label[LANE_W'(first)+phase_i] == LANE_W'(first);
      response_rotates[first] = served_bank[first] == LANE_W'(first) + phase_i;
      labels_return[first] = returned_label[first] == LANE_W'(first);
      for (int unsigned second = first + 1; second < LANES; second++) begin
        if (bank_label[first] == bank_label[second]) request_distinct[first] = 1'b0;
        if (served_bank[first] == served_bank[second]) response_distinct[first] = 1'b0;
      end
    end
  end

  // PROOF
`ifdef FORMAL
  always_comb begin
    assert (&request_rotates);
    assert (&request_distinct);
    assert (&response_rotates);
    assert (&response_distinct);
    assert (&labels_return);
    assert (round_trip == data_i);
    assert (reverse_trip == data_i);
  end
`else
  a_request_rotates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &request_rotates);
  a_request_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &request_distinct);
  a_response_rotates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &response_rotates);
  a_response_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &response_distinct);
  a_labels_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &labels_return);
  a_round_trip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) round_trip == data_i);
  a_reverse_trip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reverse_trip == data_i);
`endif

endmodule
