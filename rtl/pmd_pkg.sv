// Build configuration, derived sizes and shared encodings of the block.
package pmd_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned BINS;
    int unsigned MATERIALS;
    int unsigned MAX_DEGREE;
    int unsigned LANES;
    int unsigned PIXELS_MAX;
    int unsigned GROUPS;
    int unsigned ROW_MAX;
  } pmd_cfg_t;

`ifndef PMD_BINS
  `define PMD_BINS 4
`endif
`ifndef PMD_MATERIALS
  `define PMD_MATERIALS 3
`endif
`ifndef PMD_MAX_DEGREE
  `define PMD_MAX_DEGREE 3
`endif
`ifndef PMD_LANES
  `define PMD_LANES 8
`endif
`ifndef PMD_PIXELS_MAX
  `define PMD_PIXELS_MAX 4096
`endif
`ifndef PMD_GROUPS
  `define PMD_GROUPS 64
`endif
`ifndef PMD_ROW_MAX
  `define PMD_ROW_MAX 64
`endif

  localparam pmd_cfg_t PMD_CFG_DEFAULT = '{
      BINS: `PMD_BINS,
      MATERIALS: `PMD_MATERIALS,
      MAX_DEGREE: `PMD_MAX_DEGREE,
      LANES: `PMD_LANES,
      PIXELS_MAX: `PMD_PIXELS_MAX,
      GROUPS: `PMD_GROUPS,
      ROW_MAX: `PMD_ROW_MAX
  };

  // FIXED WIDTHS
  localparam int unsigned COUNT_W = 16;  // raw bin count
  localparam int unsigned CORR_W = 20;  // corrected bin count
  localparam int unsigned X_W = 16;  // line integral, unsigned Q4.12
  localparam int unsigned COEF_W = 24;  // polynomial and rate coefficients
  localparam int unsigned ACC_W = 32;  // Horner stack and result
  localparam int unsigned OUT_W = 16;  // packed material
  localparam int unsigned FLAG_W = 8;
  localparam int unsigned SUMMARY_W = 8;
  localparam int unsigned VIEW_W = 32;
  localparam int unsigned FLUX_W = 32;
  localparam int unsigned RATE_SEGMENTS = 32;
  localparam int unsigned RATE_SHIFT_W = 5;
  localparam int unsigned RATE_SHIFT_MAX = 16;
  localparam int unsigned OUT_SHIFT_W = 4;
  localparam int unsigned DEGREE_W = 3;
  localparam int unsigned TIMEOUT_W = 24;
  localparam int unsigned LOG_FRAC_W = 20;  // fraction bits of the internal log
  localparam int unsigned LOG_W = 25;  // internal log, unsigned Q5.20
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned COEF_LATENCY = 3;  // lane request to coefficient at the lane
  localparam int unsigned MAP_LATENCY = 2;  // group-map request to group
  localparam int unsigned WINDOW_COUNT_W = 22;  // count, or the sum of a block's counts
  localparam int unsigned DIFF_W = 25;  // signed neighbour difference, or a block's sum of them
  localparam int unsigned MEMBER_W = 3;  // good members of a block, 0 to 4
  localparam int unsigned BLOCK_COUNT_W = 24;  // log input of a block, usat24
  localparam int unsigned FLIGHT_DELTA_W = 3;  // in-flight change of a block, +1 to -3
  localparam int unsigned GAIN_W = 16;  // charge-sharing gain, signed Q1.15
  localparam int unsigned GAIN_FRACTION_W = 15;
  localparam int unsigned MODE_W = 5;
  localparam int unsigned PILEUP_FRACTION_W = 23;  // spill fraction k, signed Q1.23
  localparam int unsigned DRIFT_COLUMNS_W = 4;  // DRIFT.LEFT and DRIFT.RIGHT, 0 to 15
  localparam int unsigned DRIFT_SHIFT_W = 4;  // DRIFT.SHIFT, 0 to 15
  localparam int unsigned DRIFT_VALUE_W = 27;  // signed bin level v, 20 fraction bits
  localparam int unsigned DRIFT_EXTRA_W = 16;  // estimate fraction bits below those of v
  localparam int unsigned DRIFT_ESTIMATE_W = DRIFT_VALUE_W + DRIFT_EXTRA_W;  // signed, 36 fraction bits
  localparam int unsigned RICE_LIMIT = 8;  // QLIMIT, unary length of an escape
  localparam int unsigned RICE_K_W = 4;  // Rice parameter k, 0 to 15
  localparam int unsigned RICE_SUM_W = 20;  // running sum A of a material
  localparam int unsigned RICE_SUM_SHIFT = 4;  // A += u - (A >> 4)
  localparam logic [RICE_SUM_W-1:0] RICE_SUM_START = 20'd256;  // A at a view's first pixel, k = 4
  localparam int unsigned CODE_W = RICE_LIMIT + OUT_W;  // longest code, an escape
  localparam int unsigned CODE_LENGTH_W = 5;  // 1 to 24 bits
  localparam int unsigned VIEW_FIELD_W = 32;  // output pixel count and first-row length
  localparam int unsigned VIEW_BITS_W = 32;  // COMPRESS_LENGTH

  // DERIVED SIZES
  // Each function takes the whole configuration and reads only the fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned binomial(int unsigned n, int unsigned k);
    int unsigned result;
    result = 1;
    for (int unsigned i = 1; i <= k; i++) begin
      result = result * (n - k + i) / i;
    end
    return result;
  endfunction

  function automatic int unsigned slot_groups(pmd_cfg_t cfg);
    return (cfg.MATERIALS > 3) ? cfg.MATERIALS : 3;
  endfunction

  function automatic int unsigned terms(pmd_cfg_t cfg, int unsigned degree);
    return binomial(cfg.BINS + degree, degree);
  endfunction

  function automatic int unsigned slots(pmd_cfg_t cfg, int unsigned degree);
    return slot_groups(cfg) * terms(cfg, degree);
  endfunction

  function automatic int unsigned rounds(pmd_cfg_t cfg, int unsigned degree);
    return (slots(cfg, degree) + cfg.LANES - 1) / cfg.LANES;
  endfunction

  function automatic int unsigned rows(pmd_cfg_t cfg);
    return rounds(cfg, cfg.MAX_DEGREE);
  endfunction

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value > 1) ? $clog2(value) : 1;
  endfunction

  function automatic int unsigned seq_width(pmd_cfg_t cfg);
    return $clog2(2 * cfg.LANES);
  endfunction

  function automatic int unsigned pixel_width(pmd_cfg_t cfg);
    return $clog2(cfg.PIXELS_MAX);
  endfunction

  function automatic int unsigned group_width(pmd_cfg_t cfg);
    return clog2_min1(cfg.GROUPS);
  endfunction

  function automatic int unsigned row_width(pmd_cfg_t cfg);
    return clog2_min1(rows(cfg));
  endfunction

  function automatic int unsigned slot_width(pmd_cfg_t cfg);
    return $clog2(rows(cfg) * cfg.LANES);
  endfunction

  function automatic int unsigned bank_addr_width(pmd_cfg_t cfg);
    return row_width(cfg) + group_width(cfg);
  endfunction

  function automatic int unsigned table_addr_width(pmd_cfg_t cfg);
    int unsigned coef_width;
    coef_width = group_width(cfg) + slot_width(cfg);
    return (coef_width > pixel_width(cfg)) ? coef_width : pixel_width(cfg);
  endfunction

  function automatic int unsigned table_data_width(pmd_cfg_t cfg);
    return (cfg.BINS * X_W > AXI_DATA_W) ? cfg.BINS * X_W : AXI_DATA_W;
  endfunction

  function automatic int unsigned out_data_width(pmd_cfg_t cfg);
    return (cfg.MATERIALS * OUT_W + FLAG_W > 56) ? cfg.MATERIALS * OUT_W + FLAG_W : 56;
  endfunction

  function automatic int unsigned column_width(pmd_cfg_t cfg);
    return clog2_min1(cfg.ROW_MAX);
  endfunction

  function automatic int unsigned air_beats(pmd_cfg_t cfg);
    return (cfg.BINS + 3) / 4;
  endfunction

  // PILEUP entries are addressed {segment, b - 1} on the table write bus
  function automatic int unsigned pileup_bin_width(pmd_cfg_t cfg);
    return clog2_min1(cfg.BINS - 1);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Product and tile count of sizes while the design elaborates, written without the multiply
  // and divide operators.
  function automatic longint unsigned times(int unsigned a, int unsigned b);
    longint unsigned result;
    result = 0;
    for (int i = 0; i < 32; i++) begin
      if (b[i]) begin
        result = result + (longint'(a) << i);
      end
    end
    return result;
  endfunction

  function automatic int unsigned tiles(int unsigned size, int unsigned tile);
    int unsigned count;
    int unsigned covered;
    count   = 0;
    covered = 0;
    while (covered < size) begin
      covered = covered + tile;
      count   = count + 1;
    end
    return count;
  endfunction

  // PIXEL FLAGS
  localparam int unsigned FLAG_STARVED = 0;
  localparam int unsigned FLAG_SATURATED = 1;
  localparam int unsigned FLAG_REPLACED = 2;
  localparam int unsigned FLAG_UNREPLACEABLE = 3;
  localparam int unsigned FLAG_RANGE = 4;
  localparam int unsigned FLAG_PADDED = 5;
  localparam int unsigned FLAG_CLIPPED = 6;

  // flags that make PIXEL_FLAGS in the trailer
  localparam logic [FLAG_W-1:0] FLAG_QUALITY_MASK = 8'b0101_1111;

  // VIEW ERROR SUMMARY
  localparam int unsigned SUM_TRUNCATED = 0;
  localparam int unsigned SUM_OVERLONG = 1;
  localparam int unsigned SUM_SEQ_GAP = 2;
  localparam int unsigned SUM_FLUX_FAULT = 3;
  localparam int unsigned SUM_NEW_CALIBRATION = 4;
  localparam int unsigned SUM_PIXEL_FLAGS = 5;
  localparam int unsigned SUM_ROW_WIDE = 6;
  localparam int unsigned SUM_COMPRESSED = 7;

  // TABLES
  typedef enum logic [2:0] {
    TABLE_RATE = 3'd0,
    TABLE_AIR  = 3'd1,
    TABLE_BAD  = 3'd2,
    TABLE_MAP  = 3'd3,
    TABLE_COEF = 3'd4,
    TABLE_PILEUP = 3'd5
  } pmd_table_e;

  typedef struct packed {
    logic pileup;
    logic map;
    logic bad;
    logic air;
    logic rate;
  } pmd_select_t;

  // RUN-TIME MODES
  localparam int unsigned MODE_CHARGE_SHARING = 0;
  localparam int unsigned MODE_PILEUP = 1;
  localparam int unsigned MODE_BINNING = 2;
  localparam int unsigned MODE_DRIFT = 3;
  localparam int unsigned MODE_COMPRESS = 4;

  // committed parameters of one calibration epoch
  typedef struct packed {
    logic [MODE_W-1:0]       modes;
    logic [DEGREE_W-1:0]     degree;
    logic [FLUX_W-1:0]       flux_ref;
    logic [COUNT_W-1:0]      starve_min;
    logic [COUNT_W-1:0]      sat_level;
    logic [RATE_SHIFT_W-1:0] rate_shift;
    logic [X_W-1:0]          x_max;
    logic [DRIFT_COLUMNS_W-1:0] drift_left;
    logic [DRIFT_COLUMNS_W-1:0] drift_right;
    logic [DRIFT_SHIFT_W-1:0]   drift_shift;
  } pmd_params_t;

  // LOADER ERROR CODES
  typedef enum logic [3:0] {
    LOAD_OK             = 4'd0,
    LOAD_ERR_AXI        = 4'd1,
    LOAD_ERR_CRC        = 4'd2,
    LOAD_ERR_TYPE       = 4'd3,
    LOAD_ERR_ALIGN      = 4'd4,
    LOAD_ERR_LENGTH     = 4'd5,
    LOAD_ERR_GROUP      = 4'd6,
    LOAD_ERR_LIVE       = 4'd7,
    LOAD_ERR_INVALID    = 4'd8,
    LOAD_ERR_INCOMPLETE = 4'd9,
    LOAD_ERR_MAP_ENTRY  = 4'd10,
    LOAD_ERR_LOST       = 4'd11,
    LOAD_ERR_MODE_TABLE = 4'd12
  } pmd_load_error_e;

  // INTERRUPT EVENTS
  localparam int unsigned IRQ_LOAD_DONE = 0;
  localparam int unsigned IRQ_LOAD_ERROR = 1;
  localparam int unsigned IRQ_COMMIT_DONE = 2;
  localparam int unsigned IRQ_TRUNCATED = 3;
  localparam int unsigned IRQ_OVERLONG = 4;
  localparam int unsigned IRQ_ORPHAN = 5;
  localparam int unsigned IRQ_SEQ_GAP = 6;
  localparam int unsigned IRQ_FLUX_FAULT = 7;
  localparam int unsigned IRQ_ROW_WIDE = 8;
  localparam int unsigned IRQ_W = 9;

  // REGISTER OFFSETS
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD0 = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD1 = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD2 = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_PIXELS_PER_VIEW = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_ROW_PIXELS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_VIEW_CLOSE_TIMEOUT = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_DEGREE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_FLUX_REF = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_STARVE_MIN = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_SAT_LEVEL = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_RATE_SHIFT = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_X_MAX = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_MODES = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_OUT_SHIFT = 12'h060;  // one word a material
  localparam logic [APB_ADDR_W-1:0] REG_ACTIVE_DEGREE = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_ACTIVE_MODES = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_EDGE_GAIN = 12'h0A0;  // one word a bin
  localparam logic [APB_ADDR_W-1:0] REG_CORNER_GAIN = 12'h0C0;  // one word a bin
  localparam logic [APB_ADDR_W-1:0] REG_DESC_BASE_LO = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_BASE_HI = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_DESC_COUNT = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_LOAD_CTRL = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_LOAD_STATUS = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_LOADED = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_VIEW_COUNT = 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_ORPHAN_COUNT = 12'h204;
  localparam logic [APB_ADDR_W-1:0] REG_CUT_COUNT = 12'h208;
  localparam logic [APB_ADDR_W-1:0] REG_GAP_COUNT = 12'h20C;
  localparam logic [APB_ADDR_W-1:0] REG_TRUNC_COUNT = 12'h210;
  localparam logic [APB_ADDR_W-1:0] REG_PIXEL_COUNT = 12'h214;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_VIEW = 12'h300;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_SUMMARY = 12'h304;
  localparam logic [APB_ADDR_W-1:0] REG_STAT_FLAG_COUNT = 12'h310;  // one word a flag, 0 to 6
  localparam logic [APB_ADDR_W-1:0] REG_STAT_MIN = 12'h340;  // one word a material
  localparam logic [APB_ADDR_W-1:0] REG_STAT_MAX = 12'h360;  // one word a material
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT_OFFSET = 12'h380;  // one word a bin
  localparam logic [APB_ADDR_W-1:0] REG_DRIFT_ESTIMATE = 12'h3A0;  // one word a bin
  localparam logic [APB_ADDR_W-1:0] REG_COMPRESS_VIEW = 12'h3C0;
  localparam logic [APB_ADDR_W-1:0] REG_COMPRESS_LENGTH = 12'h3C4;

  localparam logic [31:0] ID_VALUE = 32'h504D_4401;

endpackage
