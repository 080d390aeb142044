// APB4 register file with staging parameters, status and the interrupt.
module pmd_regs
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG        = PMD_CFG_DEFAULT,
    parameter type      gain_set_t = logic
) (
    input logic clk_i,
    // The reset also disables the assertions.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // APB4 slave
    input  logic [     APB_ADDR_W-1:0] paddr_i,
    input  logic                       psel_i,
    input  logic                       penable_i,
    input  logic                       pwrite_i,
    input  logic [     APB_DATA_W-1:0] pwdata_i,
    input  logic [(APB_DATA_W>>3)-1:0] pstrb_i,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [                2:0] pprot_i,    // ignored
    // verilator lint_on UNUSEDSIGNAL
    output logic [     APB_DATA_W-1:0] prdata_o,
    output logic                       pready_o,
    output logic                       pslverr_o,

    // control and staging
    output logic                                              enable_o,
    output logic        [pixel_width(CFG):0]                  pixels_per_view_o,
    output logic        [pixel_width(CFG):0]                  row_pixels_o,
    output logic        [     TIMEOUT_W-1:0]                  close_timeout_o,
    output pmd_params_t                                       staged_params_o,
    output logic        [ CFG.MATERIALS-1:0][OUT_SHIFT_W-1:0] staged_out_shift_o,
    output gain_set_t                                         staged_gains_o,
    output logic        [              63:0]                  desc_base_o,
    output logic        [               7:0]                  desc_count_o,
    output logic                                              quiesce_o,
    output logic                                              load_request_o,

    // status
    input logic                           calibrated_i,
    input logic                           active_epoch_i,
    input logic            [DEGREE_W-1:0] active_degree_i,
    input logic            [  MODE_W-1:0] active_modes_i,
    input logic                           view_active_i,
    input logic                           in_flight_i,
    input logic                           hold_header_i,
    input logic                           load_busy_i,
    input logic                           commit_pending_i,
    input pmd_load_error_e                load_error_code_i,
    input logic            [         7:0] load_error_index_i,
    input pmd_select_t     [         1:0] loaded_i,

    // interrupt events
    input logic ev_load_done_i,
    input logic ev_load_error_i,
    input logic ev_commit_i,
    input logic ev_truncated_i,
    input logic ev_overlong_i,
    input logic ev_orphan_i,
    input logic ev_gap_i,
    input logic ev_flux_fault_i,
    input logic ev_row_wide_i,

    // counters and statistics
    input logic [              5:0][     31:0] counters_i,
    input logic [       VIEW_W-1:0]            stat_view_i,
    input logic [             31:0]            stat_summary_i,
    input logic [   FLAG_CLIPPED:0][     31:0] stat_flag_count_i,
    input logic [CFG.MATERIALS-1:0][OUT_W-1:0] stat_min_i,
    input logic [CFG.MATERIALS-1:0][OUT_W-1:0] stat_max_i,

    // drift status
    input logic [CFG.BINS-1:0][   DRIFT_VALUE_W-1:0] drift_offset_i,
    // The estimate reads without its low DRIFT_ESTIMATE_LSB bits.
    // verilator lint_off UNUSEDSIGNAL
    input logic [CFG.BINS-1:0][DRIFT_ESTIMATE_W-1:0] drift_estimate_i,
    // verilator lint_on UNUSEDSIGNAL

    // compression status
    input logic [     VIEW_W-1:0] compress_view_i,
    input logic [VIEW_BITS_W-1:0] compress_length_i,

    output logic irq_o
);

  // SIZES
  localparam int unsigned MATERIALS = CFG.MATERIALS;
  localparam int unsigned BINS = CFG.BINS;
  localparam int unsigned PIX_W = pixel_width(CFG);
  localparam int unsigned LENGTH_W = 16;  // PIXELS_PER_VIEW and ROW_PIXELS fields
  localparam int unsigned STRB_W = APB_DATA_W >> 3;
  localparam int unsigned FLAG_COUNT = FLAG_CLIPPED + 1;
  localparam int unsigned WORD_SHIFT = 2;

  // RESET VALUES
  localparam logic [PIX_W:0] PIXELS_PER_VIEW_RESET = (PIX_W + 1)'(CFG.PIXELS_MAX);
  localparam logic [PIX_W:0] ROW_PIXELS_RESET = (PIX_W + 1)'((CFG.PIXELS_MAX < 64) ? CFG.PIXELS_MAX : 64);
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = TIMEOUT_W'(24'h01_0000);
  localparam logic [DEGREE_W-1:0] DEGREE_RESET = DEGREE_W'(1);
  localparam logic [FLUX_W-1:0] FLUX_REF_RESET = FLUX_W'(1);
  localparam logic [COUNT_W-1:0] STARVE_MIN_RESET = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] SAT_LEVEL_RESET = '1;
  localparam logic [RATE_SHIFT_W-1:0] RATE_SHIFT_RESET = RATE_SHIFT_W'(12);
  localparam logic [X_W-1:0] X_MAX_RESET = '1;
  localparam logic [OUT_SHIFT_W-1:0] OUT_SHIFT_RESET = OUT_SHIFT_W'(8);

  // FIELD POSITIONS
  localparam int unsigned LOAD_START = 0;
  localparam int unsigned LOAD_QUIESCE = 1;
  localparam int unsigned LOAD_ERROR_LSB = 8;
  localparam int unsigned LOAD_INDEX_LSB = 16;
  localparam int unsigned LOADED_COPY1_LSB = 8;
  localparam int unsigned DRIFT_LEFT_LSB = 0;
  localparam int unsigned DRIFT_RIGHT_LSB = 8;
  localparam int unsigned DRIFT_SHIFT_LSB = 16;
  localparam int unsigned DRIFT_ESTIMATE_LSB = DRIFT_ESTIMATE_W - APB_DATA_W;

  // STORAGE
  logic                                          enable_q;
  logic        [       PIX_W:0]                  pixels_per_view_q;
  logic        [       PIX_W:0]                  row_pixels_q;
  logic        [ TIMEOUT_W-1:0]                  close_timeout_q;
  pmd_params_t                                   params_q;
  logic        [ MATERIALS-1:0][OUT_SHIFT_W-1:0] out_shift_q;
  logic        [      BINS-1:0][     GAIN_W-1:0] edge_gain_q;
  logic        [      BINS-1:0][     GAIN_W-1:0] corner_gain_q;
  logic        [          63:0]                  desc_base_q;
  logic        [           7:0]                  desc_count_q;
  logic                                          quiesce_q;
  logic                                          load_request_q;
  logic        [     IRQ_W-1:0]                  irq_status_q;
  logic        [     IRQ_W-1:0]                  irq_enable_q;
  logic                                          irq_q;

  // ACCESS
  logic                                          access;
  logic                                          first;  // first access-phase cycle
  logic        [APB_ADDR_W-1:0]                  address;
  logic        [APB_DATA_W-1:0]                  byte_mask;
  logic                                          pready_q;

  assign access  = psel_i && penable_i;
  assign first   = access && !pready_q;
  assign address = {paddr_i[APB_ADDR_W-1:WORD_SHIFT], WORD_SHIFT'(0)};

  for (genvar k = 0; k < STRB_W; k++) begin : g_byte_mask
    assign byte_mask[k<<3+:8] = {8{pstrb_i[k]}};
  end

  // RANGE CHECKS
  // Each checked field merges the write data into its own register instead of the read mux
  // output, so the checks run beside the address decode and the mux stays off the PSLVERR path.
  logic [    LENGTH_W-1:0] new_pixels_per_view;
  logic [    LENGTH_W-1:0] new_row_pixels;
  logic [   TIMEOUT_W-1:0] new_timeout;
  logic [    DEGREE_W-1:0] new_degree;
  logic [      FLUX_W-1:0] new_flux_ref;
  logic [RATE_SHIFT_W-1:0] new_rate_shift;

  assign new_pixels_per_view = LENGTH_W'((32'(pixels_per_view_q) & ~byte_mask) | (pwdata_i & byte_mask));
  assign new_row_pixels = LENGTH_W'((32'(row_pixels_q) & ~byte_mask) | (pwdata_i & byte_mask));
  assign new_timeout = TIMEOUT_W'((32'(close_timeout_q) & ~byte_mask) | (pwdata_i & byte_mask));
  assign new_degree = DEGREE_W'((32'(params_q.degree) & ~byte_mask) | (pwdata_i & byte_mask));
  assign new_flux_ref = (params_q.flux_ref & ~byte_mask) | (pwdata_i & byte_mask);
  assign new_rate_shift = RATE_SHIFT_W'((32'(params_q.rate_shift) & ~byte_mask) | (pwdata_i & byte_mask));

  // LOADED
  // Bit t of a copy's field is the table of type t, so the COEF position stays 0.
  logic [1:0][5:0] loaded;

  for (genvar c = 0; c < 2; c++) begin : g_loaded
    assign loaded[c] = {
      loaded_i[c].pileup, 1'b0, loaded_i[c].map, loaded_i[c].bad, loaded_i[c].air, loaded_i[c].rate
    };
  end

  // DECODE
  // current is the register as read, merged the word a write would leave.
  logic                  mapped;
  logic                  writable;
  logic                  in_range;
  logic [APB_DATA_W-1:0] current;
  logic [APB_DATA_W-1:0] merged;

  assign merged = (current & ~byte_mask) | (pwdata_i & byte_mask);

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b0;
    in_range = 1'b1;
    current  = '0;
    unique case (address)
      REG_ID: current = ID_VALUE;
      REG_BUILD0: begin
        current = {8'(CFG.LANES), 8'(CFG.MAX_DEGREE), 8'(CFG.MATERIALS), 8'(CFG.BINS)};
      end
      REG_BUILD1: current = {16'(CFG.GROUPS), 16'(CFG.PIXELS_MAX)};
      REG_BUILD2: current = 32'(16'(CFG.ROW_MAX));
      REG_CTRL: begin
        writable = 1'b1;
        current  = 32'(enable_q);
      end
      REG_STATUS: begin
        current = 32'({hold_header_i, in_flight_i, view_active_i, active_epoch_i, calibrated_i});
      end
      REG_IRQ_STATUS: begin
        writable = 1'b1;
        current  = 32'(irq_status_q);
      end
      REG_IRQ_ENABLE: begin
        writable = 1'b1;
        current  = 32'(irq_enable_q);
      end
      REG_PIXELS_PER_VIEW: begin
        writable = 1'b1;
        current  = 32'(pixels_per_view_q);
        in_range = new_pixels_per_view != '0 && new_pixels_per_view <= LENGTH_W'(CFG.PIXELS_MAX);
      end
      REG_ROW_PIXELS: begin
        writable = 1'b1;
        current  = 32'(row_pixels_q);
        in_range = new_row_pixels != '0 && new_row_pixels <= LENGTH_W'(CFG.PIXELS_MAX);
      end
      REG_VIEW_CLOSE_TIMEOUT: begin
        writable = 1'b1;
        current  = 32'(close_timeout_q);
        in_range = new_timeout != '0;
      end
      REG_DEGREE: begin
        writable = 1'b1;
        current  = 32'(params_q.degree);
        in_range = new_degree != '0 && new_degree <= DEGREE_W'(CFG.MAX_DEGREE);
      end
      REG_FLUX_REF: begin
        writable = 1'b1;
        current  = params_q.flux_ref;
        in_range = new_flux_ref != '0;
      end
      REG_STARVE_MIN: begin
        writable = 1'b1;
        current  = 32'(params_q.starve_min);
      end
      REG_SAT_LEVEL: begin
        writable = 1'b1;
        current  = 32'(params_q.sat_level);
      end
      REG_RATE_SHIFT: begin
        writable = 1'b1;
        current  = 32'(params_q.rate_shift);
        in_range = new_rate_shift <= RATE_SHIFT_W'(RATE_SHIFT_MAX);
      end
      REG_X_MAX: begin
        writable = 1'b1;
        current  = 32'(params_q.x_max);
      end
      REG_MODES: begin
        writable = 1'b1;
        current  = 32'(params_q.modes);
      end
      REG_DRIFT: begin
        writable = 1'b1;
        current  = (32'(params_q.drift_left) << DRIFT_LEFT_LSB) |
            (32'(params_q.drift_right) << DRIFT_RIGHT_LSB) |
            (32'(params_q.drift_shift) << DRIFT_SHIFT_LSB);
      end
      REG_ACTIVE_DEGREE: current = 32'(active_degree_i);
      REG_ACTIVE_MODES: current = 32'(active_modes_i);
      REG_DESC_BASE_LO: begin
        writable = 1'b1;
        current  = desc_base_q[31:0];
      end
      REG_DESC_BASE_HI: begin
        writable = 1'b1;
        current  = desc_base_q[63:32];
      end
      REG_DESC_COUNT: begin
        writable = 1'b1;
        current  = 32'(desc_count_q);
      end
      REG_LOAD_CTRL: begin
        writable = 1'b1;
        current  = 32'({quiesce_q, 1'b0});
      end
      REG_LOAD_STATUS: begin
        current = 32'(load_busy_i) | (32'(commit_pending_i) << 1) | (32'(hold_header_i) << 2)
            | (32'(load_error_code_i) << LOAD_ERROR_LSB) | (32'(load_error_index_i) << LOAD_INDEX_LSB);
      end
      REG_LOADED: current = 32'(loaded[0]) | (32'(loaded[1]) << LOADED_COPY1_LSB);
      REG_VIEW_COUNT: current = counters_i[0];
      REG_ORPHAN_COUNT: current = counters_i[1];
      REG_CUT_COUNT: current = counters_i[2];
      REG_GAP_COUNT: current = counters_i[3];
      REG_TRUNC_COUNT: current = counters_i[4];
      REG_PIXEL_COUNT: current = counters_i[5];
      REG_STAT_VIEW: current = stat_view_i;
      REG_STAT_SUMMARY: current = stat_summary_i;
      REG_COMPRESS_VIEW: current = compress_view_i;
      REG_COMPRESS_LENGTH: current = compress_length_i;
      default: begin
        mapped = 1'b0;
        for (int unsigned m = 0; m < MATERIALS; m++) begin
          if (address == REG_OUT_SHIFT + APB_ADDR_W'(m << WORD_SHIFT)) begin
            mapped   = 1'b1;
            writable = 1'b1;
            current  = 32'(out_shift_q[m]);
          end
          if (address == REG_STAT_MIN + APB_ADDR_W'(m << WORD_SHIFT)) begin
            mapped  = 1'b1;
            current = 32'(signed'(stat_min_i[m]));
          end
          if (address == REG_STAT_MAX + APB_ADDR_W'(m << WORD_SHIFT)) begin
            mapped  = 1'b1;
            current = 32'(signed'(stat_max_i[m]));
          end
        end
        for (int unsigned b = 0; b < BINS; b++) begin
          if (address == REG_EDGE_GAIN + APB_ADDR_W'(b << WORD_SHIFT)) begin
            mapped   = 1'b1;
            writable = 1'b1;
            current  = 32'(edge_gain_q[b]);
          end
          if (address == REG_CORNER_GAIN + APB_ADDR_W'(b << WORD_SHIFT)) begin
            mapped   = 1'b1;
            writable = 1'b1;
            current  = 32'(corner_gain_q[b]);
          end
          if (address == REG_DRIFT_OFFSET + APB_ADDR_W'(b << WORD_SHIFT)) begin
            mapped  = 1'b1;
            current = 32'(signed'(drift_offset_i[b]));
          end
          if (address == REG_DRIFT_ESTIMATE + APB_ADDR_W'(b << WORD_SHIFT)) begin
            mapped  = 1'b1;
            current = drift_estimate_i[b][DRIFT_ESTIMATE_LSB+:APB_DATA_W];
          end
        end
        for (int unsigned f = 0; f < FLAG_COUNT; f++) begin
          if (address == REG_STAT_FLAG_COUNT + APB_ADDR_W'(f << WORD_SHIFT)) begin
            mapped  = 1'b1;
            current = stat_flag_count_i[f];
          end
        end
      end
    endcase
  end

  logic error;

  assign error = !mapped || (pwrite_i && !(writable && in_range));

  // REGISTERED ACCESS
  // Every access is decoded in its first access-phase cycle and completes in the next one, so
  // PREADY, PRDATA and PSLVERR come from flops. A write lands at the completing edge from the
  // address and data still on the bus, which APB holds stable through the wait state.
  logic                  pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic                  write_ok_q;  // accepted write, completes this cycle

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q   <= 1'b0;
      pslverr_q  <= 1'b0;
      prdata_q   <= '0;
      write_ok_q <= 1'b0;
    end else begin
      pready_q   <= first;
      pslverr_q  <= first && error;
      prdata_q   <= (first && !pwrite_i) ? current : '0;
      write_ok_q <= first && pwrite_i && !error;
    end
  end

  // CONTROL AND STAGING REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q             <= 1'b0;
      pixels_per_view_q    <= PIXELS_PER_VIEW_RESET;
      row_pixels_q         <= ROW_PIXELS_RESET;
      close_timeout_q      <= TIMEOUT_RESET;
      params_q.degree      <= DEGREE_RESET;
      params_q.flux_ref    <= FLUX_REF_RESET;
      params_q.starve_min  <= STARVE_MIN_RESET;
      params_q.sat_level   <= SAT_LEVEL_RESET;
      params_q.rate_shift  <= RATE_SHIFT_RESET;
      params_q.x_max       <= X_MAX_RESET;
      params_q.modes       <= '0;
      params_q.drift_left  <= '0;
      params_q.drift_right <= '0;
      params_q.drift_shift <= '0;
      desc_base_q          <= '0;
      desc_count_q         <= '0;
      quiesce_q            <= 1'b0;
      irq_enable_q         <= '0;
    end else if (write_ok_q) begin
      unique case (address)
        REG_CTRL:               enable_q <= merged[0];
        REG_IRQ_ENABLE:         irq_enable_q <= merged[IRQ_W-1:0];
        REG_PIXELS_PER_VIEW:    pixels_per_view_q <= merged[PIX_W:0];
        REG_ROW_PIXELS:         row_pixels_q <= merged[PIX_W:0];
        REG_VIEW_CLOSE_TIMEOUT: close_timeout_q <= merged[TIMEOUT_W-1:0];
        REG_DEGREE:             params_q.degree <= merged[DEGREE_W-1:0];
        REG_FLUX_REF:           params_q.flux_ref <= merged;
        REG_STARVE_MIN:         params_q.starve_min <= merged[COUNT_W-1:0];
        REG_SAT_LEVEL:          params_q.sat_level <= merged[COUNT_W-1:0];
        REG_RATE_SHIFT:         params_q.rate_shift <= merged[RATE_SHIFT_W-1:0];
        REG_X_MAX:              params_q.x_max <= merged[X_W-1:0];
        REG_MODES:              params_q.modes <= merged[MODE_W-1:0];
        REG_DRIFT: begin
          params_q.drift_left  <= merged[DRIFT_LEFT_LSB+:DRIFT_COLUMNS_W];
          params_q.drift_right <= merged[DRIFT_RIGHT_LSB+:DRIFT_COLUMNS_W];
          params_q.drift_shift <= merged[DRIFT_SHIFT_LSB+:DRIFT_SHIFT_W];
        end
        REG_DESC_BASE_LO:       desc_base_q[31:0] <= merged;
        REG_DESC_BASE_HI:       desc_base_q[63:32] <= merged;
        REG_DESC_COUNT:         desc_count_q <= merged[7:0];
        REG_LOAD_CTRL:          quiesce_q <= merged[LOAD_QUIESCE];
        default:                ;
      endcase
    end
  end

  for (genvar m = 0; m < MATERIALS; m++) begin : g_out_shift
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_shift_q[m] <= OUT_SHIFT_RESET;
      end else if (write_ok_q && address == REG_OUT_SHIFT + APB_ADDR_W'(m << WORD_SHIFT)) begin
        out_shift_q[m] <= merged[OUT_SHIFT_W-1:0];
      end
    end
  end

  for (genvar b = 0; b < BINS; b++) begin : g_gains
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        edge_gain_q[b]   <= '0;
        corner_gain_q[b] <= '0;
      end else if (write_ok_q) begin
        if (address == REG_EDGE_GAIN + APB_ADDR_W'(b << WORD_SHIFT)) begin
          edge_gain_q[b] <= merged[GAIN_W-1:0];
        end
        if (address == REG_CORNER_GAIN + APB_ADDR_W'(b << WORD_SHIFT)) begin
          corner_gain_q[b] <= merged[GAIN_W-1:0];
        end
      end
    end
  end

  assign staged_gains_o.edge_gain   = edge_gain_q;
  assign staged_gains_o.corner_gain = corner_gain_q;

  // LOAD REQUEST
  // START reads as 0, so the merged bit is set only by a strobed write of 1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_request_q <= 1'b0;
    end else begin
      load_request_q <= write_ok_q && address == REG_LOAD_CTRL && merged[LOAD_START];
    end
  end

  // INTERRUPT
  // An event in the cycle of a clear of its bit wins, so the bit stays set.
  logic [IRQ_W-1:0] irq_events;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_next;
  logic [IRQ_W-1:0] irq_enable_next;

  always_comb begin
    irq_events                  = '0;
    irq_events[IRQ_LOAD_DONE]   = ev_load_done_i;
    irq_events[IRQ_LOAD_ERROR]  = ev_load_error_i;
    irq_events[IRQ_COMMIT_DONE] = ev_commit_i;
    irq_events[IRQ_TRUNCATED]   = ev_truncated_i;
    irq_events[IRQ_OVERLONG]    = ev_overlong_i;
    irq_events[IRQ_ORPHAN]      = ev_orphan_i;
    irq_events[IRQ_SEQ_GAP]     = ev_gap_i;
    irq_events[IRQ_FLUX_FAULT]  = ev_flux_fault_i;
    irq_events[IRQ_ROW_WIDE]    = ev_row_wide_i;
  end

  // IRQ_STATUS is cleared from the strobed write data, not from the merged word.
  assign irq_clear = (write_ok_q && address == REG_IRQ_STATUS) ? pwdata_i[IRQ_W-1:0] & byte_mask[IRQ_W-1:0] : '0;
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_events;
  assign irq_enable_next = (write_ok_q && address == REG_IRQ_ENABLE) ? merged[IRQ_W-1:0] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
    end
  end

  // OUTPUTS
  assign pready_o           = pready_q;
  assign pslverr_o          = pslverr_q;
  assign prdata_o           = prdata_q;

  assign enable_o           = enable_q;
  assign pixels_per_view_o  = pixels_per_view_q;
  assign row_pixels_o       = row_pixels_q;
  assign close_timeout_o    = close_timeout_q;
  assign staged_params_o    = params_q;
  assign staged_out_shift_o = out_shift_q;
  assign desc_base_o        = desc_base_q;
  assign desc_count_o       = desc_count_q;
  assign quiesce_o          = quiesce_q;
  assign load_request_o     = load_request_q;
  assign irq_o              = irq_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else $error("PENABLE without PSEL");

  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> psel_i && penable_i)
  else $error("APB setup phase not followed by an access phase");

  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && (!pwrite_i || $stable(
      pwdata_i
  )))
  else $error("APB address or data changed between setup and access");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pixels_per_view_q != '0 && pixels_per_view_q <= (PIX_W + 1)'(CFG.PIXELS_MAX))
  else $error("PIXELS_PER_VIEW out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   params_q.degree != '0 && params_q.degree <= DEGREE_W'(CFG.MAX_DEGREE))
  else $error("DEGREE out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) params_q.flux_ref != '0)
  else $error("FLUX_REF is zero");

  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q))
  else $error("interrupt does not follow status and enable");

  // APB HANDSHAKE
  // The checks that look ahead from an access phase also take the sampled reset in their antecedent.
  // The disable condition sees the current reset, already high at the releasing edge, while PREADY
  // was still held low at that edge by an access phase under way through the reset.
  ready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i)
  else $error("PREADY outside the access phase");

  wait_state_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> !pready_o)
  else $error("access completed in its first access-phase cycle");

  one_wait_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && psel_i && penable_i && !pready_o |=> pready_o)
  else $error("access not completed after one wait state");

  one_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |=> !pready_o)
  else $error("PREADY high in two consecutive cycles");

  error_with_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o)
  else $error("PSLVERR without PREADY");

  read_data_at_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prdata_o != '0 |-> pready_o && !pwrite_i)
  else $error("PRDATA driven outside a read completion");

  write_at_completion :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_ok_q |-> pready_o && pwrite_i && !pslverr_o)
  else $error("register write outside a write completion");

  request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && psel_i && penable_i && !pready_o |=>
      psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pprot_i
  ) && (!pwrite_i || $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  )))
  else $error("APB request changed during the wait state");

  enable_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |=> !penable_i)
  else $error("PENABLE still high after the transfer completed");

  // LOADED
  loaded_read_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first && pwrite_i && address == REG_LOADED |=> pslverr_o)
  else $error("write to LOADED accepted");

  loaded_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first && !pwrite_i && address == REG_LOADED |=>
      prdata_o[31:14] == '0 && prdata_o[12] == 1'b0 && prdata_o[7:6] == '0 && prdata_o[4] == 1'b0 &&
      prdata_o[13] == $past(loaded_i[1].pileup) && prdata_o[5] == $past(loaded_i[0].pileup))
  else $error("LOADED fields misplaced");

  // DRIFT STATUS
  localparam int unsigned WINDOW_LSB = 5;  // eight words a window
  localparam int unsigned BIN_ADDR_W = WINDOW_LSB - WORD_SHIFT;

  logic [APB_ADDR_W-WINDOW_LSB-1:0] window;
  logic                             offset_window;
  logic                             estimate_window;
  logic                             status_read;
  logic                             status_bin_mapped;
  logic [           BIN_ADDR_W-1:0] status_bin;
  logic [           APB_DATA_W-1:0] offset_word;
  logic [           APB_DATA_W-1:0] estimate_word;

  assign window = address[APB_ADDR_W-1:WINDOW_LSB];
  assign offset_window = window == REG_DRIFT_OFFSET[APB_ADDR_W-1:WINDOW_LSB];
  assign estimate_window = window == REG_DRIFT_ESTIMATE[APB_ADDR_W-1:WINDOW_LSB];
  assign status_bin = address[WORD_SHIFT+:BIN_ADDR_W];
  assign status_bin_mapped = 32'(status_bin) < BINS;
  assign status_read = first && !pwrite_i && status_bin_mapped;

  always_comb begin
    offset_word   = '0;
    estimate_word = '0;
    for (int unsigned b = 0; b < BINS; b++) begin
      if (32'(status_bin) == b) begin
        offset_word   = APB_DATA_W'(signed'(drift_offset_i[b]));
        estimate_word = drift_estimate_i[b][DRIFT_ESTIMATE_W-1-:APB_DATA_W];
      end
    end
  end

  drift_offset_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_read && offset_window |=> !pslverr_o && prdata_o == $past(
      offset_word
  ))
  else $error("DRIFT_OFFSET read %h", prdata_o);

  drift_estimate_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_read && estimate_window |=> !pslverr_o && prdata_o == $past(
      estimate_word
  ))
  else $error("DRIFT_ESTIMATE read %h", prdata_o);

  drift_status_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first && (offset_window || estimate_window) && (pwrite_i || !status_bin_mapped) |=> pslverr_o)
  else $error("drift status write or read past BINS accepted");

  // COMPRESSION STATUS
  logic compress_window;

  assign compress_window = address == REG_COMPRESS_VIEW || address == REG_COMPRESS_LENGTH;

  compress_status_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first && !pwrite_i && compress_window |=> !pslverr_o && prdata_o == $past(
      address == REG_COMPRESS_VIEW ? compress_view_i : compress_length_i
  ))
  else $error("compression status read %h", prdata_o);

  compress_status_read_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first && pwrite_i && compress_window |=> pslverr_o)
  else $error("write to compression status accepted");

  drift_fields_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first && !pwrite_i && address == REG_DRIFT |=>
      prdata_o[31:20] == '0 && prdata_o[15:12] == '0 && prdata_o[7:4] == '0)
  else $error("DRIFT reads bits outside its fields");
`endif

endmodule
