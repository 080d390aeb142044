// One Horner lane: slot fetch on its own bank phase, pre-add, multiply and stack accumulate.
module pmd_horner_lane
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG             = PMD_CFG_DEFAULT,
    parameter int unsigned LANE            = 0,
    parameter type         lane_operand_t  = logic,
    parameter type         result_t        = logic,
    parameter type         coef_request_t  = logic,
    parameter type         coef_response_t = logic
) (
    input logic clk_i,
    // Assertions use the reset in disable iff, which Verilator counts as a synchronous use.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic [clog2_min1(CFG.LANES)-1:0] phase_i,

    // pixel start
    input  logic                issue_i,
    input  logic                issue_set_i,
    input  lane_operand_t [1:0] operand_i,
    output logic                ready_o,

    // coefficient fetch
    output coef_request_t  coef_req_o,
    input  coef_response_t coef_rsp_i,

    // result
    output logic    result_valid_o,
    output result_t result_o
);

  // SIZES
  localparam int unsigned BINS = CFG.BINS;
  localparam int unsigned MATERIALS = CFG.MATERIALS;
  localparam int unsigned MAX_DEGREE = CFG.MAX_DEGREE;
  localparam int unsigned LANES = CFG.LANES;
  localparam int unsigned SLOT_GROUPS = slot_groups(CFG);
  localparam int unsigned LANE_W = clog2_min1(LANES);
  localparam int unsigned ROW_W = row_width(CFG);
  localparam int unsigned BIN_W = clog2_min1(BINS);
  localparam int unsigned MATERIAL_W = clog2_min1(SLOT_GROUPS);
  localparam int unsigned SUM_W = ACC_W + 1;  // pre-add and stack sums before saturation
  localparam int unsigned PRODUCT_W = COEF_W + X_W + 1;
  localparam int unsigned WIDE_W = ACC_W + 16 + 1;  // stack with 16 fraction bits, plus sign
  localparam int unsigned RESULT_DELAY = COEF_LATENCY + 3;  // last fetch to result registers
  localparam int unsigned EMIT_W = $clog2(RESULT_DELAY);
  localparam int unsigned DEGREES = 1 << DEGREE_W;

  localparam logic [LANE_W-1:0] START_PHASE = LANE_W'(LANES - 1 - LANE);
  localparam logic [LANE_W-1:0] LAST_COLUMN = LANE_W'(LANES - 1);
  localparam logic [LANE_W-1:0] WALK_COLUMN = LANE_W'(COEF_LATENCY - 1);

  // last bank row of a pixel, by degree
  typedef logic [DEGREES-1:0][ROW_W-1:0] row_table_t;

  function automatic row_table_t last_row_table();
    row_table_t table_rows;
    table_rows = '0;
    for (int unsigned degree = 1; degree <= MAX_DEGREE; degree++) begin
      table_rows[degree] = ROW_W'(rounds(CFG, degree) - 1);
    end
    return table_rows;
  endfunction

  localparam row_table_t LAST_ROW = last_row_table();

  // FETCH SIDE
  logic                                                    fetch_active_q;
  logic                                                    fetch_set_q;
  logic        [    LANE_W-1:0]                            column_q;
  logic        [     ROW_W-1:0]                            row_q;
  logic        [  DEGREE_W-1:0]                            fetch_degree;
  logic                                                    fetch_last;
  logic                                                    walk_start;

  // SLOT WALKER
  logic                                                    walk_active_q;
  logic                                                    walk_set_q;
  logic        [MATERIAL_W-1:0]                            material_q;
  logic        [  DEGREE_W-1:0]                            depth_q;
  logic        [MAX_DEGREE-1:0][     BIN_W-1:0]            path_q;  // v1 at index 0
  logic        [  DEGREE_W-1:0]                            walk_degree;
  logic        [     BIN_W-1:0]                            last_index;
  logic        [       X_W-1:0]                            operand_x;
  logic                                                    walk_root;
  logic                                                    material_last;
  logic                                                    slot_live;

  // STACK
  logic        [ MATERIALS-1:0][MAX_DEGREE-1:0][ACC_W-1:0] stack_q;  // S[m][k+1] at [m][k]
  logic        [ MATERIALS-1:0][MAX_DEGREE-1:0]            empty_q;

  // STAGE 0
  logic        [     ACC_W-1:0]                            upper;
  logic signed [     SUM_W-1:0]                            pre_sum;
  logic                                                    pre_fits;
  logic        [    COEF_W-1:0]                            pre_operand;
  logic                                                    range_pre;

  // STAGE 1
  logic                                                    s1_valid_q;
  logic                                                    s1_root_q;
  logic                                                    s1_set_q;
  logic        [MATERIAL_W-1:0]                            s1_material_q;
  logic        [  DEGREE_W-1:0]                            s1_depth_q;
  logic signed [     SUM_W-1:0]                            s1_operand_q;
  logic        [       X_W-1:0]                            s1_x_q;
  logic signed [ PRODUCT_W-1:0]                            product;
  logic                                                    root_fits;
  logic        [     ACC_W-1:0]                            root_value;
  logic                                                    range_root;

  // STAGE 2
  logic                                                    s2_valid_q;
  logic                                                    s2_root_q;
  logic                                                    s2_set_q;
  logic        [MATERIAL_W-1:0]                            s2_material_q;
  logic        [  DEGREE_W-1:0]                            s2_depth_q;
  logic signed [ PRODUCT_W-1:0]                            s2_value_q;
  logic        [     ACC_W-1:0]                            own;
  /* verilator lint_off UNUSEDSIGNAL */
  // the low half only carries into the stack bits
  logic signed [    WIDE_W-1:0]                            wide_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [     SUM_W-1:0]                            acc_sum;
  logic                                                    acc_fits;
  logic        [     ACC_W-1:0]                            acc_value;
  logic                                                    range_acc;

  // RANGE AND RESULT
  logic        [           1:0]                            range_q;
  logic                                                    emit_pending_q;
  logic        [    EMIT_W-1:0]                            emit_count_q;
  logic                                                    emit_set_q;

  // FETCH SIDE
  assign fetch_degree = operand_i[fetch_set_q].degree;
  assign fetch_last = fetch_active_q && (column_q == LAST_COLUMN)
      && (row_q == LAST_ROW[fetch_degree]);
  assign ready_o = (phase_i == START_PHASE) && (!fetch_active_q || fetch_last);
  assign walk_start = fetch_active_q && (row_q == '0) && (column_q == WALK_COLUMN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      fetch_set_q    <= 1'b0;
      column_q       <= '0;
      row_q          <= '0;
    end else if (issue_i) begin
      fetch_active_q <= 1'b1;
      fetch_set_q    <= issue_set_i;
      column_q       <= '0;
      row_q          <= '0;
    end else if (fetch_active_q) begin
      column_q <= column_q + 1'b1;
      if (column_q == LAST_COLUMN) begin
        row_q <= row_q + 1'b1;
      end
      if (fetch_last) begin
        fetch_active_q <= 1'b0;
      end
    end
  end

  // Slot k of the pixel is on bank k mod LANES, which the store routes to this lane exactly when
  // the column counter matches the phase offset, so the request needs no bank field.
  always_comb begin
    coef_req_o       = '0;
    coef_req_o.valid = fetch_active_q;
    coef_req_o.addr  = {row_q, operand_i[fetch_set_q].group};
  end

  // SLOT WALKER
  // Runs COEF_LATENCY cycles behind the fetch so that each slot meets its coefficient.
  assign walk_degree = operand_i[walk_set_q].degree;
  assign walk_root = (depth_q == '0);
  assign material_last = (material_q == MATERIAL_W'(SLOT_GROUPS - 1));
  if (MATERIALS < SLOT_GROUPS) begin : g_idle_slots
    assign slot_live = walk_active_q && (material_q < MATERIAL_W'(MATERIALS));
  end else begin : g_no_idle_slots
    assign slot_live = walk_active_q;
  end

  always_comb begin
    operand_x = '0;
    for (int unsigned bin = 0; bin < BINS; bin++) begin
      operand_x = operand_x | (operand_i[walk_set_q].x[bin] & {X_W{last_index == BIN_W'(bin)}});
    end
  end

  always_comb begin
    last_index = '0;
    for (int unsigned level = 1; level <= MAX_DEGREE; level++) begin
      if (depth_q == DEGREE_W'(level)) begin
        last_index = path_q[level-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_set_q    <= 1'b0;
      material_q    <= '0;
      depth_q       <= '0;
      path_q        <= '0;
    end else if (walk_start) begin
      walk_active_q <= 1'b1;
      walk_set_q    <= fetch_set_q;
      material_q    <= '0;
      depth_q       <= fetch_degree;
      path_q        <= '0;
    end else if (walk_active_q) begin
      if (!material_last) begin
        material_q <= material_q + 1'b1;
      end else begin
        material_q <= '0;
        if (walk_root) begin
          walk_active_q <= 1'b0;
        end else if (last_index != BIN_W'(BINS - 1)) begin
          // next sibling, then down its leftmost branch to a leaf
          depth_q <= walk_degree;
          for (int unsigned level = 1; level <= MAX_DEGREE; level++) begin
            if (DEGREE_W'(level) >= depth_q) begin
              path_q[level-1] <= last_index + 1'b1;
            end
          end
        end else begin
          depth_q <= depth_q - 1'b1;
        end
      end
    end
  end

  // STAGE 0: PRE-ADD
  // A leaf needs no test of its own: the level below it is never written at this degree, so its
  // empty flag is still set from the end of the previous pixel.
  always_comb begin
    upper = '0;
    for (int unsigned material = 0; material < MATERIALS; material++) begin
      for (int unsigned level = 0; level < MAX_DEGREE; level++) begin
        upper = upper | (stack_q[material][level] & {ACC_W{
            (material_q == MATERIAL_W'(material)) && (depth_q == DEGREE_W'(level))
            && !empty_q[material][level]}});
      end
    end
  end

  assign pre_sum = $signed({upper[ACC_W-1], upper}) + SUM_W'($signed(coef_rsp_i));
  assign pre_fits = (pre_sum[SUM_W-1:COEF_W-1] == '0) || (pre_sum[SUM_W-1:COEF_W-1] == '1);
  assign pre_operand = pre_fits ? pre_sum[COEF_W-1:0]
      : {pre_sum[SUM_W-1], {(COEF_W - 1) {~pre_sum[SUM_W-1]}}};
  assign range_pre = slot_live && !walk_root && !pre_fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= slot_live;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_root_q     <= walk_root;
    s1_set_q      <= walk_set_q;
    s1_material_q <= material_q;
    s1_depth_q    <= depth_q;
    s1_operand_q  <= walk_root ? pre_sum : SUM_W'($signed(pre_operand));
    s1_x_q        <= operand_x;
  end

  // STAGE 1: MULTIPLY
  // The root has no multiply, its sum is saturated here instead of in stage 2.
  assign product = $signed(s1_operand_q[COEF_W-1:0]) * $signed({1'b0, s1_x_q});
  assign root_fits = (s1_operand_q[SUM_W-1] == s1_operand_q[ACC_W-1]);
  assign root_value = root_fits ? s1_operand_q[ACC_W-1:0]
      : {s1_operand_q[SUM_W-1], {(ACC_W - 1) {~s1_operand_q[SUM_W-1]}}};
  assign range_root = s1_valid_q && s1_root_q && !root_fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_root_q     <= s1_root_q;
    s2_set_q      <= s1_set_q;
    s2_material_q <= s1_material_q;
    s2_depth_q    <= s1_depth_q;
    s2_value_q    <= s1_root_q ? PRODUCT_W'($signed(root_value)) : product;
  end

  // STAGE 2: ACCUMULATE
  always_comb begin
    own = '0;
    for (int unsigned material = 0; material < MATERIALS; material++) begin
      for (int unsigned level = 0; level < MAX_DEGREE; level++) begin
        own = own | (stack_q[material][level] & {ACC_W{
            (s2_material_q == MATERIAL_W'(material)) && (s2_depth_q == DEGREE_W'(level + 1))
            && !empty_q[material][level]}});
      end
    end
  end

  // own + rnd(product, 16) as one add: the rounding half sits below the stack's binary point
  assign wide_sum = $signed({own[ACC_W-1], own, 16'h8000}) + WIDE_W'(s2_value_q);
  assign acc_sum = wide_sum[WIDE_W-1:16];
  assign acc_fits = (acc_sum[SUM_W-1] == acc_sum[ACC_W-1]);
  assign acc_value = acc_fits ? acc_sum[ACC_W-1:0]
      : {acc_sum[SUM_W-1], {(ACC_W - 1) {~acc_sum[SUM_W-1]}}};
  assign range_acc = s2_valid_q && !s2_root_q && !acc_fits;

  // The root leaves its result in the first level, which is marked empty for the next pixel. The
  // next pixel writes that level at the end of the result cycle at the earliest (degree 1).
  always_ff @(posedge clk_i) begin
    for (int unsigned material = 0; material < MATERIALS; material++) begin
      if (s2_valid_q && (s2_material_q == MATERIAL_W'(material))) begin
        if (s2_root_q) begin
          stack_q[material][0] <= s2_value_q[ACC_W-1:0];
        end
        for (int unsigned level = 0; level < MAX_DEGREE; level++) begin
          if (!s2_root_q && (s2_depth_q == DEGREE_W'(level + 1))) begin
            stack_q[material][level] <= acc_value;
          end
        end
      end
    end
  end

  // A level reads as zero until written, so the stack needs no clearing writes or reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= '1;
    end else begin
      for (int unsigned material = 0; material < MATERIALS; material++) begin
        if (s2_valid_q && (s2_material_q == MATERIAL_W'(material))) begin
          for (int unsigned level = 0; level < MAX_DEGREE; level++) begin
            if (s2_depth_q == DEGREE_W'(level)) begin
              empty_q[material][level] <= 1'b1;
            end
            if (!s2_root_q && (s2_depth_q == DEGREE_W'(level + 1))) begin
              empty_q[material][level] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // RANGE PER OPERAND SET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_q <= '0;
    end else begin
      for (int unsigned set_index = 0; set_index < 2; set_index++) begin
        if ((range_pre && (walk_set_q == 1'(set_index))) || (range_root && (s1_set_q == 1'(set_index)))
            || (range_acc && (s2_set_q == 1'(set_index)))) begin
          range_q[set_index] <= 1'b1;
        end else if (walk_start && (fetch_set_q == 1'(set_index))) begin
          range_q[set_index] <= 1'b0;
        end
      end
    end
  end

  // RESULT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_pending_q <= 1'b0;
      emit_count_q   <= '0;
      emit_set_q     <= 1'b0;
    end else if (fetch_last) begin
      emit_pending_q <= 1'b1;
      emit_count_q   <= EMIT_W'(RESULT_DELAY - 1);
      emit_set_q     <= fetch_set_q;
    end else if (emit_pending_q) begin
      if (emit_count_q == '0) begin
        emit_pending_q <= 1'b0;
      end else begin
        emit_count_q <= emit_count_q - 1'b1;
      end
    end
  end

  assign result_valid_o = emit_pending_q && (emit_count_q == '0);

  always_comb begin
    result_o = '0;
    result_o.tag = operand_i[emit_set_q].tag;
    result_o.tag.flags[FLAG_RANGE] = operand_i[emit_set_q].tag.flags[FLAG_RANGE] | range_q[emit_set_q];
    for (int unsigned material = 0; material < MATERIALS; material++) begin
      result_o.acc[material] = stack_q[material][0];
    end
  end

  // BUILD CHECKS
  if (LANES < COEF_LATENCY || (LANES & (LANES - 1)) != 0) begin : g_lanes_check
    $error("LANES must be a power of two of at least COEF_LATENCY");
  end
  if (SLOT_GROUPS < 3) begin : g_groups_check
    $error("the stack loop needs three slots between two uses of one material");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [1:0] set_busy;

  always_comb begin
    for (int unsigned set_index = 0; set_index < 2; set_index++) begin
      set_busy[set_index] = (fetch_active_q && (fetch_set_q == 1'(set_index)))
          || (walk_active_q && (walk_set_q == 1'(set_index)))
          || (s1_valid_q && (s1_set_q == 1'(set_index)))
          || (s2_valid_q && (s2_set_q == 1'(set_index)))
          || (emit_pending_q && (emit_set_q == 1'(set_index)));
    end
  end

  issue_on_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> ready_o);

  set_not_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !set_busy[issue_set_i]);

  fetch_on_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_active_q |-> column_q == LANE_W'(phase_i + LANE_W'(LANE)));

  degree_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_active_q |-> fetch_degree >= 1 && fetch_degree <= DEGREE_W'(MAX_DEGREE));

  walk_done_before_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_start |-> !walk_active_q || (walk_root && material_last));

  stack_clean_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_live && depth_q == walk_degree && path_q == '0 |-> empty_q[material_q] == '1);

  result_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o |-> !(walk_active_q && walk_set_q == emit_set_q)
      && !(s1_valid_q && s1_set_q == emit_set_q) && !(s2_valid_q && s2_set_q == emit_set_q));

  result_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      emit_pending_q && !result_valid_o |-> !(s2_valid_q && s2_set_q != emit_set_q && s2_depth_q == 1));

  one_result_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_last |-> !emit_pending_q);
`endif

endmodule
