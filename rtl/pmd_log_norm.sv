// Line integrals from corrected counts: one bin a cycle through the shared log datapath.
module pmd_log_norm
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG           = PMD_CFG_DEFAULT,
    parameter type      corr_pixel_t  = logic,
    parameter type      line_pixel_t  = logic,
    parameter type      table_write_t = logic
) (
    input logic clk_i,
    // The reset also disables the assertions.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  corr_pixel_t in_data_i,

    output logic        out_valid_o,
    input  logic        out_ready_i,
    output line_pixel_t out_data_o,

    input pmd_params_t [1:0] params_i,
    input pmd_select_t [1:0] select_i,

    input logic         table_write_valid_i,
    input table_write_t table_write_i
);

  // SIZES
  localparam int unsigned BINS = CFG.BINS;
  localparam int unsigned PIXELS = CFG.PIXELS_MAX;
  localparam int unsigned PIX_W = pixel_width(CFG);
  localparam int unsigned BIN_W = clog2_min1(BINS);
  localparam int unsigned AIR_W = BINS << $clog2(X_W);
  localparam int unsigned STEP_W = $clog2(BINS + 2);
  localparam int unsigned NORM_W = LOG_W + 1;  // signed flux norm
  localparam int unsigned SUM_W = LOG_W + 3;  // signed bin sum before rounding
  localparam int unsigned ROUND_SHIFT = LOG_FRAC_W - 12;
  localparam int unsigned COPIES = 2;

  localparam logic [STEP_W-1:0] STEP_REF = STEP_W'(1);
  localparam logic [STEP_W-1:0] STEP_FIRST_BIN = STEP_W'(2);
  localparam logic [STEP_W-1:0] STEP_LAST_BIN = STEP_W'(BINS + 1);
  localparam logic [ROUND_SHIFT-1:0] ROUND_HALF = ROUND_SHIFT'(1 << (ROUND_SHIFT - 1));
  localparam logic [X_W-1:0] X_FULL = '1;

  // SLOT TAGS
  typedef type (in_data_i.tag) pixel_tag_t;

  typedef enum logic [1:0] {
    SLOT_FLUX = 2'd0,
    SLOT_REF  = 2'd1,
    SLOT_BIN  = 2'd2
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e       kind;
    logic [BIN_W-1:0] bin;
    logic             starved;
    pixel_tag_t       pixel;
  } slot_t;

  logic                    advance;

  // ISSUE
  // A view's first pixel runs steps 0 (flux) and 1 (FLUX_REF) before its bins,
  // and every other pixel starts at the first bin step.
  logic       [STEP_W-1:0] step_q;
  logic       [STEP_W-1:0] step;
  logic       [ BIN_W-1:0] issue_bin;
  logic                    issue_last;
  slot_kind_e              issue_kind;
  logic       [FLUX_W-1:0] issue_operand;
  slot_t                   issue_slot;

  always_comb begin
    step = step_q;
    if (step_q == '0 && !in_data_i.tag.view_first) begin
      step = STEP_FIRST_BIN;
    end
  end

  assign issue_bin  = (step >= STEP_FIRST_BIN) ? BIN_W'(step - STEP_FIRST_BIN) : '0;
  assign issue_last = step == STEP_LAST_BIN;

  always_comb begin
    if (step == '0) begin
      issue_kind    = SLOT_FLUX;
      issue_operand = in_data_i.flux | FLUX_W'(in_data_i.flux == '0);
    end else if (step == STEP_REF) begin
      issue_kind    = SLOT_REF;
      issue_operand = params_i[in_data_i.tag.epoch].flux_ref;
    end else begin
      issue_kind    = SLOT_BIN;
      issue_operand = FLUX_W'(in_data_i.count[issue_bin]);
    end
  end

  always_comb begin
    issue_slot         = '0;
    issue_slot.kind    = issue_kind;
    issue_slot.bin     = issue_bin;
    issue_slot.starved = in_data_i.starved[issue_bin];
    issue_slot.pixel   = in_data_i.tag;
  end

  assign in_ready_o = advance && in_valid_i && issue_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (advance && in_valid_i) begin
      step_q <= issue_last ? '0 : step + STEP_W'(1);
    end
  end

  logic               operand_valid_q;
  logic  [FLUX_W-1:0] operand_q;
  slot_t              operand_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_valid_q <= 1'b0;
    end else if (advance) begin
      operand_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      operand_q      <= issue_operand;
      operand_slot_q <= issue_slot;
    end
  end

  // LOG DATAPATH
  logic              next_valid;
  // Only the kind and pixel of the look-ahead slot are used.
  // verilator lint_off UNUSEDSIGNAL
  slot_t             next_slot;
  // verilator lint_on UNUSEDSIGNAL
  logic              log_valid;
  logic  [LOG_W-1:0] log_value;
  slot_t             log_slot;

  pmd_log_unit #(
      .CFG  (CFG),
      .tag_t(slot_t)
  ) u_log_unit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .advance_i   (advance),
      .in_valid_i  (operand_valid_q),
      .in_value_i  (operand_q),
      .in_tag_i    (operand_slot_q),
      .next_valid_o(next_valid),
      .next_tag_o  (next_slot),
      .out_valid_o (log_valid),
      .out_value_o (log_value),
      .out_tag_o   (log_slot)
  );

  logic log_bin;
  logic log_last;

  assign log_bin  = log_valid && log_slot.kind == SLOT_BIN;
  assign log_last = log_slot.bin == BIN_W'(BINS - 1);

  // The whole pipeline holds only when a finished pixel meets a full output register.
  assign advance  = !(log_bin && log_last && out_valid_o && !out_ready_i);

  // AIR REFERENCES
  // Read data is valid only in the cycle after the read, so the entry is read again for every
  // bin, one cycle before the bin leaves the log datapath. The read follows the slot that the log
  // output holds in the next cycle, which is the look-ahead slot unless the pipeline holds.
  logic                         air_read;
  logic [ PIX_W-1:0]            air_read_index;
  logic                         air_read_epoch;
  logic                         air_read_copy;
  logic                         air_copy_q;
  logic [COPIES-1:0]            air_write_hit;
  logic [COPIES-1:0]            air_read_hit;
  logic [COPIES-1:0][AIR_W-1:0] air_rdata;
  logic [  BINS-1:0][  X_W-1:0] air_entry;
  logic [ PIX_W-1:0]            air_write_addr;

  assign air_read = advance ? next_valid && next_slot.kind == SLOT_BIN : log_bin;
  assign air_read_index = advance ? next_slot.pixel.index : log_slot.pixel.index;
  assign air_read_epoch = advance ? next_slot.pixel.epoch : log_slot.pixel.epoch;
  assign air_read_copy = select_i[air_read_epoch].air;
  assign air_write_addr = table_write_i.addr[PIX_W-1:0];

  for (genvar c = 0; c < COPIES; c++) begin : g_air_copy
    assign air_write_hit[c] = table_write_valid_i && table_write_i.table_id == TABLE_AIR
        && table_write_i.copy == 1'(c);
    assign air_read_hit[c] = air_read && air_read_copy == 1'(c);

    pmd_ram_1p #(
        .DEPTH(PIXELS),
        .WIDTH(AIR_W)
    ) u_air_ram (
        .clk_i  (clk_i),
        .en_i   (air_write_hit[c] || air_read_hit[c]),
        .we_i   (air_write_hit[c]),
        .addr_i (air_write_hit[c] ? air_write_addr : air_read_index),
        .wdata_i(table_write_i.data[AIR_W-1:0]),
        .rdata_o(air_rdata[c])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      air_copy_q <= 1'b0;
    end else if (air_read) begin
      air_copy_q <= air_read_copy;
    end
  end

  assign air_entry = air_rdata[air_copy_q];

  // FLUX NORM
  logic signed [NORM_W-1:0] norm_q;

  always_ff @(posedge clk_i) begin
    if (advance && log_valid) begin
      if (log_slot.kind == SLOT_FLUX) begin
        norm_q <= NORM_W'(log_value);
      end else if (log_slot.kind == SLOT_REF) begin
        norm_q <= norm_q - NORM_W'(log_value);
      end
    end
  end

  // NORMALIZATION AND CLAMPS
  // The rounding half is placed below the air reference, whose low eight bits are zero.
  logic        [  X_W-1:0] air_bin;
  logic signed [SUM_W-1:0] sum;
  logic        [  X_W-1:0] x;

  assign air_bin = air_entry[log_slot.bin];
  assign sum = SUM_W'({air_bin, ROUND_HALF}) + SUM_W'(norm_q) - SUM_W'(log_value);

  always_comb begin
    if (log_slot.starved || (!sum[SUM_W-1] && sum[SUM_W-2:ROUND_SHIFT+X_W] != '0)) begin
      x = X_FULL;
    end else if (sum[SUM_W-1]) begin
      x = '0;
    end else begin
      x = sum[ROUND_SHIFT+:X_W];
    end
  end

  // ASSEMBLY
  // Bins 0 to BINS-2 shift in from the top, and the last bin goes straight out.
  logic [BINS-2:0][X_W-1:0] assembly_q;

  always_ff @(posedge clk_i) begin
    if (advance && log_bin && !log_last) begin
      assembly_q[BINS-2] <= x;
      for (int unsigned b = 0; b + 2 < BINS; b++) begin
        assembly_q[b] <= assembly_q[b+1];
      end
    end
  end

  // OUTPUT REGISTER
  logic        out_valid_q;
  line_pixel_t out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance && log_bin && log_last) begin
      out_valid_q <= 1'b1;
    end else if (out_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && log_bin && log_last) begin
      out_data_q.tag <= log_slot.pixel;
      out_data_q.x   <= {x, assembly_q};
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_data_i
  ))
  else $error("input pixel changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("output pixel changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni) step_q != '0 |-> in_valid_i)
  else $error("input valid dropped in the middle of a pixel");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(|(air_write_hit & air_read_hit)))
  else $error("air table write hit the copy being read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) air_read |=> log_bin)
  else $error("air entry read out of step with its bin");

  assert property (@(posedge clk_i) disable iff (!rst_ni) log_bin |-> $past(air_read))
  else $error("bin left the log datapath without its air entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_ready_o, out_valid_o}))
  else $error("handshake unknown");

  // PROGRESS
  pmd_progress_check #(
      .WAIT_BASE     (BINS + 1),
      .WAIT_STALLS   (3),
      .LATENCY_BASE  (6),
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
