// Formal harness: reorder credits from the distributor through the lanes to the packer.
module pmd_credits_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT,
    parameter bit PROGRESS = 1'b0,
    parameter bit INPUT_WAIT = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                                                                   in_valid_i,
    input logic                                                                   in_epoch_i,
    input logic                                                                   in_view_last_i,
    input logic        [          FLAG_W-1:0]                                     in_flags_i,
    input logic        [pixel_width(CFG)-1:0]                                     in_index_i,
    input logic        [        CFG.BINS-1:0][          X_W-1:0]                  in_x_i,
    input pmd_params_t [                 1:0]                                     params_i,
    input pmd_select_t [                 1:0]                                     select_i,
    input logic        [group_width(CFG)-1:0]                                     map_rsp_group_i,
    input logic        [       CFG.LANES-1:0][       COEF_W-1:0]                  coef_rsp_i,
    input logic        [                 1:0][CFG.MATERIALS-1:0][OUT_SHIFT_W-1:0] out_shift_i,
    input logic                                                                   rec_valid_i,
    input logic        [          VIEW_W-1:0]                                     rec_view_i,
    input logic                                                                   out_ready_i,
    input logic                                                                   watch_i
);

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  localparam int unsigned MAX_DEGREE = CFG.MAX_DEGREE;
  localparam int unsigned OUT_DATA_W = out_data_width(CFG);
  localparam int unsigned CREDITS = LANES << 1;
  localparam int unsigned COUNT_W = $clog2(CREDITS + 1);

  // RESET
  // The solver takes this initial value as the first state, to hold reset in step 0.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // DESIGN UNDER PROOF
  logic                                in_ready;
  line_pixel_t                         in_pixel;
  logic          [     LANES-1:0]      lane_ready;
  logic          [     LANES-1:0]      issue;
  logic          [     LANES-1:0]      issue_set;
  lane_operand_t [     LANES-1:0][1:0] operand;
  logic                                credit_return;
  logic          [    LANE_W-1:0]      phase;
  logic                                result_valid;
  result_t                             result;
  logic                                out_last;
  logic                                out_valid;
  // the packer's output data and departures are outside this proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [OUT_DATA_W-1:0]      out_data;
  logic                                out_row_end;
  logic                                out_epoch;
  logic                                pixel_done;
  logic                                pixel_done_epoch;
  logic                                rec_ready;
  logic                                map_req_valid;
  logic          [     PIX_W-1:0]      map_req_index;
  logic                                map_req_copy;
  coef_request_t [     LANES-1:0]      coef_request;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                rec_valid;
  logic                                out_ready;

  pmd_distrib #(
      .CFG           (CFG),
      .line_pixel_t  (line_pixel_t),
      .lane_operand_t(lane_operand_t)
  ) u_distrib (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready),
      .in_data_i      (in_pixel),
      .params_i       (params_i),
      .select_i       (select_i),
      .map_req_valid_o(map_req_valid),
      .map_req_index_o(map_req_index),
      .map_req_copy_o (map_req_copy),
      .map_rsp_group_i(map_rsp_group_i),
      .lane_ready_i   (lane_ready),
      .issue_o        (issue),
      .issue_set_o    (issue_set),
      .operand_o      (operand),
      .credit_return_i(credit_return)
  );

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

  pmd_out_pack #(
      .CFG          (CFG),
      .result_t     (result_t),
      .view_record_t(view_record_t)
  ) u_out_pack (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .result_valid_i    (result_valid),
      .result_i          (result),
      .rec_valid_i       (rec_valid),
      .rec_ready_o       (rec_ready),
      .rec_data_i        ('{view: rec_view_i, received: '0, summary: '0}),
      .out_shift_i       (out_shift_i),
      .out_data_o        (out_data),
      .out_last_o        (out_last),
      .out_valid_o       (out_valid),
      .out_ready_i       (out_ready),
      .out_row_end_o     (out_row_end),
      .out_epoch_o       (out_epoch),
      .credit_return_o   (credit_return),
      .pixel_done_o      (pixel_done),
      .pixel_done_epoch_o(pixel_done_epoch)
  );

  // INPUT SIDE
  // Sequence numbers count up from zero as the ingress gives them. Every other field is free.
  logic [SEQ_W-1:0] seq_q;
  logic             accept;

  assign accept = in_valid_i && in_ready;

  always_comb begin
    in_pixel               = '0;
    in_pixel.tag.seq       = seq_q;
    in_pixel.tag.index     = in_index_i;
    in_pixel.tag.view_last = in_view_last_i;
    in_pixel.tag.epoch     = in_epoch_i;
    in_pixel.tag.flags     = in_flags_i;
    in_pixel.x             = in_x_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (accept) begin
      seq_q <= seq_q + 1'b1;
    end
  end

  // Both epochs carry a legal degree, which is all that the register checks guarantee.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    for (int unsigned epoch = 0; epoch < 2; epoch++) begin
      assume (params_i[epoch].degree >= 1 && params_i[epoch].degree <= DEGREE_W'(MAX_DEGREE));
    end
  end

  // BOOKKEEPING
  logic [COUNT_W-1:0] in_lanes_q;  // issued, result not yet at the packer
  logic [COUNT_W-1:0] in_buffer;
  logic               out_pixel;
  logic               issue_fire;

  assign issue_fire = (issue != '0);
  assign out_pixel  = out_valid && !out_last;
  assign in_buffer  = COUNT_W'($countones(u_out_pack.occupied_q)) + COUNT_W'(out_pixel);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_lanes_q <= '0;
    end else begin
      in_lanes_q <= in_lanes_q + COUNT_W'(issue_fire) - COUNT_W'(result_valid);
    end
  end

  // HELPER RULES
  // These rules tie the pixels that hold a credit to the sequence numbers between the packer's
  // head and the distributor's next issue, which makes the proof inductive. They read the
  // lanes' fetch and result control, which is the RTL's own.
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned RESULT_DELAY = COEF_LATENCY + 3;
  localparam int unsigned ROW_W = row_width(CFG);

  logic [LANES-1:0]                           lane_fetch;
  logic [LANES-1:0]                           lane_emit;
  logic [LANES-1:0]                           lane_fetch_set;
  logic [LANES-1:0]                           lane_emit_set;
  logic [LANES-1:0][$clog2(RESULT_DELAY)-1:0] lane_emit_count;
  logic [LANES-1:0][              LANE_W-1:0] lane_column;
  logic [LANES-1:0][               ROW_W-1:0] lane_row;
  logic [LANES-1:0][               SEQ_W-1:0] lane_fetch_seq;
  logic [LANES-1:0][               SEQ_W-1:0] lane_emit_seq;
  logic [LANES-1:0][            DEGREE_W-1:0] lane_degree;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_view
    assign lane_fetch[lane] = u_horner_array.g_lane[lane].u_lane.fetch_active_q;
    assign lane_emit[lane] = u_horner_array.g_lane[lane].u_lane.emit_pending_q;
    assign lane_fetch_set[lane] = u_horner_array.g_lane[lane].u_lane.fetch_set_q;
    assign lane_emit_set[lane] = u_horner_array.g_lane[lane].u_lane.emit_set_q;
    assign lane_emit_count[lane] = u_horner_array.g_lane[lane].u_lane.emit_count_q;
    assign lane_column[lane] = u_horner_array.g_lane[lane].u_lane.column_q;
    assign lane_row[lane] = u_horner_array.g_lane[lane].u_lane.row_q;
    assign lane_fetch_seq[lane] = operand[lane][lane_fetch_set[lane]].tag.seq;
    assign lane_emit_seq[lane] = operand[lane][lane_emit_set[lane]].tag.seq;
    assign lane_degree[lane] = operand[lane][lane_fetch_set[lane]].degree;
  end

  logic [  SEQ_W-1:0] next_issue;
  logic [COUNT_W-1:0] untaken;
  logic               trailer_next;

  // the enum constant of the packer is not reachable from here
  assign trailer_next = (u_out_pack.state_q == 1'b1);
  logic [    CREDITS-1:0]              in_window;
  logic [    CREDITS-1:0][COUNT_W-1:0] holders;
  logic [QUEUE_DEPTH-1:0]              in_queue;
  logic [    COUNT_W-1:0]              lane_pixels;

  assign next_issue = seq_q - SEQ_W'(u_distrib.count_q);
  assign untaken = COUNT_W'(CREDITS) - u_distrib.credit_q - COUNT_W'(out_pixel);

  always_comb begin
    lane_pixels = COUNT_W'(result_valid);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_pixels = lane_pixels + COUNT_W'(lane_fetch[lane]) + COUNT_W'(lane_emit[lane]);
    end
    for (int unsigned s = 0; s < CREDITS; s++) begin
      in_window[s] = COUNT_W'(SEQ_W'(SEQ_W'(s) - u_out_pack.head_q)) < untaken;
      holders[s] = COUNT_W'(u_out_pack.occupied_q[s])
          + COUNT_W'(result_valid && result.tag.seq == SEQ_W'(s));
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        holders[s] = holders[s] + COUNT_W'(lane_fetch[lane] && lane_fetch_seq[lane] == SEQ_W'(s))
            + COUNT_W'(lane_emit[lane] && lane_emit_seq[lane] == SEQ_W'(s));
      end
    end
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      in_queue[entry] = (QUEUE_W + 1)'(QUEUE_W'(QUEUE_W'(entry) - u_distrib.read_ptr_q))
          < (QUEUE_W + 1)'(u_distrib.count_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      // distributor queue
      assert (u_distrib.count_q <= (QUEUE_W + 1)'(QUEUE_DEPTH));
      assert (QUEUE_W'(u_distrib.write_ptr_q - u_distrib.read_ptr_q) == QUEUE_W'(u_distrib.count_q));
      for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (in_queue[entry]) begin
          assert (u_distrib.queue_pixel_q[entry].tag.seq
              == SEQ_W'(next_issue + SEQ_W'(QUEUE_W'(QUEUE_W'(entry) - u_distrib.read_ptr_q))));
        end else begin
          assert (!u_distrib.group_valid_q[entry]);
        end
      end
      for (int unsigned stage = 0; stage < MAP_LATENCY; stage++) begin
        if (u_distrib.lookup_valid_q[stage]) begin
          assert (in_queue[u_distrib.lookup_ptr_q[stage]]);
          assert (!u_distrib.group_valid_q[u_distrib.lookup_ptr_q[stage]]);
        end
      end
      if (u_distrib.lookup_valid_q[0] && u_distrib.lookup_valid_q[1]) begin
        assert (u_distrib.lookup_ptr_q[0] != u_distrib.lookup_ptr_q[1]);
      end

      // lanes
      assert (in_lanes_q == lane_pixels);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (lane_fetch[lane]) begin
          assert (lane_fetch_set[lane] != u_distrib.next_set_q[lane]);
          assert (lane_column[lane] == LANE_W'(phase + LANE_W'(lane)));
          assert (lane_degree[lane] >= 1 && lane_degree[lane] <= DEGREE_W'(MAX_DEGREE));
          assert (32'(lane_row[lane]) < rounds(CFG, 32'(lane_degree[lane])));
        end
        if (lane_emit[lane]) begin
          assert (32'(lane_emit_count[lane]) < RESULT_DELAY);
          assert (LANE_W'(phase + LANE_W'(lane_emit_count[lane]) + LANE_W'(lane))
              == LANE_W'(LANES - 1 + RESULT_DELAY));
          assert (lane_emit_set[lane] == (u_distrib.next_set_q[lane] ^ !lane_fetch[lane]));
        end
        if (lane_fetch[lane] && lane_emit[lane]) begin
          assert (32'(lane_emit_count[lane]) + 32'({lane_row[lane], lane_column[lane]})
              <= RESULT_DELAY - 1);
        end
      end

      // sequence window
      assert (32'(out_pixel) + 32'(u_distrib.credit_q) <= CREDITS);
      assert (SEQ_W'(next_issue - u_out_pack.head_q) == SEQ_W'(untaken));
      for (int unsigned s = 0; s < CREDITS; s++) begin
        assert (holders[s] == COUNT_W'(in_window[s]));
      end
    end
  end

  // LANE LATENCY
  // A pixel issued to a lane reaches the packer exactly ROUNDS(d) * LANES + RESULT_DELAY + 1
  // cycles later, counted here per lane and operand set from the issue alone.
  typedef logic [(1 << DEGREE_W)-1:0][7:0] latency_table_t;

  function automatic latency_table_t latency_table();
    latency_table_t table_latency;
    table_latency = '0;
    for (int unsigned degree = 1; degree <= MAX_DEGREE; degree++) begin
      table_latency[degree] = 8'((rounds(CFG, degree) << LANE_W) + RESULT_DELAY);
    end
    return table_latency;
  endfunction

  localparam latency_table_t LATENCY = latency_table();  // issue to packer, less one

  logic [LANES-1:0][1:0]      timed_q;
  logic [LANES-1:0][1:0][7:0] timer_q;
  logic [LANES-1:0][1:0]      due;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned set = 0; set < 2; set++) begin
        due[lane][set] = timed_q[lane][set]
            && (timer_q[lane][set] == LATENCY[operand[lane][set].degree]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timed_q <= '0;
      timer_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned set = 0; set < 2; set++) begin
          timer_q[lane][set] <= timer_q[lane][set] + 1'b1;
          if (due[lane][set]) begin
            timed_q[lane][set] <= 1'b0;
          end
        end
        if (issue[lane]) begin
          timed_q[lane][issue_set[lane]] <= 1'b1;
          timer_q[lane][issue_set[lane]] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      assert (result_valid == (due != '0));
      assert ((CREDITS'(due) & (CREDITS'(due) - 1'b1)) == '0);
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned set = 0; set < 2; set++) begin
          if (timed_q[lane][set]) begin
            assert (timer_q[lane][set] <= LATENCY[operand[lane][set].degree]);
          end
          if (due[lane][set]) begin
            assert (result.tag.seq == operand[lane][set].tag.seq);
          end
        end
        // helper rules: the lane's own fetch and result control against the timers
        if (lane_fetch[lane]) begin
          assert (timed_q[lane][lane_fetch_set[lane]]);
          assert (32'(timer_q[lane][lane_fetch_set[lane]]) == 32'({lane_row[lane], lane_column[lane]}));
        end
        if (lane_emit[lane]) begin
          assert (timed_q[lane][lane_emit_set[lane]]);
          assert (32'(timer_q[lane][lane_emit_set[lane]]) + 32'(lane_emit_count[lane])
              == 32'(LATENCY[operand[lane][lane_emit_set[lane]].degree]) - 1);
        end
        for (int unsigned set = 0; set < 2; set++) begin
          if (timed_q[lane][set]) begin
            assert ((lane_fetch[lane] && lane_fetch_set[lane] == 1'(set))
                || (lane_emit[lane] && lane_emit_set[lane] == 1'(set))
                || (timer_q[lane][set] == LATENCY[operand[lane][set].degree]));
          end
        end
      end
    end
  end

  // PROPERTIES
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      // credits are conserved
      assert (u_distrib.credit_q <= COUNT_W'(CREDITS));
      assert (in_lanes_q <= COUNT_W'(CREDITS));
      assert (u_distrib.credit_q + in_lanes_q + in_buffer == COUNT_W'(CREDITS));

      // no pixel issues without a credit, and one lane at most takes it
      if (issue_fire) begin
        assert (u_distrib.credit_q != '0);
        assert ((issue & (issue - 1'b1)) == '0);
      end

      // a result needs an issued pixel and a free entry
      if (result_valid) begin
        assert (in_lanes_q != '0);
        assert (!u_out_pack.occupied_q[result.tag.seq]);
      end
    end
  end


  // PROGRESS
  // For progress the output is never stalled, and the record of a view is present once a later
  // pixel has reached the distributor, because the next header has closed the view. One issued
  // pixel of free choice is watched up to its output beat.
  localparam int unsigned FETCH_MAX = rounds(CFG, MAX_DEGREE) << LANE_W;
  localparam int unsigned SLACK = FETCH_MAX + RESULT_DELAY + 2 + (CREDITS << 1);
  localparam int unsigned BOUND = SLACK + 2;  // issue to output beat

  logic later_pixel;

  assign later_pixel = in_valid_i || (u_distrib.count_q != '0) || (in_lanes_q != '0)
      || (u_out_pack.occupied_q != '0);

  if (PROGRESS || INPUT_WAIT) begin : g_progress
    assign out_ready = 1'b1;
    assign rec_valid = rec_valid_i || (rec_ready && later_pixel);
  end else begin : g_safety
    assign out_ready = out_ready_i;
    assign rec_valid = rec_valid_i;
  end

  if (PROGRESS) begin : g_watch
    logic watching_q;
    logic [SEQ_W-1:0] watched_seq_q;
    logic [7:0] age_q;
    logic [SEQ_W-1:0] watched_distance;
    logic watched_out;
    logic [7:0] arrival;  // cycles until the last pixel up to the watched one is in the buffer

    assign watched_distance = SEQ_W'(watched_seq_q - u_out_pack.head_q);
    assign watched_out = out_pixel && (SEQ_W'(u_out_pack.head_q - 1'b1) == watched_seq_q);

    always_comb begin
      arrival = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        for (int unsigned set = 0; set < 2; set++) begin
          if (timed_q[lane][set]
              && SEQ_W'(operand[lane][set].tag.seq - u_out_pack.head_q) <= watched_distance
              && 8'(LATENCY[operand[lane][set].degree] - timer_q[lane][set] + 1'b1) > arrival) begin
            arrival = 8'(LATENCY[operand[lane][set].degree] - timer_q[lane][set] + 1'b1);
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        watching_q    <= 1'b0;
        watched_seq_q <= '0;
        age_q         <= '0;
      end else if (!watching_q) begin
        if (issue_fire && watch_i) begin
          watching_q    <= 1'b1;
          watched_seq_q <= u_distrib.head_pixel.tag.seq;
          age_q         <= '0;
        end
      end else begin
        age_q <= age_q + 1'b1;
        if (watched_out) begin
          watching_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && started_q && watching_q) begin
        assert (32'(age_q) < BOUND);

        // helper rules
        assert (32'(watched_distance) < 32'(untaken) || watched_out);
        if (!watched_out) begin
          assert (32'(age_q) + 32'(arrival) + 32'({watched_distance, 1'b0}) + 32'(trailer_next)
              <= SLACK);
        end
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          for (int unsigned set = 0; set < 2; set++) begin
            if (timed_q[lane][set] && !watched_out
                && SEQ_W'(operand[lane][set].tag.seq - u_out_pack.head_q) <= watched_distance) begin
              if (operand[lane][set].tag.seq == watched_seq_q) begin
                assert (timer_q[lane][set] == age_q);
              end else begin
                assert (timer_q[lane][set] > age_q);
              end
            end
          end
        end
      end
    end
  end

  // INPUT WAIT
  // A ready head waits at most GAP cycles for a lane and a credit. After a whole pixel latency
  // without an issue the lanes are empty, so every phase finds a lane ready, and the packer
  // returns a credit within four more cycles (one trailer, one beat, the credit register).
  localparam int unsigned LATENCY_MAX = FETCH_MAX + RESULT_DELAY;
  localparam int unsigned GAP = LATENCY_MAX + 5;
  localparam int unsigned AHEAD_MAX = QUEUE_DEPTH - 1;
  localparam int unsigned READY_AGE = MAP_LATENCY + 1;  // input to group in the queue
  localparam int unsigned WAIT_SLACK = READY_AGE + 32'(times(AHEAD_MAX, GAP));
  localparam int unsigned WAIT_BOUND = MAP_LATENCY + 32'(times(QUEUE_DEPTH, GAP));

  if (INPUT_WAIT) begin : g_input_watch
    logic [        7:0] wait_q;  // cycles the ready head has waited since the last issue
    logic               watching_q;
    logic [  SEQ_W-1:0] watched_seq_q;
    logic [        7:0] age_q;
    logic               watched_issue;
    logic [  SEQ_W-1:0] ahead;
    logic [QUEUE_W-1:0] watched_entry;

    assign watched_issue = issue_fire && (u_distrib.head_pixel.tag.seq == watched_seq_q);
    assign ahead = SEQ_W'(watched_seq_q - next_issue);
    assign watched_entry = QUEUE_W'(u_distrib.read_ptr_q + QUEUE_W'(ahead));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (issue_fire || !u_distrib.head_ready) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        watching_q    <= 1'b0;
        watched_seq_q <= '0;
        age_q         <= '0;
      end else if (!watching_q) begin
        if (accept && watch_i) begin
          watching_q    <= 1'b1;
          watched_seq_q <= seq_q;
          age_q         <= 8'd1;
        end
      end else begin
        age_q <= age_q + 1'b1;
        if (watched_issue) begin
          watching_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni && started_q) begin
        // head wait
        assert (32'(wait_q) < GAP);
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          for (int unsigned set = 0; set < 2; set++) begin
            if (timed_q[lane][set]) begin
              assert (timer_q[lane][set] >= wait_q);
            end
          end
        end
        if (32'(wait_q) > LATENCY_MAX) begin
          assert (timed_q == '0);
          assert (u_distrib.credit_q != '0 || out_pixel || u_out_pack.occupied_q[u_out_pack.head_q]);
        end
        if (32'(wait_q) > LATENCY_MAX + 1) begin
          assert (u_distrib.credit_q != '0 || out_pixel
              || (u_out_pack.occupied_q[u_out_pack.head_q] && !trailer_next));
        end
        if (32'(wait_q) > LATENCY_MAX + 2) begin
          assert (u_distrib.credit_q != '0 || out_pixel);
        end
        if (32'(wait_q) > LATENCY_MAX + 3) begin
          assert (u_distrib.credit_q != '0);
        end

        // lookup order
        for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
          if (in_queue[entry]) begin
            assert (u_distrib.group_valid_q[entry]
                || (u_distrib.lookup_valid_q[0] && u_distrib.lookup_ptr_q[0] == QUEUE_W'(entry))
                || (u_distrib.lookup_valid_q[1] && u_distrib.lookup_ptr_q[1] == QUEUE_W'(entry)));
          end
        end
        if (u_distrib.lookup_valid_q[0]) begin
          assert (u_distrib.lookup_ptr_q[0] == QUEUE_W'(u_distrib.write_ptr_q - 1'b1));
        end
        if (u_distrib.lookup_valid_q[1]) begin
          assert (u_distrib.lookup_ptr_q[1]
              == QUEUE_W'(u_distrib.write_ptr_q - 1'b1 - QUEUE_W'(u_distrib.lookup_valid_q[0])));
        end

        // watched pixel, which each pixel ahead of it delays by GAP cycles at most
        if (watching_q) begin
          assert (age_q != '0 && 32'(age_q) <= WAIT_BOUND);
          assert ((QUEUE_W + 1)'(ahead) < u_distrib.count_q);
          for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
            if (in_queue[entry]
                && QUEUE_W'(QUEUE_W'(entry) - u_distrib.read_ptr_q) < QUEUE_W'(ahead)) begin
              assert (u_distrib.group_valid_q[entry] || (age_q == 8'd1
                  && u_distrib.lookup_valid_q[1] && u_distrib.lookup_ptr_q[1] == QUEUE_W'(entry)));
            end
          end
          if (age_q == 8'd1) begin
            assert (u_distrib.lookup_valid_q[0] && u_distrib.lookup_ptr_q[0] == watched_entry);
          end
          if (age_q == 8'd2) begin
            assert (u_distrib.lookup_valid_q[1] && u_distrib.lookup_ptr_q[1] == watched_entry);
          end
          if (32'(age_q) >= READY_AGE) begin
            assert (u_distrib.group_valid_q[watched_entry]);
            assert (32'(age_q) + 32'(times(32'(ahead), GAP)) <= WAIT_SLACK + 32'(wait_q));
          end
        end
      end
    end
  end

endmodule
