// Self-checking testbench of the block formation unit against a frame-level reference.
module tb_binning;
  import pmd_pkg::*;

  localparam pmd_cfg_t CFG = PMD_CFG_DEFAULT;
  `include "pmd_payload.svh"

  localparam int unsigned ROW_MAX = CFG.ROW_MAX;
  localparam int unsigned PIXELS_MAX = CFG.PIXELS_MAX;
  localparam int unsigned SEQ_MOD = 1 << SEQ_W;
  localparam int unsigned DIFF_LIMIT = (1 << 22) - 1;  // a pixel difference lies in (-2^22, 2^22)
  localparam int unsigned COUNT_LIMIT = (1 << CORR_W) - 1;
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;

`ifdef TB_VIEWS
  localparam int unsigned VIEWS = `TB_VIEWS;
`else
  localparam int unsigned VIEWS = 400;
`endif

  // epoch 0 bins, epoch 1 does not
  localparam logic [1:0][MODE_W-1:0] MODES = {4'b0001, 4'b0101};

  typedef struct packed {
    window_pixel_t                    pixel;
    logic                             merge;
    logic signed [FLIGHT_DELTA_W-1:0] delta;
  } beat_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // DUT
  logic                               in_valid;
  logic                               in_ready;
  window_pixel_t                      in_data;
  logic                               out_valid;
  logic                               out_ready;
  window_pixel_t                      out_data;
  pmd_params_t   [               1:0] params;
  logic                               merge_valid;
  logic                               merge_epoch;
  logic signed   [FLIGHT_DELTA_W-1:0] merge_delta;

  // reference columns of each epoch, drawn again at the start of each phase
  logic          [               1:0][DRIFT_COLUMNS_W-1:0] drift_left;
  logic          [               1:0][DRIFT_COLUMNS_W-1:0] drift_right;

  always_comb begin
    params = '0;
    for (int e = 0; e < 2; e++) begin
      params[e].modes       = MODES[e];
      params[e].drift_left  = drift_left[e];
      params[e].drift_right = drift_right[e];
    end
  end

  pmd_binning #(
      .CFG           (CFG),
      .window_pixel_t(window_pixel_t)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .in_valid_i   (in_valid),
      .in_ready_o   (in_ready),
      .in_data_i    (in_data),
      .out_valid_o  (out_valid),
      .out_ready_i  (out_ready),
      .out_data_o   (out_data),
      .params_i     (params),
      .merge_valid_o(merge_valid),
      .merge_epoch_o(merge_epoch),
      .merge_delta_o(merge_delta)
  );

  // STIMULUS AND REFERENCE
  window_pixel_t stimulus                                                                    [$];
  beat_t         expected                                                                    [$];
  int unsigned   flush_steps;  // input cycles the unit may hold for flushes and view changes

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic [DIFF_W-1:0] random_diff();
    int value;
    value = int'(pick(0, 2 * DIFF_LIMIT)) - int'(DIFF_LIMIT);
    return DIFF_W'(value);
  endfunction

  task automatic make_view(input int unsigned shape);
    int unsigned          width;
    int unsigned          pixels;
    int unsigned          pad_from;
    int unsigned          height;
    int unsigned          block_width;
    int unsigned          block_height;
    logic                 owed;
    int unsigned          holder;
    logic                 epoch;
    logic                 wide;
    logic                 correct;
    logic                 binned;
    logic          [31:0] flux;
    logic                 clear;
    window_pixel_t        view         [];

    // shape
    case (shape % 6)
      0: width = pick(1, 4);
      1: width = pick(1, ROW_MAX);
      2: width = ROW_MAX;
      3: width = (ROW_MAX < PIXELS_MAX) ? pick(ROW_MAX + 1, 2 * ROW_MAX) : ROW_MAX;
      default: width = pick(1, (ROW_MAX < 8) ? ROW_MAX : 8);
    endcase
    case ($urandom % 4)
      0: pixels = pick(1, width);
      1: pixels = width * pick(1, 6);
      default: pixels = pick(1, width * 7);
    endcase
    if (pixels > PIXELS_MAX) begin
      pixels = PIXELS_MAX;
    end
    pad_from = ($urandom % 3 == 0) ? pick(0, pixels - 1) : pixels;
    epoch = 1'($urandom);
    wide = width > ROW_MAX;
    correct = !wide && 1'($urandom);
    binned = MODES[epoch][MODE_BINNING] && !wide;
    flux = $urandom;
    clear = 1'($urandom);

    // pixels
    view = new[pixels];
    for (int unsigned p = 0; p < pixels; p++) begin
      window_pixel_t pixel;
      logic          pad;
      pixel                = '0;
      pad                  = p >= pad_from;
      pixel.tag.seq        = SEQ_W'($urandom);
      pixel.tag.index      = PIX_W'(p);
      pixel.tag.row_end    = (p % width == width - 1) || p == pixels - 1;
      pixel.tag.view_first = p == 0;
      pixel.tag.view_last  = p == pixels - 1;
      pixel.tag.epoch      = epoch;
      pixel.tag.wide       = wide;
      pixel.tag.bad        = ($urandom % 7) == 0;
      pixel.flux           = (p == 0) ? flux : '0;
      pixel.row_pixels     = ROW_PIXELS_W'(width);
      pixel.correct        = correct;
      pixel.members        = MEMBER_W'(1);
      pixel.air_reference      = 1'($urandom);
      pixel.drift_clear    = clear && p == 0;
      if (pad) begin
        pixel.tag.flags[FLAG_PADDED] = 1'b1;
      end else begin
        pixel.tag.flags[FLAG_SATURATED] = ($urandom % 9) == 0;
        for (int unsigned b = 0; b < BINS; b++) begin
          pixel.starved[b] = ($urandom % 5) == 0;
          pixel.count[b] =
              WINDOW_COUNT_W'(($urandom % 4 == 0) ? COUNT_LIMIT : pick(0, COUNT_LIMIT));
          if (correct && !pixel.tag.bad) begin
            pixel.edge_diff[b]   = random_diff();
            pixel.corner_diff[b] = random_diff();
          end
        end
        pixel.tag.flags[FLAG_STARVED] = pixel.starved != '0;
      end
      view[p] = pixel;
      stimulus.push_back(pixel);
    end

    if (!binned) begin
      for (int unsigned p = 0; p < pixels; p++) begin
        beat_t beat;
        beat       = '0;
        beat.pixel = view[p];
        expected.push_back(beat);
      end
      flush_steps += 1;
      return;
    end

    // blocks, straight from the frame
    height = (pixels + width - 1) / width;
    block_width = (width + 1) / 2;
    block_height = (height + 1) / 2;

    // A last row that ends before the last block leaves blocks with no pixel of the view, and the
    // view's last block then absorbs the last pixel in place of the block that holds it.
    owed = 2 * (block_height - 1) * width + 2 * (block_width - 1) >= pixels;
    holder = (pixels - 1) / width / 2 * block_width + (pixels - 1) % width / 2;

    for (int unsigned r = 0; r < block_height; r++) begin
      for (int unsigned c = 0; c < block_width; c++) begin
        beat_t                  beat;
        int unsigned            good;
        int unsigned            entered;
        int unsigned            absorbed;
        logic                   padded;
        logic                   saturated;
        logic        [BINS-1:0] starved;
        longint                 count     [BINS];
        longint                 edge_sum  [BINS];
        longint                 corner_sum[BINS];
        int unsigned            k;
        k = r * block_width + c;
        good = 0;
        entered = 0;
        padded = 1'b1;
        saturated = 1'b0;
        starved = '1;
        for (int unsigned b = 0; b < BINS; b++) begin
          count[b] = 0;
          edge_sum[b] = 0;
          corner_sum[b] = 0;
        end
        for (int unsigned i = 0; i < 2; i++) begin
          for (int unsigned j = 0; j < 2; j++) begin
            int unsigned row;
            int unsigned column;
            int unsigned p;
            row = 2 * r + i;
            column = 2 * c + j;
            if (row >= height || column >= width) begin
              continue;
            end
            p = row * width + column;
            if (p >= pixels) begin
              continue;  // past the view, a padded member
            end
            entered++;
            padded = padded && view[p].tag.flags[FLAG_PADDED];
            if (view[p].tag.flags[FLAG_PADDED] || view[p].tag.bad) begin
              continue;
            end
            good++;
            saturated = saturated || view[p].tag.flags[FLAG_SATURATED];
            starved   = starved & view[p].starved;
            for (int unsigned b = 0; b < BINS; b++) begin
              count[b] += longint'(view[p].count[b]);
              edge_sum[b] += longint'($signed(view[p].edge_diff[b]));
              corner_sum[b] += longint'($signed(view[p].corner_diff[b]));
            end
          end
        end
        absorbed = entered;
        if (owed && k == holder) begin
          absorbed--;
        end
        if (owed && k == block_width * block_height - 1) begin
          absorbed++;
        end

        beat                      = '0;
        beat.merge                = 1'b1;
        beat.delta                = FLIGHT_DELTA_W'(1 - int'(absorbed));
        beat.pixel.tag.index      = PIX_W'(k);
        beat.pixel.tag.row_end    = c == block_width - 1;
        beat.pixel.tag.view_first = k == 0;
        beat.pixel.tag.view_last  = k == block_width * block_height - 1;
        beat.pixel.tag.epoch      = epoch;
        beat.pixel.tag.bad        = good == 0 && !padded;
        beat.pixel.flux           = (k == 0) ? flux : '0;
        beat.pixel.binned         = 1'b1;
        beat.pixel.correct        = correct;
        beat.pixel.air_reference      = c < drift_left[epoch] || c + drift_right[epoch] >= block_width;
        beat.pixel.drift_clear    = clear && k == 0;
        beat.pixel.members        = MEMBER_W'(good);
        beat.pixel.starved        = (good != 0) ? starved : '0;
        if (padded) begin
          beat.pixel.tag.flags = 8'h20;
        end else begin
          beat.pixel.tag.flags[FLAG_SATURATED] = saturated;
          beat.pixel.tag.flags[FLAG_REPLACED]  = good >= 1 && good <= 3;
          beat.pixel.tag.flags[FLAG_STARVED]   = beat.pixel.starved != '0;
        end
        for (int unsigned b = 0; b < BINS; b++) begin
          beat.pixel.count[b]       = WINDOW_COUNT_W'(count[b]);
          beat.pixel.edge_diff[b]   = DIFF_W'(edge_sum[b]);
          beat.pixel.corner_diff[b] = DIFF_W'(corner_sum[b]);
        end
        expected.push_back(beat);
      end
    end

    // blocks of the last block row left after the last pixel, and a cycle at the view change
    if (((height - 1) % 2) == 1) begin
      flush_steps += block_width - 1 - ((pixels - 1) % width) / 2 + 1;
    end else begin
      flush_steps += block_width + 1;
    end
  endtask

  // DRIVER
  int unsigned valid_percent;
  int unsigned ready_percent;
  int unsigned in_waits;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (!in_valid || in_ready) begin
      if (stimulus.size() != 0 && pick(1, 100) <= valid_percent) begin
        in_valid <= 1'b1;
        in_data  <= stimulus.pop_front();
      end else begin
        in_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
    end else begin
      out_ready <= pick(1, 100) <= ready_percent;
    end
  end

  // MONITOR
  int unsigned received;
  int unsigned errors;
  int unsigned blocks;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      received <= 0;
      in_waits <= 0;
    end else begin
      if (in_valid && !in_ready) begin
        in_waits <= in_waits + 1;
      end
      if (!out_valid || !out_ready) begin
        if (merge_valid) begin
          $error("merge without an output handshake");
          errors++;
        end
      end else if (expected.size() == 0) begin
        $error("beat %0d was not expected", received);
        errors++;
      end else begin
        beat_t         want;
        window_pixel_t got;
        want = expected.pop_front();
        got  = out_data;
        received <= received + 1;
        if (got.tag.seq != SEQ_W'(received % SEQ_MOD)) begin
          $error("beat %0d has sequence number %0d", received, got.tag.seq);
          errors++;
        end
        got.tag.seq = want.pixel.tag.seq;
        if (want.merge && !want.pixel.tag.view_first) begin
          got.flux = want.pixel.flux;
        end
        if (got !== want.pixel) begin
          $error("beat %0d (index %0d): got %p, expected %p", received, want.pixel.tag.index, got,
                 want.pixel);
          errors++;
        end
        if (merge_valid !== want.merge || (want.merge && (merge_epoch !== want.pixel.tag.epoch ||
            merge_delta !== want.delta))) begin
          $error("beat %0d: merge %0d epoch %0d delta %0d, expected %0d %0d %0d", received,
                 merge_valid, merge_epoch, merge_delta, want.merge, want.pixel.tag.epoch,
                 want.delta);
          errors++;
        end
        if (want.merge) begin
          blocks++;
        end
      end
    end
  end

  // PHASES
  task automatic run_phase(input string name, input int unsigned views, input int unsigned valid,
                           input int unsigned ready, input bit check_rate);
    int unsigned cycles;
    int unsigned waits_before;
    int unsigned allowed;
    waits_before = in_waits;
    flush_steps  = 0;
    for (int e = 0; e < 2; e++) begin
      drift_left[e]  = DRIFT_COLUMNS_W'(($urandom % 2 == 0) ? pick(0, 3) : pick(0, 15));
      drift_right[e] = DRIFT_COLUMNS_W'(($urandom % 2 == 0) ? pick(0, 3) : pick(0, 15));
    end
    for (int unsigned v = 0; v < views; v++) begin
      make_view($urandom);
    end
    allowed = flush_steps;
    valid_percent = valid;
    ready_percent = ready;
    cycles = 0;
    while ((stimulus.size() != 0 || in_valid || expected.size() != 0) && cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    if (stimulus.size() != 0 || expected.size() != 0) begin
      $error("%s: watchdog after %0d cycles, %0d pixels and %0d beats left", name, cycles,
             stimulus.size(), expected.size());
      errors++;
    end
    $display("%s: %0d views in %0d cycles, input held %0d cycles, flush allowance %0d", name,
             views, cycles, in_waits - waits_before, allowed);
    if (check_rate && in_waits - waits_before > allowed) begin
      $error("%s: input held %0d cycles, more than the %0d of the flushes", name,
             in_waits - waits_before, allowed);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    blocks = 0;
    valid_percent = 0;
    ready_percent = 0;
    drift_left = '0;
    drift_right = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // idle input with unknown data, as from an output register without reset
    repeat (8) @(posedge clk);

    run_phase("full rate", VIEWS, 100, 100, 1'b1);
    run_phase("random gaps", VIEWS, 70, 60, 1'b0);
    run_phase("slow output", VIEWS / 4, 100, 15, 1'b0);

    $display("%0d beats, %0d blocks, %0d errors", received, blocks, errors);
    if (blocks == 0) begin
      $error("no block was formed");
    end
    $finish;
  end

endmodule
