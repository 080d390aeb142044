// Count-rate corrector: segmented quadratic gain from the pixel total, one product a cycle.
module pmd_rate_corr
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG           = PMD_CFG_DEFAULT,
    parameter type      raw_pixel_t   = logic,
    parameter type      corr_pixel_t  = logic,
    parameter type      table_write_t = logic
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic       in_valid_i,
    output logic       in_ready_o,
    input  raw_pixel_t in_data_i,

    output logic        out_valid_o,
    input  logic        out_ready_i,
    output corr_pixel_t out_data_o,

    input pmd_params_t [1:0] params_i,
    input pmd_select_t [1:0] select_i,

    input logic         table_write_valid_i,
    input table_write_t table_write_i
);

  localparam int unsigned BINS = CFG.BINS;
  localparam int unsigned BIN_W = clog2_min1(BINS);
  localparam int unsigned TOTAL_W = COUNT_W + $clog2(BINS);
  localparam int unsigned SEGMENT_W = $clog2(RATE_SEGMENTS);
  localparam int unsigned FRAC_W = 16;  // dx as an unsigned Q0.16 fraction
  localparam int unsigned OPERAND_B_W = 16;
  localparam int unsigned PRODUCT_W = COEF_W + OPERAND_B_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned GAIN_SHIFT = 16;
  localparam int unsigned BIN_SHIFT = 20;

  // Modulo schedule of the multiplier, one period a pixel. With M1 (g2 times dx) in slot 0 and
  // M2 (t1 times dx) in slot 2, bin products fill slots 4 to PERIOD-1 of their own period and
  // slots 1 and 3 of the next. At BINS 2 the period is stretched to 5 so that two pixel
  // contexts still cover a pixel from its handshake to its last count read.
  localparam int unsigned PERIOD = (BINS + 2 > 5) ? BINS + 2 : 5;
  localparam int unsigned PHASE_W = $clog2(PERIOD);
  localparam logic [PHASE_W-1:0] PHASE_LAST = PHASE_W'(PERIOD - 1);
  localparam logic [PHASE_W-1:0] HANDSHAKE_PHASE = PHASE_W'(PERIOD - 3);
  localparam int unsigned LATE_BIN_1 = PERIOD - 4;  // bin in slot 1 of the next period
  localparam int unsigned LATE_BIN_3 = PERIOD - 3;  // bin in slot 3, if any
  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(BINS - 1);

  typedef enum logic [1:0] {
    OP_IDLE,
    OP_T1,
    OP_T2,
    OP_BIN
  } op_kind_e;

  typedef enum logic [1:0] {
    COEF_G0,
    COEF_G1,
    COEF_G2
  } coef_pick_e;

  // SCHEDULE STATE
  logic       [     PHASE_W-1:0] phase_q;
  logic       [     PHASE_W-1:0] slot;  // phase of the next cycle unless stalled
  logic                          current_q;  // context whose M1 opens this period
  logic       [             1:0] live_q;  // context still has products to issue
  logic                          stall;

  // PIXEL CONTEXTS
  raw_pixel_t                    context_q                                        [2];
  logic       [        BINS-1:0] starved_raw_q                                    [2];
  logic       [             1:0] saturated_q;

  // FRONT
  logic                          handshake;
  logic                          next_context;
  logic       [     TOTAL_W-1:0] total;
  logic       [        BINS-1:0] starved_raw;
  logic                          saturated;
  logic       [     COUNT_W-1:0] starve_min;
  logic       [     COUNT_W-1:0] sat_level;
  logic       [     TOTAL_W-1:0] total_q;
  logic       [RATE_SHIFT_W-1:0] shift_q;
  logic                          copy_q;
  logic       [      FRAC_W-1:0] dxf_q;

  assign next_context = !current_q;
  assign in_ready_o   = (phase_q == HANDSHAKE_PHASE) && !stall;
  assign handshake    = in_valid_i && in_ready_o;
  assign starve_min   = params_i[in_data_i.tag.epoch].starve_min;
  assign sat_level    = params_i[in_data_i.tag.epoch].sat_level;

  always_comb begin
    total       = '0;
    starved_raw = '0;
    saturated   = 1'b0;
    for (int unsigned b = 0; b < BINS; b++) begin
      total          = total + TOTAL_W'(in_data_i.count[b]);
      starved_raw[b] = in_data_i.count[b] < starve_min;
      saturated      = saturated | (in_data_i.count[b] >= sat_level);
    end
  end

  always_ff @(posedge clk_i) begin
    if (handshake) begin
      context_q[next_context]     <= in_data_i;
      starved_raw_q[next_context] <= starved_raw;
      saturated_q[next_context]   <= saturated;
      total_q                     <= total;
      shift_q                     <= params_i[in_data_i.tag.epoch].rate_shift;
      copy_q                      <= select_i[in_data_i.tag.epoch].rate;
    end
  end

  // SEGMENT AND FRACTION
  localparam int unsigned SHIFTED_W = TOTAL_W + FRAC_W;

  logic [SHIFTED_W-1:0] shifted;
  logic [   FRAC_W-1:0] end_fraction;
  logic                 beyond_table;
  logic [SEGMENT_W-1:0] segment_d;

  // one right shift of {total, 16'b0} gives the segment above and dx << (16 - shift) below
  assign shifted = {total_q, FRAC_W'(0)} >> shift_q;
  assign end_fraction = ~({FRAC_W{1'b1}} >> shift_q);
  assign beyond_table = (shifted[SHIFTED_W-1:FRAC_W] > TOTAL_W'(RATE_SEGMENTS - 1));
  assign segment_d = beyond_table ? SEGMENT_W'(RATE_SEGMENTS - 1) : shifted[FRAC_W+:SEGMENT_W];

  always_ff @(posedge clk_i) begin
    if (phase_q == HANDSHAKE_PHASE + 1'b1 && !stall) begin
      dxf_q <= beyond_table ? end_fraction : shifted[FRAC_W-1:0];
    end
  end

  // RATE TABLE
  // Both copies share one RAM with the copy as the top address bit. An entry takes two words,
  // {g1, g0} at the even address and g2 at the odd one, so that every write beat fills a word of
  // its own. The loader writes only a copy that no pixel reads, so the ports never meet on one
  // address.
  localparam int unsigned RATE_WORD_W = 2 * COEF_W;
  localparam int unsigned RATE_ADDR_W = 1 + SEGMENT_W + 1;
  localparam int unsigned RATE_DEPTH = 1 << RATE_ADDR_W;

  logic                   table_hit;
  logic [    PHASE_W-1:0] read_phase;
  logic                   rate_read;
  logic                   rate_read_high;
  logic [RATE_ADDR_W-1:0] rate_read_addr;
  logic [RATE_ADDR_W-1:0] rate_write_addr;
  logic [RATE_WORD_W-1:0] rate_write_data;
  logic [RATE_WORD_W-1:0] rate_read_data;

  assign table_hit = table_write_valid_i && (table_write_i.table_id == TABLE_RATE);
  assign rate_write_addr = {table_write_i.copy, table_write_i.addr[SEGMENT_W:0]};
  assign rate_write_data = {table_write_i.data[32+:COEF_W], table_write_i.data[0+:COEF_W]};

  // Read data is valid only in the cycle after the read, so each cycle reads the word that the
  // next one takes (g2 for M1, {g1, g0} for the addends of phases 0 and 2), again while stalled.
  // The segment comes straight from total_q, which holds until the next handshake. copy_q is
  // the copy of the newest pixel, which is live whenever any pixel is, so no read meets a
  // loader write.
  assign read_phase = stall ? phase_q : slot;
  assign rate_read_high = (read_phase == PHASE_LAST);
  assign rate_read = (rate_read_high || read_phase == 0 || read_phase == 2) && (live_q != '0);
  assign rate_read_addr = {copy_q, segment_d, rate_read_high};

  pmd_ram_1r1w #(
      .DEPTH(RATE_DEPTH),
      .WIDTH(RATE_WORD_W)
  ) u_rate_ram (
      .clk_i  (clk_i),
      .re_i   (rate_read),
      .raddr_i(rate_read_addr),
      .rdata_o(rate_read_data),
      .we_i   (table_hit),
      .waddr_i(rate_write_addr),
      .wdata_i(rate_write_data)
  );

  // COEFFICIENT READ
  // g2 and g0 both sit in the low half of their words.
  coef_pick_e              coef_pick;
  logic       [COEF_W-1:0] coef_read;

  assign coef_read = (coef_pick == COEF_G1) ? rate_read_data[COEF_W+:COEF_W] :
      rate_read_data[0+:COEF_W];

  // OPERAND SELECT
  op_kind_e             load_kind;
  logic                 load_context;
  logic     [BIN_W-1:0] load_bin;
  logic                 load_first_bin;
  logic                 load_live;

  assign slot = (phase_q == PHASE_LAST) ? '0 : phase_q + 1'b1;

  always_comb begin
    load_kind      = OP_IDLE;
    load_context   = current_q;
    load_bin       = '0;
    load_first_bin = 1'b0;
    coef_pick      = COEF_G2;
    if (slot == 0) begin
      load_kind    = OP_T1;
      load_context = next_context;
    end else if (slot == 2) begin
      load_kind = OP_T2;
    end else if (slot == 1) begin
      load_kind    = OP_BIN;
      load_context = next_context;
      load_bin     = BIN_W'(LATE_BIN_1);
    end else if (slot == 3) begin
      if (LATE_BIN_3 < BINS) begin
        load_kind    = OP_BIN;
        load_context = next_context;
        load_bin     = BIN_W'(LATE_BIN_3);
      end
    end else begin
      load_kind      = OP_BIN;
      load_bin       = BIN_W'(slot - 3'd4);
      load_first_bin = (slot == 4);
    end
    if (phase_q == 0) begin
      coef_pick = COEF_G1;
    end else if (phase_q == 2) begin
      coef_pick = COEF_G0;
    end
  end

  assign load_live = live_q[load_context];

  // MULTIPLIER PIPELINE
  logic signed [     COEF_W-1:0] operand_a_q;
  logic        [OPERAND_B_W-1:0] operand_b_q;
  op_kind_e                      operand_kind_q;
  logic                          operand_context_q;
  logic        [      BIN_W-1:0] operand_bin_q;
  logic                          operand_starved_q;
  logic signed [  PRODUCT_W-1:0] product_q;
  op_kind_e                      product_kind_q;
  logic                          product_context_q;
  logic        [      BIN_W-1:0] product_bin_q;
  logic                          product_starved_q;
  logic signed [     COEF_W-1:0] addend_q;
  logic signed [     COEF_W-1:0] gain_q;
  logic signed [     COEF_W-1:0] post_gain;
  logic        [     CORR_W-1:0] post_count;
  logic signed [     COEF_W-1:0] operand_a;
  logic        [OPERAND_B_W-1:0] operand_b;

  always_comb begin
    operand_a = gain_q;
    operand_b = context_q[load_context].count[load_bin];
    unique case (load_kind)
      OP_T1: begin
        operand_a = coef_read;
        operand_b = dxf_q;
      end
      OP_T2: begin
        operand_a = post_gain;
        operand_b = dxf_q;
      end
      default: begin
        if (load_first_bin) begin
          operand_a = post_gain;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_kind_q <= OP_IDLE;
      product_kind_q <= OP_IDLE;
    end else if (!stall) begin
      operand_kind_q <= load_live ? load_kind : OP_IDLE;
      product_kind_q <= operand_kind_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!stall) begin
      operand_a_q       <= operand_a;
      operand_b_q       <= operand_b;
      operand_context_q <= load_context;
      operand_bin_q     <= load_bin;
      operand_starved_q <= starved_raw_q[load_context][load_bin];
      product_q         <= operand_a_q * $signed({1'b0, operand_b_q});
      product_context_q <= operand_context_q;
      product_bin_q     <= operand_bin_q;
      product_starved_q <= operand_starved_q;
      if (phase_q == 0 || phase_q == 2) begin
        addend_q <= coef_read;
      end
      if (product_kind_q == OP_T2) begin
        gain_q <= post_gain;
      end
    end
  end

  // ROUND AND SATURATE
  localparam int unsigned GAIN_SUM_W = SUM_W - GAIN_SHIFT;
  localparam int unsigned BIN_SUM_W = SUM_W - BIN_SHIFT;

  logic signed [     SUM_W-1:0] post_addend;
  // verilator lint_off UNUSEDSIGNAL
  // The low bits of the sum are rounded away.
  logic signed [     SUM_W-1:0] post_sum;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [GAIN_SUM_W-1:0] gain_sum;
  logic signed [ BIN_SUM_W-1:0] bin_sum;

  // the coefficient rides above the rounding constant, so one adder does both
  assign post_addend = (product_kind_q == OP_BIN) ? SUM_W'(1) <<< (BIN_SHIFT - 1) :
      {{(SUM_W - COEF_W - GAIN_SHIFT) {addend_q[COEF_W-1]}}, addend_q, 1'b1, (GAIN_SHIFT - 1)'(0)};
  assign post_sum = SUM_W'(product_q) + post_addend;
  assign gain_sum = post_sum[SUM_W-1:GAIN_SHIFT];
  assign bin_sum = post_sum[SUM_W-1:BIN_SHIFT];

  always_comb begin
    if (gain_sum > GAIN_SUM_W'((1 << (COEF_W - 1)) - 1)) begin
      post_gain = {1'b0, {(COEF_W - 1) {1'b1}}};
    end else if (gain_sum < -GAIN_SUM_W'(1 << (COEF_W - 1))) begin
      post_gain = {1'b1, {(COEF_W - 1) {1'b0}}};
    end else begin
      post_gain = gain_sum[COEF_W-1:0];
    end
    if (bin_sum < 0) begin
      post_count = '0;
    end else if (bin_sum > BIN_SUM_W'((1 << CORR_W) - 1)) begin
      post_count = '1;
    end else begin
      post_count = bin_sum[CORR_W-1:0];
    end
  end

  // ASSEMBLY
  corr_pixel_t assembly_q;
  logic        assembly_done_q;
  logic        bin_write;
  logic        transfer;
  corr_pixel_t out_q;
  logic        out_valid_q;
  corr_pixel_t out_d;

  // Stall the whole schedule while a finished pixel waits for the output register and a
  // product of the next pixel is due. Only registers decide it, so in_ready_o never
  // depends on out_ready_i.
  assign stall = assembly_done_q && out_valid_q && (product_kind_q == OP_BIN);
  assign bin_write = (product_kind_q == OP_BIN) && !stall;
  assign transfer = assembly_done_q && (!out_valid_q || out_ready_i);

  always_ff @(posedge clk_i) begin
    if (bin_write) begin
      assembly_q.count[product_bin_q]   <= post_count;
      assembly_q.starved[product_bin_q] <= product_starved_q || (post_count == '0);
      if (product_bin_q == '0) begin
        assembly_q.tag <= context_q[product_context_q].tag;
        assembly_q.flux <= context_q[product_context_q].flux;
        assembly_q.tag.flags[FLAG_SATURATED] <=
            context_q[product_context_q].tag.flags[FLAG_SATURATED] ||
            (saturated_q[product_context_q] &&
             !context_q[product_context_q].tag.flags[FLAG_PADDED]);
      end
    end
  end

  // OUTPUT REGISTER
  always_comb begin
    out_d = assembly_q;
    if (!assembly_q.tag.flags[FLAG_PADDED] && (assembly_q.starved != '0)) begin
      out_d.tag.flags[FLAG_STARVED] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (transfer) begin
      out_q <= out_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_q;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q         <= '0;
      current_q       <= 1'b0;
      live_q          <= '0;
      assembly_done_q <= 1'b0;
      out_valid_q     <= 1'b0;
    end else begin
      if (!stall) begin
        phase_q <= (phase_q == PHASE_LAST) ? '0 : phase_q + 1'b1;
        if (phase_q == PHASE_LAST) begin
          current_q <= next_context;
        end
        if (load_kind == OP_BIN && load_bin == LAST_BIN) begin
          live_q[load_context] <= 1'b0;
        end
        if (handshake) begin
          live_q[next_context] <= 1'b1;
        end
      end

      if (transfer) begin
        assembly_done_q <= 1'b0;
      end
      if (bin_write && product_bin_q == LAST_BIN) begin
        assembly_done_q <= 1'b1;
      end

      if (transfer) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ))
  else $error("input pixel changed while stalled");

  output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("output changed while stalled");

  phase_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(phase_q) < PERIOD)
  else $error("phase %0d out of range", phase_q);

  context_free_at_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake |-> !live_q[next_context] ||
      (load_kind == OP_BIN && load_bin == LAST_BIN && load_context == next_context))
  else $error("pixel context overwritten while in use");

  assembly_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bin_write && assembly_done_q |-> transfer)
  else $error("finished pixel overwritten before the output took it");

  gain_ready_for_bins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      operand_kind_q == OP_BIN && operand_bin_q == '0 && $past(
      !stall
  ) |-> $past(
      product_kind_q
  ) == OP_T2)
  else $error("first bin issued without its gain");

  rate_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_hit |-> 32'(table_write_i.addr) < (RATE_SEGMENTS << 1))
  else $error("rate table write address out of range");

  rate_write_misses_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_read && table_hit |-> rate_write_addr != rate_read_addr)
  else $error("rate table write hit the entry being read");

  // PROGRESS
  // Up to four pixels can be inside the stage, so a pixel can meet four output stall runs. The
  // proof at R = 3 reaches the tighter 3R + 6, which long stalls from the neighbour unit exceed.
  pmd_progress_check #(
      .WAIT_BASE     (PERIOD - 1),
      .WAIT_STALLS   (1),
      .LATENCY_BASE  ((PERIOD << 1) + 4),
      .LATENCY_STALLS(4)
  ) u_progress_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_i (in_ready_o),
      .out_valid_i(out_valid_o),
      .out_ready_i(out_ready_i),
      .exempt_i   (1'b0)
  );

`endif

endmodule
