// Formal harness: lane starts on the bank phase, checked against the array's own requests.
module pmd_lane_start_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic [CFG.LANES-1:0]                       issue_wanted_i,
    input logic [CFG.LANES-1:0][        DEGREE_W-1:0] degree_i,
    input logic [CFG.LANES-1:0][group_width(CFG)-1:0] group_i,
    input logic [CFG.LANES-1:0][          COEF_W-1:0] coef_rsp_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned MAX_DEGREE = CFG.MAX_DEGREE;
  localparam int unsigned ROW_W = row_width(CFG);
  localparam int unsigned SLOT_W = ROW_W + LANE_W;

  // pixel length in slots, by degree
  typedef logic [(1<<DEGREE_W)-1:0][SLOT_W-1:0] slot_table_t;

  function automatic slot_table_t last_slot_table();
    slot_table_t table_slots;
    table_slots = '0;
    for (int unsigned degree = 1; degree <= MAX_DEGREE; degree++) begin
      table_slots[degree] = SLOT_W'((rounds(CFG, degree) << LANE_W) - 1);
    end
    return table_slots;
  endfunction

  localparam slot_table_t LAST_SLOT = last_slot_table();

  // DESIGN UNDER PROOF
  logic          [ LANES-1:0]      lane_ready;
  logic          [ LANES-1:0]      issue;
  logic          [ LANES-1:0]      issue_set;
  lane_operand_t [ LANES-1:0][1:0] operand;
  logic          [LANE_W-1:0]      phase;
  coef_request_t [ LANES-1:0]      coef_request;
  // results are outside this proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            result_valid;
  result_t                         result;
  /* verilator lint_on UNUSEDSIGNAL */

  pmd_horner_array #(
      .CFG            (CFG),
      .lane_operand_t (lane_operand_t),
      .result_t       (result_t),
      .coef_request_t (coef_request_t),
      .coef_response_t(coef_response_t)
  ) u_horner_array (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .issue_i       (issue),
      .issue_set_i   (issue_set),
      .operand_i     (operand),
      .lane_ready_o  (lane_ready),
      .phase_o       (phase),
      .coef_req_o    (coef_request),
      .coef_rsp_i    (coef_rsp_i),
      .result_valid_o(result_valid),
      .result_o      (result)
  );

  // ENVIRONMENT
  // Any lane that is ready may be issued, with any legal degree and group.
  // The solver takes this initial value as the first state, to hold reset in step 0.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      assume (degree_i[lane] >= 1 && degree_i[lane] <= DEGREE_W'(MAX_DEGREE));
    end
  end

  assign issue = lane_ready & issue_wanted_i;

  logic [LANES-1:0] next_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_set_q <= '0;
    end else begin
      next_set_q <= next_set_q ^ issue;
    end
  end

  assign issue_set = next_set_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (issue[lane]) begin
        operand[lane][next_set_q[lane]] <= '{
            tag: '0,
            group: group_i[lane],
            degree: degree_i[lane],
            x: '0
        };
      end
    end
  end

  // INDEPENDENT SLOT COUNT
  logic [LANES-1:0]               busy_q;
  logic [LANES-1:0][  SLOT_W-1:0] slot_q;
  logic [LANES-1:0][DEGREE_W-1:0] degree_q;
  logic [LANES-1:0][ GROUP_W-1:0] group_q;
  logic [LANES-1:0]               slot_last;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      slot_last[lane] = busy_q[lane] && (slot_q[lane] == LAST_SLOT[degree_q[lane]]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      slot_q   <= '0;
      degree_q <= '0;
      group_q  <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (issue[lane]) begin
          busy_q[lane]   <= 1'b1;
          slot_q[lane]   <= '0;
          degree_q[lane] <= degree_i[lane];
          group_q[lane]  <= group_i[lane];
        end else if (busy_q[lane]) begin
          slot_q[lane] <= slot_q[lane] + 1'b1;
          if (slot_last[lane]) begin
            busy_q[lane] <= 1'b0;
          end
        end
      end
    end
  end

  // PROPERTIES
  // Slot k of a pixel lies in bank k mod LANES; the store routes lane l to bank (l + phase).
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      assert ((lane_ready & (lane_ready - 1'b1)) == '0);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        assert (coef_request[lane].valid == busy_q[lane]);
        assert (lane_ready[lane] == ((LANE_W'(phase + LANE_W'(lane) + 1'b1) == '0)
            && (!busy_q[lane] || slot_last[lane])));
        if (busy_q[lane]) begin
          assert (LANE_W'(phase + LANE_W'(lane)) == slot_q[lane][LANE_W-1:0]);
          assert (coef_request[lane].addr == {slot_q[lane][SLOT_W-1:LANE_W], group_q[lane]});
        end
        for (int unsigned other = lane + 1; other < LANES; other++) begin
          assert (!(busy_q[lane] && busy_q[other]
              && slot_q[lane][LANE_W-1:0] == slot_q[other][LANE_W-1:0]));
        end
      end
    end
  end

endmodule
