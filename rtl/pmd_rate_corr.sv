// Count-rate corrector with optional spectral pile-up correction, one product a cycle.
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
  localparam int unsigned SPILL_SHIFT = PILEUP_FRACTION_W;
  localparam int unsigned SPILL_W = COUNT_W + 1;  // signed spill, below 2^16 in magnitude
  localparam int unsigned PILED_W = COUNT_W + 3;  // n_b - s_b + s_(b+1), within (-2^17, 3 * 2^16)
  localparam int unsigned PILEUP_BIN_W = pileup_bin_width(CFG);
  localparam logic [BIN_W-1:0] LAST_BIN = BIN_W'(BINS - 1);

  // SCHEDULES
  // A pixel runs the schedule of its own mode. Slot t of a pixel is the cycle in which its
  // product t has its operands registered, and its operands are loaded at age t + 2, the age
  // being the count of unstalled cycles since the pixel's handshake. With pile-up correction off
  // the products follow the period max(BINS + 2, 5) as before: M1 (g2 times dx) in slot 0,
  // M2 (t1 times dx) in slot 2 and the bins from slot 4, the last two of them in slots
  // PERIOD + 1 and PERIOD + 3 when the period is short. With pile-up correction on the period
  // is 3 * BINS. Each k_b feeds its spill s_b two slots later through the round-and-saturate
  // path, and a bin takes its spills three or more slots after they were issued. At BINS 2 and 3
  // the last bins fall into the next period.
  localparam int unsigned RATE_PERIOD = (BINS + 2 > 5) ? BINS + 2 : 5;
  localparam int unsigned PILEUP_PERIOD = 3 * BINS;
  localparam int unsigned AGE_W = $clog2((PILEUP_PERIOD << 1) + 3);
  localparam int unsigned AGES = 1 << AGE_W;
  localparam logic [AGE_W-1:0] AGE_IDLE = AGE_W'(AGES - 1);
  localparam int unsigned PHASE_W = $clog2(PILEUP_PERIOD);

  typedef enum logic [2:0] {
    OP_IDLE,
    OP_T1,
    OP_T2,
    OP_FRACTION,  // k_b = p0_b + p1_b times dx
    OP_SPILL,  // s_b = k_b times n_(b-1)
    OP_BIN
  } op_kind_e;

  typedef struct packed {
    op_kind_e         kind;
    logic [BIN_W-1:0] bin;          // bin of OP_BIN, b of OP_FRACTION and OP_SPILL
    logic             direct_gain;  // gain taken from the M2 product in flight
  } op_t;

  typedef op_t [AGES-1:0] schedule_t;  // by age

  function automatic schedule_t rate_schedule();
    schedule_t   schedule;
    int unsigned slot;
    schedule = '0;
    schedule[2].kind = OP_T1;
    schedule[4].kind = OP_T2;
    for (int unsigned b = 0; b < BINS; b++) begin
      if (b + 4 < RATE_PERIOD) begin
        slot = b + 4;
      end else if (b == RATE_PERIOD - 4) begin
        slot = RATE_PERIOD + 1;
      end else begin
        slot = RATE_PERIOD + 3;
      end
      schedule[slot+2].kind = OP_BIN;
      schedule[slot+2].bin = BIN_W'(b);
      schedule[slot+2].direct_gain = (slot == 4);
    end
    return schedule;
  endfunction

  // slot of M1 with pile-up correction on
  function automatic int unsigned pileup_t1_slot();
    case (BINS)
      2: return 1;
      3: return 4;
      default: return 0;
    endcase
  endfunction

  // slot of k_b; from four bins on, k_2 and up go in pairs, each pair followed by its spills
  function automatic int unsigned fraction_slot(int unsigned b);
    if (BINS == 2 || (BINS == 3 && b == 1)) begin
      return 0;
    end else if (BINS == 3) begin
      return 5;
    end else if (b == 1) begin
      return 1;
    end
    return 4 + (((b - 2) >> 1) << 2) + ((b - 2) & 1);
  endfunction

  // Bin slots of the two short builds, which overlap the next pixel. From four bins on, the
  // bins fill the free slots of the period in order.
  function automatic int unsigned short_bin_slot(int unsigned b);
    if (BINS == 2) begin
      return (b == 0) ? 5 : 10;
    end
    return 8 + (b << 1);
  endfunction

  function automatic schedule_t pileup_schedule();
    schedule_t   schedule;
    int unsigned t1;
    int unsigned bin;
    int unsigned slot;
    schedule = '0;
    t1 = pileup_t1_slot();
    schedule[t1+2].kind = OP_T1;
    schedule[t1+4].kind = OP_T2;
    for (int unsigned b = 1; b < BINS; b++) begin
      slot = fraction_slot(b);
      schedule[slot+2].kind = OP_FRACTION;
      schedule[slot+2].bin = BIN_W'(b);
      schedule[slot+4].kind = OP_SPILL;
      schedule[slot+4].bin = BIN_W'(b);
    end
    if (BINS < 4) begin
      for (int unsigned b = 0; b < BINS; b++) begin
        slot = short_bin_slot(b);
        schedule[slot+2].kind = OP_BIN;
        schedule[slot+2].bin = BIN_W'(b);
      end
    end else begin
      bin = 0;
      for (int unsigned free_slot = 0; free_slot < PILEUP_PERIOD; free_slot++) begin
        if (schedule[free_slot+2].kind == OP_IDLE) begin
          schedule[free_slot+2].kind = OP_BIN;
          schedule[free_slot+2].bin  = BIN_W'(bin);
          bin                        = bin + 1;
        end
      end
    end
    for (int unsigned age = 0; age < AGES; age++) begin
      if (schedule[age].kind == OP_BIN && age == t1 + 6) begin
        schedule[age].direct_gain = 1'b1;
      end
    end
    return schedule;
  endfunction

  // age at which the last product of a pixel is loaded
  function automatic int unsigned last_age(schedule_t schedule);
    int unsigned last;
    last = 0;
    for (int unsigned age = 0; age < AGES; age++) begin
      if (schedule[age].kind != OP_IDLE) begin
        last = age;
      end
    end
    return last;
  endfunction

  // age from which a handshake may overwrite the pixel's context: its last operand is loaded
  // and its first bin has taken the tag
  function automatic int unsigned free_age(schedule_t schedule);
    int unsigned free;
    free = last_age(schedule);
    for (int unsigned age = 0; age < AGES; age++) begin
      if (schedule[age].kind == OP_BIN && schedule[age].bin == '0 && age + 2 > free) begin
        free = age + 2;
      end
    end
    return free;
  endfunction

  // cycles that the pixel after a mode change may hold beyond the usual handshake
  function automatic int unsigned switch_wait(schedule_t schedule, int unsigned period);
    return (last_age(schedule) - 1 > period) ? last_age(schedule) - 1 - period : 0;
  endfunction

  // the product loaded one cycle later, for the table reads
  function automatic schedule_t ahead(schedule_t schedule);
    return schedule >> $bits(op_t);
  endfunction

  localparam schedule_t RATE_SCHEDULE = rate_schedule();
  localparam schedule_t PILEUP_SCHEDULE = pileup_schedule();
  localparam schedule_t RATE_AHEAD = ahead(RATE_SCHEDULE);
  localparam schedule_t PILEUP_AHEAD = ahead(PILEUP_SCHEDULE);

  // A pixel whose mode differs from that of the pixel before it is taken at the usual handshake
  // but holds at age 0 until the pixel before has loaded its last product, so that the two
  // schedules never meet on the multiplier or on the shared registers.
  localparam logic [AGE_W-1:0] RATE_RELEASE_AGE = AGE_W'(last_age(RATE_SCHEDULE) - 1);
  localparam logic [AGE_W-1:0] PILEUP_RELEASE_AGE = AGE_W'(last_age(PILEUP_SCHEDULE) - 1);
  localparam logic [AGE_W-1:0] RATE_FREE_AGE = AGE_W'(free_age(RATE_SCHEDULE));
  localparam logic [AGE_W-1:0] PILEUP_FREE_AGE = AGE_W'(free_age(PILEUP_SCHEDULE));
  localparam int unsigned SWITCH_WAIT_RATE = switch_wait(RATE_SCHEDULE, RATE_PERIOD);
  localparam int unsigned SWITCH_WAIT_PILEUP = switch_wait(PILEUP_SCHEDULE, PILEUP_PERIOD);
  localparam int unsigned SWITCH_WAIT =
      (SWITCH_WAIT_RATE > SWITCH_WAIT_PILEUP) ? SWITCH_WAIT_RATE : SWITCH_WAIT_PILEUP;

  localparam logic [PHASE_W-1:0] RATE_LAST_PHASE = PHASE_W'(RATE_PERIOD - 1);
  localparam logic [PHASE_W-1:0] PILEUP_LAST_PHASE = PHASE_W'(PILEUP_PERIOD - 1);
  localparam logic [PHASE_W-1:0] RATE_HANDSHAKE_PHASE = PHASE_W'(RATE_PERIOD - 3);
  localparam logic [PHASE_W-1:0] PILEUP_HANDSHAKE_PHASE = PHASE_W'(PILEUP_PERIOD - 3);

  // SCHEDULE STATE
  logic       [     PHASE_W-1:0] phase_q;  // handshake phase in the newest pixel's mode
  logic                          newest_q;  // context of the newest pixel
  logic       [       AGE_W-1:0] age_q                                                  [2];
  logic       [             1:0] pileup_q;  // mode of the pixel in each context
  logic                          pileup_now;
  logic                          waiting;
  logic       [             1:0] release_ready;
  logic                          stall;

  // PIXEL CONTEXTS
  raw_pixel_t                    context_q                                              [2];
  logic       [        BINS-1:0] starved_raw_q                                          [2];
  logic       [             1:0] saturated_q;

  // FRONT
  logic                          handshake;
  logic                          target;
  logic                          in_pileup;
  logic                          in_release;
  logic       [     TOTAL_W-1:0] total;
  logic       [        BINS-1:0] starved_raw;
  logic                          saturated;
  logic       [     COUNT_W-1:0] starve_min;
  logic       [     COUNT_W-1:0] sat_level;
  logic       [     TOTAL_W-1:0] total_q;
  logic       [RATE_SHIFT_W-1:0] shift_q;
  logic                          copy_q;
  logic                          pileup_copy_q;
  logic       [      FRAC_W-1:0] dxf_q;

  assign target = !newest_q;
  assign pileup_now = pileup_q[newest_q];
  assign waiting = (age_q[newest_q] == '0);
  assign in_ready_o = !stall && !waiting &&
      (phase_q == (pileup_now ? PILEUP_HANDSHAKE_PHASE : RATE_HANDSHAKE_PHASE));
  assign handshake = in_valid_i && in_ready_o;
  assign starve_min = params_i[in_data_i.tag.epoch].starve_min;
  assign sat_level = params_i[in_data_i.tag.epoch].sat_level;
  assign in_pileup = params_i[in_data_i.tag.epoch].modes[MODE_PILEUP];

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      release_ready[c] = age_q[1-c] >= (pileup_q[1-c] ? PILEUP_RELEASE_AGE : RATE_RELEASE_AGE);
    end
  end

  assign in_release = (in_pileup == pileup_now) || release_ready[target];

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
      context_q[target]     <= in_data_i;
      starved_raw_q[target] <= starved_raw;
      saturated_q[target]   <= saturated;
      total_q               <= total;
      shift_q               <= params_i[in_data_i.tag.epoch].rate_shift;
      copy_q                <= select_i[in_data_i.tag.epoch].rate;
      pileup_copy_q         <= select_i[in_data_i.tag.epoch].pileup;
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
    if (age_q[newest_q] == AGE_W'(1) && !stall) begin
      dxf_q <= beyond_table ? end_fraction : shifted[FRAC_W-1:0];
    end
  end

  // OPERATION SELECT
  // Each context looks up the product due at its own age and the one after it. The schedules
  // never give both contexts a product in one cycle.
  op_t    context_op   [2];
  op_t    context_next [2];
  op_t    load_op;
  // verilator lint_off UNUSEDSIGNAL
  // The reads look ahead at the kind and bin of the next product only.
  op_t    next_op;
  // verilator lint_on UNUSEDSIGNAL
  logic   load_context;
  logic   next_context;
  logic   load_pileup;

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      if (pileup_q[c]) begin
        context_op[c]   = PILEUP_SCHEDULE[age_q[c]];
        context_next[c] = PILEUP_AHEAD[age_q[c]];
      end else begin
        context_op[c]   = RATE_SCHEDULE[age_q[c]];
        context_next[c] = RATE_AHEAD[age_q[c]];
      end
    end
  end

  assign load_context = (context_op[1].kind != OP_IDLE);
  assign next_context = (context_next[1].kind != OP_IDLE);
  assign load_op = context_op[load_context];
  assign next_op = context_next[next_context];
  assign load_pileup = pileup_q[load_context];

  // MULTIPLIER PIPELINE
  logic signed [     COEF_W-1:0] operand_a_q;
  logic        [OPERAND_B_W-1:0] operand_b_q;
  op_kind_e                      operand_kind_q;
  logic                          operand_context_q;
  logic        [      BIN_W-1:0] operand_bin_q;
  logic                          operand_starved_q;
  logic                          operand_clamped_q;
  logic signed [  PRODUCT_W-1:0] product_q;
  op_kind_e                      product_kind_q;
  logic                          product_context_q;
  logic        [      BIN_W-1:0] product_bin_q;
  logic                          product_starved_q;
  logic                          product_clamped_q;
  logic signed [     COEF_W-1:0] fraction_p0_q;
  logic signed [     COEF_W-1:0] addend_q;
  logic signed [     COEF_W-1:0] gain_q;
  logic signed [     COEF_W-1:0] post_gain;
  logic        [     CORR_W-1:0] post_count;
  logic        [    SPILL_W-1:0] post_spill;

  // TABLE READS
  // Read data is valid only in the cycle after the read. Each cycle reads the operand word of
  // the product loaded next cycle and the addend word of the product loaded now, and a stalled
  // cycle repeats the reads of the cycle before it. The segment comes straight from total_q and
  // the copies from the newest pixel, which the schedules keep valid for every read.
  op_kind_e                      read_ahead;
  logic        [      BIN_W-1:0] read_ahead_bin;
  op_kind_e                      read_now;

  assign read_ahead     = stall ? load_op.kind : next_op.kind;
  assign read_ahead_bin = stall ? load_op.bin : next_op.bin;
  assign read_now       = stall ? operand_kind_q : load_op.kind;

  // RATE TABLE
  // Both copies share one RAM with the copy as the top address bit. An entry takes two words,
  // {g1, g0} at the even address and g2 at the odd one, so that every write beat fills a word of
  // its own. The loader writes only a copy that no pixel reads, so the ports never meet on one
  // address.
  localparam int unsigned RATE_WORD_W = 2 * COEF_W;
  localparam int unsigned RATE_ADDR_W = 1 + SEGMENT_W + 1;
  localparam int unsigned RATE_DEPTH = 1 << RATE_ADDR_W;

  logic                   table_hit;
  logic                   rate_read;
  logic                   rate_read_high;
  logic [RATE_ADDR_W-1:0] rate_read_addr;
  logic [RATE_ADDR_W-1:0] rate_write_addr;
  logic [RATE_WORD_W-1:0] rate_write_data;
  logic [RATE_WORD_W-1:0] rate_read_data;

  assign table_hit = table_write_valid_i && (table_write_i.table_id == TABLE_RATE);
  assign rate_write_addr = {table_write_i.copy, table_write_i.addr[SEGMENT_W:0]};
  assign rate_write_data = {table_write_i.data[32+:COEF_W], table_write_i.data[0+:COEF_W]};

  assign rate_read_high = (read_ahead == OP_T1);
  assign rate_read = rate_read_high || read_now == OP_T1 || read_now == OP_T2;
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

  // PILEUP TABLE
  // Both copies share one RAM as for RATE, each entry {p1, p0} at {copy, segment, b - 1}.
  localparam int unsigned PILEUP_WORD_W = 2 * COEF_W;
  localparam int unsigned PILEUP_ADDR_W = 1 + SEGMENT_W + PILEUP_BIN_W;
  localparam int unsigned PILEUP_DEPTH = 1 << PILEUP_ADDR_W;

  logic                     pileup_hit;
  logic                     pileup_read;
  logic [PILEUP_ADDR_W-1:0] pileup_read_addr;
  logic [PILEUP_ADDR_W-1:0] pileup_write_addr;
  logic [PILEUP_WORD_W-1:0] pileup_write_data;
  logic [PILEUP_WORD_W-1:0] pileup_read_data;

  assign pileup_hit = table_write_valid_i && (table_write_i.table_id == TABLE_PILEUP);
  assign pileup_write_addr = {table_write_i.copy, table_write_i.addr[SEGMENT_W+PILEUP_BIN_W-1:0]};
  assign pileup_write_data = {table_write_i.data[32+:COEF_W], table_write_i.data[0+:COEF_W]};

  assign pileup_read = (read_ahead == OP_FRACTION);
  assign pileup_read_addr = {pileup_copy_q, segment_d, PILEUP_BIN_W'(read_ahead_bin - 1'b1)};

  pmd_ram_1r1w #(
      .DEPTH(PILEUP_DEPTH),
      .WIDTH(PILEUP_WORD_W)
  ) u_pileup_ram (
      .clk_i  (clk_i),
      .re_i   (pileup_read),
      .raddr_i(pileup_read_addr),
      .rdata_o(pileup_read_data),
      .we_i   (pileup_hit),
      .waddr_i(pileup_write_addr),
      .wdata_i(pileup_write_data)
  );

  // COEFFICIENT READ
  // g1 sits in the high half of its word and is read while M1 has its operands registered. g2
  // and g0 both sit in the low half.
  logic [COEF_W-1:0] coef_read;

  assign coef_read = (operand_kind_q == OP_T1) ? rate_read_data[COEF_W+:COEF_W] :
      rate_read_data[0+:COEF_W];

  // PILE-UP COUNTS
  // r_b = usat16(n_b - s_b + s_(b+1)), with s_0 = s_BINS = 0
  logic        [   BINS-1:0][SPILL_W-1:0] spill_q;  // s_b at index b - 1
  logic        [     BINS:0][SPILL_W-1:0] spill;
  logic        [COUNT_W-1:0]              load_count;
  logic signed [SPILL_W-1:0]              spill_out;  // s_b
  logic signed [SPILL_W-1:0]              spill_in;  // s_(b+1)
  logic signed [PILED_W-1:0]              piled;
  logic        [COUNT_W-1:0]              piled_count;
  logic                                   piled_clamped;

  always_comb begin
    spill = '0;
    for (int unsigned b = 1; b < BINS; b++) begin
      spill[b] = spill_q[b-1];
    end
  end

  assign load_count = context_q[load_context].count[load_op.bin];
  assign spill_out = spill[load_op.bin];
  assign spill_in = spill[{1'b0, load_op.bin}+1'b1];
  assign piled = PILED_W'(load_count) - PILED_W'(spill_out) + PILED_W'(spill_in);

  always_comb begin
    piled_clamped = 1'b0;
    if (piled < 0) begin
      piled_count = '0;
    end else if (piled > PILED_W'((1 << COUNT_W) - 1)) begin
      piled_count   = '1;
      piled_clamped = 1'b1;
    end else begin
      piled_count = piled[COUNT_W-1:0];
    end
  end

  // OPERAND SELECT
  logic signed [     COEF_W-1:0] operand_a;
  logic        [OPERAND_B_W-1:0] operand_b;
  logic        [      BIN_W-1:0] spill_source;
  logic                          load_clamped;

  assign spill_source = load_op.bin - 1'b1;
  assign load_clamped = (load_op.kind == OP_BIN) && load_pileup && piled_clamped;

  always_comb begin
    operand_a = gain_q;
    operand_b = load_count;
    unique case (load_op.kind)
      OP_T1: begin
        operand_a = coef_read;
        operand_b = dxf_q;
      end
      OP_T2: begin
        operand_a = post_gain;
        operand_b = dxf_q;
      end
      OP_FRACTION: begin
        operand_a = pileup_read_data[COEF_W+:COEF_W];
        operand_b = dxf_q;
      end
      OP_SPILL: begin
        operand_a = post_gain;
        operand_b = context_q[load_context].count[spill_source];
      end
      default: begin
        if (load_op.direct_gain) begin
          operand_a = post_gain;
        end
        if (load_pileup) begin
          operand_b = piled_count;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_kind_q <= OP_IDLE;
      product_kind_q <= OP_IDLE;
    end else if (!stall) begin
      operand_kind_q <= load_op.kind;
      product_kind_q <= operand_kind_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!stall) begin
      operand_a_q       <= operand_a;
      operand_b_q       <= operand_b;
      operand_context_q <= load_context;
      operand_bin_q     <= load_op.bin;
      operand_starved_q <= starved_raw_q[load_context][load_op.bin];
      operand_clamped_q <= load_clamped;
      product_q         <= operand_a_q * $signed({1'b0, operand_b_q});
      product_context_q <= operand_context_q;
      product_bin_q     <= operand_bin_q;
      product_starved_q <= operand_starved_q;
      product_clamped_q <= operand_clamped_q;
      if (load_op.kind == OP_FRACTION) begin
        fraction_p0_q <= pileup_read_data[0+:COEF_W];
      end
      if (operand_kind_q == OP_T1 || operand_kind_q == OP_T2) begin
        addend_q <= coef_read;
      end else if (operand_kind_q == OP_FRACTION) begin
        addend_q <= fraction_p0_q;
      end
      if (product_kind_q == OP_T2) begin
        gain_q <= post_gain;
      end
      if (product_kind_q == OP_SPILL) begin
        spill_q[product_bin_q-1'b1] <= post_spill;
      end
    end
  end

  // ROUND AND SATURATE
  localparam int unsigned GAIN_SUM_W = SUM_W - GAIN_SHIFT;
  localparam int unsigned BIN_SUM_W = SUM_W - BIN_SHIFT;

  logic signed [     SUM_W-1:0] post_addend;
  // verilator lint_off UNUSEDSIGNAL
  // The low bits of the sum are rounded away, and a spill needs only its low bits.
  logic signed [     SUM_W-1:0] post_sum;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [GAIN_SUM_W-1:0] gain_sum;
  logic signed [ BIN_SUM_W-1:0] bin_sum;

  // the coefficient rides above the rounding constant, so one adder does both
  always_comb begin
    unique case (product_kind_q)
      OP_BIN: post_addend = SUM_W'(1) <<< (BIN_SHIFT - 1);
      OP_SPILL: post_addend = SUM_W'(1) <<< (SPILL_SHIFT - 1);
      default:
      post_addend = {
        {(SUM_W - COEF_W - GAIN_SHIFT) {addend_q[COEF_W-1]}}, addend_q, 1'b1, (GAIN_SHIFT - 1)'(0)
      };
    endcase
  end

  assign post_sum = SUM_W'(product_q) + post_addend;
  assign gain_sum = post_sum[SUM_W-1:GAIN_SHIFT];
  assign bin_sum = post_sum[SUM_W-1:BIN_SHIFT];
  assign post_spill = post_sum[SPILL_SHIFT+:SPILL_W];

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
  corr_pixel_t            assembly_q;
  logic        [BINS-1:0] assembly_clamped_q;
  logic                   assembly_done_q;
  logic                   bin_write;
  logic                   transfer;
  corr_pixel_t            out_q;
  logic                   out_valid_q;
  corr_pixel_t            out_d;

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
      assembly_clamped_q[product_bin_q] <= product_clamped_q;
      if (product_bin_q == '0) begin
        assembly_q.tag <= context_q[product_context_q].tag;
        assembly_q.flux <= context_q[product_context_q].flux;
        assembly_q.row_pixels <= context_q[product_context_q].row_pixels;
        assembly_q.air_reference <= context_q[product_context_q].air_reference;
        assembly_q.drift_clear <= context_q[product_context_q].drift_clear;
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
    if (!assembly_q.tag.flags[FLAG_PADDED]) begin
      if (assembly_q.starved != '0) begin
        out_d.tag.flags[FLAG_STARVED] = 1'b1;
      end
      if (assembly_clamped_q != '0) begin
        out_d.tag.flags[FLAG_SATURATED] = 1'b1;
      end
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
  // A handshake whose mode differs from the newest pixel's restarts the handshake phase in the
  // new mode, held until the new pixel is released.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q         <= '0;
      newest_q        <= 1'b0;
      age_q[0]        <= AGE_IDLE;
      age_q[1]        <= AGE_IDLE;
      pileup_q        <= '0;
      assembly_done_q <= 1'b0;
      out_valid_q     <= 1'b0;
    end else begin
      if (handshake) begin
        newest_q         <= target;
        pileup_q[target] <= in_pileup;
        age_q[target]    <= in_release ? AGE_W'(1) : '0;
        if (in_pileup != pileup_now) begin
          phase_q <= (in_pileup ? PILEUP_HANDSHAKE_PHASE : RATE_HANDSHAKE_PHASE) +
              PHASE_W'(in_release);
        end else begin
          phase_q <= phase_q + 1'b1;
        end
      end else if (!stall && (!waiting || release_ready[newest_q])) begin
        phase_q <= (phase_q == (pileup_now ? PILEUP_LAST_PHASE : RATE_LAST_PHASE)) ? '0 :
            phase_q + 1'b1;
      end

      if (!stall) begin
        for (int unsigned c = 0; c < 2; c++) begin
          if (!(handshake && target == 1'(c))) begin
            if (age_q[c] == '0) begin
              if (release_ready[c]) begin
                age_q[c] <= AGE_W'(1);
              end
            end else if (age_q[c] != AGE_IDLE) begin
              age_q[c] <= age_q[c] + 1'b1;
            end
          end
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(phase_q) < (pileup_now ? PILEUP_PERIOD : RATE_PERIOD))
  else $error("phase %0d out of range", phase_q);

  one_product_a_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      context_op[0].kind == OP_IDLE || context_op[1].kind == OP_IDLE)
  else $error("both pixel contexts have a product due");

  only_newest_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      age_q[!newest_q] != '0 && (!waiting || pileup_q[0] != pileup_q[1]))
  else $error("pixel held at age 0 without a mode change before it");

  context_free_at_handshake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake |-> age_q[target] >= (pileup_q[target] ? PILEUP_FREE_AGE : RATE_FREE_AGE))
  else $error("pixel context overwritten while in use");

  assembly_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bin_write && assembly_done_q |-> transfer)
  else $error("finished pixel overwritten before the output took it");

  gain_ready_for_bin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stall && load_op.kind == OP_BIN && load_op.direct_gain |->
      product_kind_q == OP_T2 && product_context_q == load_context)
  else $error("bin issued with the gain of another pixel");

  fraction_ready_for_spill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stall && load_op.kind == OP_SPILL |-> product_kind_q == OP_FRACTION &&
      product_context_q == load_context && product_bin_q == load_op.bin)
  else $error("spill issued without its spill fraction");

  rate_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_hit |-> 32'(table_write_i.addr) < (RATE_SEGMENTS << 1))
  else $error("rate table write address out of range");

  rate_write_misses_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_read && table_hit |-> rate_write_addr != rate_read_addr)
  else $error("rate table write hit the entry being read");

  pileup_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pileup_hit |-> 32'(table_write_i.addr) < (RATE_SEGMENTS << PILEUP_BIN_W) &&
      32'(table_write_i.addr[PILEUP_BIN_W-1:0]) < BINS - 1)
  else $error("pile-up table write address out of range");

  pileup_write_misses_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pileup_read && pileup_hit |-> pileup_write_addr != pileup_read_addr)
  else $error("pile-up table write hit the entry being read");

  // SHARED REGISTERS
  // Every pixel gets a serial number at its handshake, and each shared register records the
  // pixel that wrote it last, so that a read by another pixel is caught.
  logic [31:0] serial_q;
  logic [31:0] context_serial_q[   2];
  logic [31:0] total_owner_q;
  logic [31:0] dxf_owner_q;
  logic [31:0] gain_owner_q;
  logic [31:0] spill_owner_q   [BINS];  // s_b at index b - 1
  logic [31:0] load_serial;
  logic        read_context;
  logic        addend_context;

  assign load_serial    = context_serial_q[load_context];
  assign read_context   = stall ? load_context : next_context;
  assign addend_context = stall ? operand_context_q : load_context;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_q <= '0;
    end else if (handshake) begin
      serial_q <= serial_q + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (handshake) begin
      context_serial_q[target] <= serial_q;
      total_owner_q            <= serial_q;
    end
    if (age_q[newest_q] == AGE_W'(1) && !stall) begin
      dxf_owner_q <= context_serial_q[newest_q];
    end
    if (!stall && product_kind_q == OP_T2) begin
      gain_owner_q <= context_serial_q[product_context_q];
    end
    if (!stall && product_kind_q == OP_SPILL) begin
      spill_owner_q[product_bin_q-1'b1] <= context_serial_q[product_context_q];
    end
  end

  dxf_of_loading_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stall && load_op.kind inside {OP_T1, OP_T2, OP_FRACTION} |-> dxf_owner_q == load_serial)
  else $error("dx of another pixel loaded");

  segment_of_reading_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_read_high || pileup_read |-> total_owner_q == context_serial_q[read_context])
  else $error("table read with the segment of another pixel");

  addend_segment_of_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rate_read && !rate_read_high |-> total_owner_q == context_serial_q[addend_context])
  else $error("table read with the segment of another pixel");

  gain_of_loading_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stall && load_op.kind == OP_BIN && !load_op.direct_gain |-> gain_owner_q == load_serial)
  else $error("bin issued with the gain of another pixel");

  spills_of_loading_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stall && load_op.kind == OP_BIN && load_pileup |->
      (load_op.bin == '0 || spill_owner_q[load_op.bin-1'b1] == load_serial) &&
      (load_op.bin == LAST_BIN || spill_owner_q[load_op.bin] == load_serial))
  else $error("bin issued with a spill of another pixel");

  // PROGRESS
  // Up to four pixels can be inside the stage, so a pixel can meet four output stall runs, and
  // an input wait can span the first bins of two pixels after a mode change. The proof at R = 3
  // reaches tighter bounds, which long stalls from the neighbour unit exceed.
  pmd_progress_check #(
      .WAIT_BASE     (PILEUP_PERIOD - 1 + SWITCH_WAIT),
      .WAIT_STALLS   (2),
      .LATENCY_BASE  ((PILEUP_PERIOD << 1) + 4 + SWITCH_WAIT),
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
