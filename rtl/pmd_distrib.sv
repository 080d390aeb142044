// Pixel distributor: group lookup, range check, in-order issue to the lane on phase.
module pmd_distrib
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG            = PMD_CFG_DEFAULT,
    parameter type      line_pixel_t   = logic,
    parameter type      lane_operand_t = logic
) (
    input logic clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // pixels in
    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  line_pixel_t in_data_i,

    // epoch records
    input pmd_params_t [1:0] params_i,
    input pmd_select_t [1:0] select_i,

    // group map lookup
    output logic                        map_req_valid_o,
    output logic [pixel_width(CFG)-1:0] map_req_index_o,
    output logic                        map_req_copy_o,
    input  logic [group_width(CFG)-1:0] map_rsp_group_i,

    // lane start
    input  logic          [CFG.LANES-1:0]      lane_ready_i,
    output logic          [CFG.LANES-1:0]      issue_o,
    output logic          [CFG.LANES-1:0]      issue_set_o,
    output lane_operand_t [CFG.LANES-1:0][1:0] operand_o,

    // reorder credits
    input logic credit_return_i
);

  // SIZES
  localparam int unsigned BINS = CFG.BINS;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned GROUP_W = group_width(CFG);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CREDITS = LANES + LANES;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);

  // NETS
  logic                                           accept;
  logic                                           out_of_range;
  line_pixel_t                                    entry_pixel;
  line_pixel_t   [  QUEUE_DEPTH-1:0]              queue_pixel_q;
  logic          [  QUEUE_DEPTH-1:0][GROUP_W-1:0] queue_group_q;
  logic          [  QUEUE_DEPTH-1:0]              group_valid_q;
  logic          [      QUEUE_W-1:0]              write_ptr_q;
  logic          [      QUEUE_W-1:0]              read_ptr_q;
  logic          [QUEUE_COUNT_W-1:0]              count_q;
  logic          [  MAP_LATENCY-1:0]              lookup_valid_q;
  logic          [  MAP_LATENCY-1:0][QUEUE_W-1:0] lookup_ptr_q;
  logic          [     CREDIT_W-1:0]              credit_q;
  logic                                           head_ready;
  logic                                           issue_fire;
  line_pixel_t                                    head_pixel;
  lane_operand_t                                  head_operand;
  logic          [        LANES-1:0]              next_set_q;

  // ENTRY
  assign in_ready_o = (count_q != QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign accept = in_valid_i && in_ready_o;

  always_comb begin
    out_of_range = 1'b0;
    for (int unsigned bin = 0; bin < BINS; bin++) begin
      out_of_range = out_of_range || (in_data_i.x[bin] > params_i[in_data_i.tag.epoch].x_max);
    end
  end

  always_comb begin
    entry_pixel = in_data_i;
    entry_pixel.tag.flags[FLAG_RANGE] = in_data_i.tag.flags[FLAG_RANGE] | out_of_range;
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      queue_pixel_q[write_ptr_q] <= entry_pixel;
    end
  end

  // GROUP LOOKUP
  assign map_req_valid_o = accept;
  assign map_req_index_o = in_data_i.tag.index;
  assign map_req_copy_o  = select_i[in_data_i.tag.epoch].map;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= '0;
      lookup_ptr_q   <= '0;
    end else begin
      lookup_valid_q[0] <= accept;
      lookup_ptr_q[0]   <= write_ptr_q;
      for (int unsigned stage = 1; stage < MAP_LATENCY; stage++) begin
        lookup_valid_q[stage] <= lookup_valid_q[stage-1];
        lookup_ptr_q[stage]   <= lookup_ptr_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_q[MAP_LATENCY-1]) begin
      queue_group_q[lookup_ptr_q[MAP_LATENCY-1]] <= map_rsp_group_i;
    end
  end

  // QUEUE CONTROL
  assign head_ready = group_valid_q[read_ptr_q];
  assign issue_fire = head_ready && (credit_q != '0) && (lane_ready_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      count_q       <= '0;
    end else begin
      if (accept) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (issue_fire) begin
        read_ptr_q <= read_ptr_q + 1'b1;
        group_valid_q[read_ptr_q] <= 1'b0;
      end
      if (lookup_valid_q[MAP_LATENCY-1]) begin
        group_valid_q[lookup_ptr_q[MAP_LATENCY-1]] <= 1'b1;
      end
      if (accept && !issue_fire) begin
        count_q <= count_q + 1'b1;
      end else if (!accept && issue_fire) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // CREDITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CREDIT_W'(CREDITS);
    end else if (issue_fire && !credit_return_i) begin
      credit_q <= credit_q - 1'b1;
    end else if (!issue_fire && credit_return_i) begin
      credit_q <= credit_q + 1'b1;
    end
  end

  // ISSUE
  assign head_pixel = queue_pixel_q[read_ptr_q];

  always_comb begin
    head_operand        = '0;
    head_operand.tag    = head_pixel.tag;
    head_operand.group  = queue_group_q[read_ptr_q];
    head_operand.degree = params_i[head_pixel.tag.epoch].degree;
    head_operand.x      = head_pixel.x;
  end

  assign issue_o     = lane_ready_i & {LANES{issue_fire}};
  assign issue_set_o = next_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_set_q <= '0;
    end else begin
      next_set_q <= next_set_q ^ issue_o;
    end
  end

  // Operand sets are datapath registers, read by a lane only after it has been issued into them.
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (issue_o[lane]) begin
        operand_o[lane][next_set_q[lane]] <= head_operand;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ));

  lane_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_ready_i));

  issue_on_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_o & ~lane_ready_i) == '0);

  credit_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CREDIT_W'(CREDITS));

  issue_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o != '0 |-> credit_q != '0);

  credit_return_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_return_i |-> credit_q != CREDIT_W'(CREDITS) || issue_fire);

  queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= QUEUE_COUNT_W'(QUEUE_DEPTH));

  group_into_waiting_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_valid_q[MAP_LATENCY-1] |-> !group_valid_q[lookup_ptr_q[MAP_LATENCY-1]]);

  // sequence numbers leave in the order the ingress gave them
  logic                      issued_any_q;
  logic [seq_width(CFG)-1:0] last_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_any_q <= 1'b0;
      last_seq_q   <= '0;
    end else if (issue_fire) begin
      issued_any_q <= 1'b1;
      last_seq_q   <= head_pixel.tag.seq;
    end
  end

  issue_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_fire && issued_any_q |-> head_pixel.tag.seq == last_seq_q + 1'b1);

  issue_from_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_fire |-> count_q != '0);

  // Input to issue: the pixel and each one ahead of it wait at most ISSUE_GAP once ready, which
  // is one pixel latency at the highest degree and five cycles for the packer to return a
  // credit. Only the packer can tell whether the output held the credits back, so a pixel whose
  // wait saw a ready head and a ready lane without a credit is not checked here.
  localparam int unsigned ISSUE_GAP = 32'(times(rows(CFG), LANES)) + COEF_LATENCY + 8;
  localparam int unsigned ISSUE_WAIT_BOUND = MAP_LATENCY + 32'(times(QUEUE_DEPTH, ISSUE_GAP));

  logic [           31:0]       cycle_q;
  logic [QUEUE_DEPTH-1:0][31:0] accept_cycle_q;
  logic                         starved_q;
  logic [           31:0]       starved_cycle_q;  // last cycle an issue was refused for credit
  logic [           31:0]       head_accept_cycle;

  assign head_accept_cycle = accept_cycle_q[read_ptr_q];

  always_ff @(posedge clk_i) begin
    if (accept) begin
      accept_cycle_q[write_ptr_q] <= cycle_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q         <= '0;
      starved_q       <= 1'b0;
      starved_cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (head_ready && (lane_ready_i != '0) && (credit_q == '0)) begin
        starved_q       <= 1'b1;
        starved_cycle_q <= cycle_q;
      end
    end
  end

  issue_wait_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_fire && !(starved_q && starved_cycle_q >= head_accept_cycle)
      |-> cycle_q - head_accept_cycle <= ISSUE_WAIT_BOUND);
`endif

endmodule
