// Formal harness: order, packed stream, view field, Rice codes and progress of the compressor.
module pmd_compress_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT,
    parameter logic [3:0] CHECKS = 4'b1111,  // order, stream, rice, progress
    parameter bit READY_ALWAYS = 1'b0
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   in_valid_i,
    input logic [          out_data_width(CFG)-1:0] in_data_i,
    input logic                                   in_last_i,
    input logic                                   in_row_end_i,
    input logic                                   in_epoch_i,
    input logic [                            1:0] compress_i,
    input logic                                   m_axis_tready_i,
    input logic                                   watch_i,
    input logic [                CODE_LENGTH_W-1:0] watch_bit_i
);

  `include "pmd_compress_env.svh"

  localparam bit CHECK_ORDER = CHECKS[0];
  localparam bit CHECK_STREAM = CHECKS[1];
  localparam bit CHECK_RICE = CHECKS[2];
  localparam bit CHECK_PROGRESS = CHECKS[3];

  localparam int unsigned W = OUT_DATA_W;
  localparam int unsigned FIELD_LSB = W - VIEW_FIELD_W;
  localparam int unsigned HALF_W = VIEW_FIELD_W / 2;
  localparam int unsigned PIXEL_BITS_MAX = CODE_W * MATERIALS + FLAG_W;
  localparam int unsigned BITS_W =
      $clog2(CFG.PIXELS_MAX * (MATERIALS + 1) * CODE_W + VIEW_FIELD_W + 1);
  localparam int unsigned BEAT_W = BITS_W;
  localparam int unsigned LENGTH_W = $clog2(CFG.PIXELS_MAX * PIXEL_BITS_MAX + 1);  // B in the RTL
  localparam int unsigned CURSOR_W = $clog2(MATERIALS + 1);
  localparam int unsigned QUEUE = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE);

  logic checking;

  assign checking = started_q && rst_ni;

  // OUTPUT SOURCES
  // The harness keeps the plain beat or the compressed trailer that the output register should
  // hold. A beat that is neither is a data beat of a compressed view.
  logic                  plain_pending_q;
  logic [OUT_DATA_W-1:0] plain_data_q;
  logic                  plain_last_q;
  logic                  trailer_pending_q;
  logic [OUT_DATA_W-1:0] trailer_data_q;
  logic                  plain_taken;
  logic                  compressed_trailer_taken;
  logic                  data_pending;
  logic                  data_sent;

  assign plain_taken = in_taken && !view_compressed;
  assign compressed_trailer_taken = trailer_taken && view_compressed;
  assign data_pending = out_valid && !plain_pending_q && !trailer_pending_q;
  assign data_sent = data_pending && m_axis_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plain_pending_q   <= 1'b0;
      trailer_pending_q <= 1'b0;
    end else begin
      if (out_taken) begin
        plain_pending_q   <= 1'b0;
        trailer_pending_q <= 1'b0;
      end
      if (plain_taken) begin
        plain_pending_q <= 1'b1;
      end
      if (compressed_trailer_taken) begin
        trailer_pending_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (plain_taken) begin
      plain_data_q <= in_data_i;
      plain_last_q <= in_last_i;
    end
    if (compressed_trailer_taken) begin
      trailer_data_q <= in_data_i | (OUT_DATA_W'(1) << COMPRESSED_BIT);
    end
  end

  if (CHECK_ORDER) begin : g_order
    always_comb begin
      if (checking) begin
        // the RTL latches the same view mode
        assert (view_open_q == !u_compress.view_start_q);
        if (view_open_q) begin
          assert (view_compressed_q == u_compress.view_compressed_q);
        end

        // helpers: the RTL counts the same pixels and rows
        assert (u_compress.pixel_count_q == view_pixels_q);
        assert (u_compress.first_row_q == first_row_q);
        assert (u_compress.first_row_done_q == first_row_done_q);
        assert (view_open_q == (view_pixels_q != '0));
        assert (first_row_q <= view_pixels_q && (first_row_q == view_pixels_q || first_row_done_q));

        // plain beats and compressed trailers leave unchanged, in order and once
        if (plain_pending_q) begin
          assert (out_valid && out_data == plain_data_q && out_last == plain_last_q);
        end
        if (trailer_pending_q) begin
          assert (out_valid && out_last && out_data == trailer_data_q);
          assert (trailer_data_q[COMPRESSED_BIT]);
        end
        if (plain_pending_q && plain_last_q) begin
          assert (!plain_data_q[COMPRESSED_BIT]);
        end
        if (plain_pending_q && !plain_last_q) begin
          assert (view_open_q && !view_compressed_q);
        end
        if (plain_taken || compressed_trailer_taken) begin
          assert (!(plain_pending_q || trailer_pending_q) || m_axis_tready_i);
        end

        // any other beat is a data beat of the open compressed view
        if (data_pending) begin
          assert (!out_last && view_open_q && view_compressed_q);
        end
        assert (!u_compress.load_packer ||
                (!u_compress.view_start_q && u_compress.view_compressed_q));

        // pixels counted at the input handshake
        if (pixel_taken && !view_compressed) begin
          assert (pixels_sent == (PIX_W + 1)'(1));
        end else if (compressed_trailer_taken) begin
          assert (pixels_sent == view_pixels_q);
        end else begin
          assert (pixels_sent == '0);
        end
      end
    end
  end

  // STREAM OF A VIEW
  // Code bits entered and data beats sent since the last compressed trailer. One bit of one
  // code, chosen freely as the code enters the packer, is followed to its place in the stream.
  logic [BITS_W-1:0] code_bits_q;
  logic [BITS_W-1:0] codes_q;  // codes entered
  logic [CURSOR_W+1:0] coder_codes;  // codes in S0, S1 and S2
  logic [BEAT_W-1:0] beats_q;
  logic [ OUT_DATA_W-1:0] last_beat_q;
  logic [ OUT_DATA_W-1:0] before_last_q;
  logic              watched_q;
  logic [BITS_W-1:0] watch_place_q;
  logic              watch_value_q;
  logic [BITS_W-1:0] length_taken_q;  // B of the compressed trailer on the output
  logic [BITS_W-1:0] length_sent_q;
  logic [VIEW_W-1:0] view_sent_q;
  logic              code_in;
  logic [CODE_W-1:0] code;
  logic [CODE_LENGTH_W-1:0] code_length;
  logic              watch_start;
  logic              watch_leaves;

  assign code_in = u_compress.code_in;
  assign coder_codes = (u_compress.s0_valid_q ? (CURSOR_W + 2)'(MATERIALS + 1)
                        - (CURSOR_W + 2)'(u_compress.s0_step_q) : '0)
      + (CURSOR_W + 2)'(u_compress.s1_valid_q) + (CURSOR_W + 2)'(u_compress.s2_valid_q);
  assign code = u_compress.s2_code_q;
  assign code_length = u_compress.s2_length_q;
  assign watch_start = code_in && watch_i && !watched_q && watch_bit_i < code_length;
  assign watch_leaves = watched_q && data_sent && BITS_W'(beats_q) == watch_place_q / BITS_W'(W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_bits_q   <= '0;
      codes_q       <= '0;
      beats_q       <= '0;
      watched_q     <= 1'b0;
      watch_place_q <= '0;
      watch_value_q <= 1'b0;
      length_taken_q <= '0;
      length_sent_q  <= '0;
      view_sent_q    <= '0;
    end else begin
      if (compressed_trailer_taken) begin
        code_bits_q <= '0;
        codes_q     <= '0;
        beats_q     <= '0;
      end else begin
        if (code_in) begin
          code_bits_q <= code_bits_q + BITS_W'(code_length);
          codes_q     <= codes_q + 1'b1;
        end
        if (data_sent) begin
          beats_q <= beats_q + 1'b1;
        end
      end

      if (watch_start) begin
        watched_q     <= 1'b1;
        watch_place_q <= code_bits_q + BITS_W'(watch_bit_i);
        watch_value_q <= code[watch_bit_i];
      end else if (watch_leaves) begin
        watched_q <= 1'b0;
      end

      if (compressed_trailer_taken) begin
        length_taken_q <= code_bits_q;
      end
      if (trailer_pending_q && m_axis_tready_i) begin
        length_sent_q <= length_taken_q;
        view_sent_q   <= trailer_data_q[VIEW_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_sent) begin
      last_beat_q   <= out_data;
      before_last_q <= last_beat_q;
    end
  end

  if (CHECK_STREAM) begin : g_stream
    logic [BEAT_W-1:0]     beats_total;
    logic [BEAT_W-1:0]     beats_expected;
    logic [OUT_DATA_W-1:0] last_beat;
    logic [OUT_DATA_W-1:0] before_last;
    logic [BITS_W-1:0]     beats_base;  // stream bit at the start of the beat on the output
    logic [BITS_W-1:0]     last_base;
    logic [BITS_W+7:0]     beats_wide;

    assign beats_total = beats_q + BEAT_W'(data_sent);
    assign beats_expected = BEAT_W'((code_bits_q + BITS_W'(VIEW_FIELD_W + W - 1)) / BITS_W'(W));
    assign last_beat = data_sent ? out_data : last_beat_q;
    assign before_last = data_sent ? last_beat_q : before_last_q;
    assign beats_base = BITS_W'(beats_q) * BITS_W'(W);
    assign beats_wide = (BITS_W + 8)'(beats_q) * (BITS_W + 8)'(W);
    assign last_base = BITS_W'(beats_expected - 1'b1) * BITS_W'(W);

    always_comb begin
      if (checking) begin
        // the packer stays within its width
        assert (int'(u_compress.fill_q) < W + CODE_W);

        // the watched bit leaves at its place, and before the view's trailer
        if (watch_leaves) begin
          assert (out_data[watch_place_q % BITS_W'(W)] == watch_value_q);
        end
        if (compressed_trailer_taken) begin
          assert (!watched_q || watch_leaves);
          assert (!code_in);
        end

        // helpers: the bits entered are those sent, on the output and in the packer
        // A beat closed without the field holds more than W - 32 and at most W code bits.
        if (view_open_q && view_compressed_q && !u_compress.field_sent_q) begin
          if (u_compress.fill_q != '0 || !data_pending) begin
            assert (code_bits_q == beats_base + (data_pending ? BITS_W'(W) : '0)
                    + BITS_W'(u_compress.fill_q));
          end else begin
            assert (code_bits_q <= beats_base + BITS_W'(W) &&
                    code_bits_q + BITS_W'(VIEW_FIELD_W) > beats_base + BITS_W'(W));
            if (code_bits_q != beats_base + BITS_W'(W)) begin
              assert (u_compress.coder_empty && in_waiting_q && in_last_q);
            end
          end
          if (watched_q && watch_place_q >= beats_base + (data_pending ? BITS_W'(W) : '0)) begin
            assert (u_compress.pack_q[watch_place_q - beats_base
                                      - (data_pending ? BITS_W'(W) : '0)] == watch_value_q);
          end
        end
        if (watched_q && data_pending && watch_place_q / BITS_W'(W) == BITS_W'(beats_q)) begin
          assert (out_data[watch_place_q % BITS_W'(W)] == watch_value_q);
        end
        // helpers: bounds of the counts
        assert (!u_compress.s0_valid_q || int'(u_compress.s0_step_q) <= MATERIALS);
        assert (32'(code_bits_q) <= 32'(codes_q) * CODE_W
                - 32'(codes_q) / (MATERIALS + 1) * (CODE_W - FLAG_W));
        if (u_compress.s2_valid_q && 32'(codes_q) % (MATERIALS + 1) == MATERIALS) begin
          assert (int'(code_length) <= FLAG_W);
        end
        if (u_compress.s1_valid_q) begin
          assert (u_compress.s1_material_q ==
                  ((32'(codes_q) + 32'(u_compress.s2_valid_q)) % (MATERIALS + 1) != MATERIALS));
        end
        if (u_compress.s0_valid_q) begin
          assert ((32'(codes_q) + 32'(u_compress.s2_valid_q) + 32'(u_compress.s1_valid_q))
                  % (MATERIALS + 1) == 32'(u_compress.s0_step_q));
        end
        assert (32'(length_taken_q) <= CFG.PIXELS_MAX * PIXEL_BITS_MAX);
        assert (32'(length_sent_q) <= CFG.PIXELS_MAX * PIXEL_BITS_MAX);
        if (view_open_q && view_compressed_q) begin
          assert (32'(codes_q) + 32'(coder_codes) == 32'(view_pixels_q) * (MATERIALS + 1));
        end else begin
          assert (codes_q == '0 && coder_codes == '0);
          assert (u_compress.fill_q == '0 && !u_compress.field_sent_q);
        end
        assert (beats_wide <= (BITS_W + 8)'(code_bits_q) + (BITS_W + 8)'(VIEW_FIELD_W));

        // helpers: once the field is loaded the coder is empty and the trailer waits
        if (u_compress.field_sent_q) begin
          assert (view_open_q && view_compressed_q && in_waiting_q && in_last_q);
          assert (!u_compress.s0_valid_q && !u_compress.s1_valid_q && !u_compress.s2_valid_q);
          assert (u_compress.fill_q == '0 && !plain_pending_q && !trailer_pending_q);
          assert (code_bits_q + BITS_W'(VIEW_FIELD_W) <=
                  beats_base + (data_pending ? BITS_W'(W) : '0));
          assert (code_bits_q + BITS_W'(VIEW_FIELD_W + W) >
                  beats_base + (data_pending ? BITS_W'(W) : '0));
        end
        // helpers: a data beat on the output has zeros above its codes, and the field beat
        // leaves with the trailer's handshake
        if (view_open_q && view_compressed_q && data_pending) begin
          for (int unsigned b = 0; b < W; b++) begin
            if (beats_base + BITS_W'(b) >= code_bits_q &&
                (b < FIELD_LSB || !u_compress.field_sent_q)) begin
              assert (!out_data[b]);
            end
          end
        end
        if (u_compress.field_sent_q) begin
          assert (data_pending);
          assert (out_data[W-1-:VIEW_FIELD_W] == {HALF_W'(first_row_q), HALF_W'(view_pixels_q)});
          if (beats_q != '0) begin
            for (int unsigned b = 0; b < W; b++) begin
              if (beats_base - BITS_W'(W) + BITS_W'(b) >= code_bits_q) begin
                assert (!last_beat_q[b]);
              end
            end
          end
        end

        // helpers: the codes of the next view wait while a compressed trailer is on the output
        if (trailer_pending_q) begin
          assert (code_bits_q == '0 && beats_q == '0 && !watched_q && u_compress.fill_q == '0);
          assert (!u_compress.s1_valid_q && !u_compress.s2_valid_q && !u_compress.field_sent_q);
        end
        if (plain_pending_q && view_open_q && view_compressed_q) begin
          assert (plain_last_q && beats_q == '0);
        end
        if (watched_q) begin
          assert (watch_place_q < code_bits_q && watch_place_q >= beats_base);
        end
        if (!view_open_q || !view_compressed_q) begin
          assert (code_bits_q == '0 && beats_q == '0 && !watched_q);
        end

        // beat count, view field and the zero bits between the last code and the field
        if (compressed_trailer_taken) begin
          assert (beats_total == beats_expected);
          assert (last_beat[W-1-:VIEW_FIELD_W] ==
                  {HALF_W'(first_row_q), HALF_W'(view_pixels_q)});
          for (int unsigned b = 0; b < FIELD_LSB; b++) begin
            if (last_base + BITS_W'(b) >= code_bits_q) begin
              assert (!last_beat[b]);
            end
          end
          if (beats_expected > 1) begin
            for (int unsigned b = 0; b < W; b++) begin
              if (last_base - BITS_W'(W) + BITS_W'(b) >= code_bits_q) begin
                assert (!before_last[b]);
              end
            end
          end
        end

        // the length registers from the handshake of each compressed trailer
        assert (compress_view == view_sent_q && compress_length == VIEW_BITS_W'(length_sent_q));

        // helpers: B is counted from the view's first code until its trailer leaves
        if (trailer_pending_q) begin
          assert (u_compress.length_q == LENGTH_W'(length_taken_q));
        end else if (view_open_q && view_compressed_q) begin
          assert (u_compress.length_q == LENGTH_W'(code_bits_q));
        end else begin
          assert (u_compress.length_q == '0);
        end
      end
    end
  end

  // REFERENCE CODER
  // Each compressed pixel is predicted, mapped and coded from the input beats alone, with a sum A
  // per material, and each code is compared with it on its way from S1 to the packer.
  typedef struct packed {
    logic [MATERIALS-1:0][OUT_W-1:0] value;  // x of each material
    logic [MATERIALS-1:0][OUT_W-1:0] previous;  // x of the pixel before
    logic [MATERIALS-1:0][OUT_W-1:0] row_first;  // x of the first pixel of the row before
    logic [FLAG_W-2:0]               flags;
    logic                            row_start;
    logic                            view_first;
  } coded_pixel_t;

  function automatic logic [OUT_W-1:0] mapped(logic [OUT_W-1:0] x, logic [OUT_W-1:0] p);
    logic [OUT_W-1:0] e;
    e = x - p;
    return e[OUT_W-1] ? ~(e << 1) : e << 1;
  endfunction

  function automatic logic [OUT_W-1:0] residual(coded_pixel_t pixel, int unsigned m);
    if (pixel.view_first) begin
      return mapped(pixel.value[m], '0);
    end else if (pixel.row_start) begin
      return mapped(pixel.value[m], pixel.row_first[m]);
    end
    return mapped(pixel.value[m], pixel.previous[m]);
  endfunction

  function automatic logic [RICE_K_W-1:0] rice_parameter(logic [RICE_SUM_W-1:0] sum);
    logic [RICE_SUM_W-1:0] scaled;
    logic [RICE_K_W-1:0]   k;
    scaled = sum >> RICE_SUM_SHIFT;
    k = '0;
    for (int unsigned i = 0; i < RICE_SUM_W; i++) begin
      if (scaled[i]) begin
        k = (i > 15) ? RICE_K_W'(15) : RICE_K_W'(i);
      end
    end
    return k;
  endfunction

  logic [MATERIALS-1:0][OUT_W-1:0] previous_q;
  logic [MATERIALS-1:0][OUT_W-1:0] row_first_q;
  logic                            row_start_q;
  coded_pixel_t [QUEUE-1:0]        queue_q;
  logic [QUEUE_W:0]                queue_count_q;
  logic [QUEUE_W-1:0]              queue_head_q;
  logic [CURSOR_W-1:0]             cursor_q;  // next code of the head pixel
  logic [MATERIALS-1:0][RICE_SUM_W-1:0] sum_q;
  coded_pixel_t                    taken;
  coded_pixel_t                    head;
  logic                            coded_taken;
  logic                            head_done;
  logic [RICE_SUM_W-1:0]           head_sum;
  logic [OUT_W-1:0]                head_value;
  logic [CODE_W-1:0]               expected_code;
  logic [CODE_LENGTH_W-1:0]        expected_length;
  logic [OUT_W-1:0]                s1_value;

  assign coded_taken = pixel_taken && view_compressed;

  always_comb begin
    taken.value = in_data_i[FLAGS_LSB-1:0];
    taken.previous = previous_q;
    taken.row_first = row_first_q;
    taken.flags = in_data_i[FLAGS_LSB+:FLAG_W-1];
    taken.row_start = row_start_q;
    taken.view_first = !view_open_q;
  end

  always_comb begin
    head = queue_q[queue_head_q];
    head_sum = head.view_first ? RICE_SUM_START : sum_q[0];
    head_value = residual(head, 0);
    for (int unsigned m = 1; m < MATERIALS; m++) begin
      if (CURSOR_W'(m) == cursor_q) begin
        head_sum = head.view_first ? RICE_SUM_START : sum_q[m];
        head_value = residual(head, m);
      end
    end
    head_done = int'(cursor_q) == MATERIALS;
  end

  // Rice, escape or flags code of the value in S1, with the k that the RTL applies.
  always_comb begin
    logic [OUT_W-1:0] quotient;
    s1_value = u_compress.s1_value_q;
    quotient = s1_value >> u_compress.k;
    expected_code = '0;
    if (!u_compress.s1_material_q) begin
      if (s1_value[FLAG_W-2:0] == '0) begin
        expected_length = CODE_LENGTH_W'(1);
      end else begin
        expected_length = CODE_LENGTH_W'(FLAG_W);
        expected_code = CODE_W'({s1_value[FLAG_W-2:0], 1'b1});
      end
    end else if (quotient >= OUT_W'(RICE_LIMIT)) begin
      expected_length = CODE_LENGTH_W'(CODE_W);
      expected_code = {s1_value, {RICE_LIMIT{1'b1}}};
    end else begin
      expected_length = CODE_LENGTH_W'(quotient) + CODE_LENGTH_W'(u_compress.k) + 1'b1;
      expected_code = ((CODE_W'(1) << quotient) - 1'b1)
          | (CODE_W'(s1_value & ~({OUT_W{1'b1}} << u_compress.k)) << (quotient + 1'b1));
    end
  end

  // The code in S1 is the one after the code in S2, and never of the same material.
  logic [QUEUE_W-1:0]    s1_slot;
  logic [CURSOR_W-1:0]   s1_cursor;
  coded_pixel_t          s1_pixel;
  logic [RICE_SUM_W-1:0] s1_sum;

  always_comb begin
    s1_slot = queue_head_q;
    s1_cursor = cursor_q;
    if (u_compress.s2_valid_q) begin
      if (head_done) begin
        s1_slot = queue_head_q + 1'b1;
        s1_cursor = '0;
      end else begin
        s1_cursor = cursor_q + 1'b1;
      end
    end
    s1_pixel = queue_q[s1_slot];
    s1_sum = sum_q[0];
    for (int unsigned m = 1; m < MATERIALS; m++) begin
      if (CURSOR_W'(m) == s1_cursor) begin
        s1_sum = sum_q[m];
      end
    end
    if (s1_pixel.view_first) begin
      s1_sum = RICE_SUM_START;
    end
  end

  logic [CODE_W-1:0]        s2_expected_code_q;
  logic [CODE_LENGTH_W-1:0] s2_expected_length_q;

  always_ff @(posedge clk_i) begin
    if (u_compress.advance) begin
      s2_expected_code_q   <= expected_code;
      s2_expected_length_q <= expected_length;
    end
  end

  // Sums as the RTL holds them: with the update of a material code in S2 applied.
  coded_pixel_t                         s0_pixel;
  logic [BITS_W-1:0]                    passed;  // codes of the view past S1
  logic [MATERIALS-1:0]                 material_coded;
  logic [MATERIALS-1:0][CURSOR_W-1:0]   rotation_material;
  logic [MATERIALS-1:0][RICE_SUM_W-1:0] rtl_sum;

  always_comb begin
    int unsigned next_material;
    s0_pixel = queue_q[queue_head_q+queue_count_q[QUEUE_W-1:0]-1'b1];
    passed = codes_q + BITS_W'(u_compress.s2_valid_q);
    next_material = 32'(passed) % (MATERIALS + 1);
    if (next_material == MATERIALS) begin
      next_material = 0;
    end
    for (int unsigned i = 0; i < MATERIALS; i++) begin
      rotation_material[i] = CURSOR_W'((next_material + i) % MATERIALS);
      material_coded[i] = 32'(passed) / (MATERIALS + 1) != 0 ||
          32'(passed) % (MATERIALS + 1) > i;
      rtl_sum[i] = sum_q[i];
      if (u_compress.s2_valid_q && !head_done && cursor_q == CURSOR_W'(i)) begin
        rtl_sum[i] = head_sum + RICE_SUM_W'(head_value) - (head_sum >> RICE_SUM_SHIFT);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_start_q   <= 1'b1;
      queue_count_q <= '0;
      queue_head_q  <= '0;
      cursor_q      <= '0;
    end else begin
      if (trailer_taken) begin
        row_start_q <= 1'b1;
      end else if (pixel_taken) begin
        row_start_q <= in_row_end_i;
      end

      if (code_in) begin
        cursor_q <= head_done ? '0 : cursor_q + 1'b1;
        if (head_done) begin
          queue_head_q <= queue_head_q + 1'b1;
        end
      end
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(coded_taken)
          - (QUEUE_W + 1)'(code_in && head_done);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pixel_taken) begin
      for (int unsigned m = 0; m < MATERIALS; m++) begin
        previous_q[m] <= in_data_i[m*OUT_W+:OUT_W];
        if (!view_open_q || row_start_q) begin
          row_first_q[m] <= in_data_i[m*OUT_W+:OUT_W];
        end
      end
    end
    if (coded_taken) begin
      queue_q[queue_head_q+queue_count_q[QUEUE_W-1:0]] <= taken;
    end
    if (code_in && !head_done) begin
      for (int unsigned m = 0; m < MATERIALS; m++) begin
        if (CURSOR_W'(m) == cursor_q) begin
          sum_q[m] <= head_sum + RICE_SUM_W'(head_value) - (head_sum >> RICE_SUM_SHIFT);
        end
      end
    end
  end

  if (CHECK_RICE) begin : g_rice
    always_comb begin
      if (checking) begin
        // codes enter the packer in order, at most one pixel behind the one in S0
        if (code_in) begin
          assert (queue_count_q != '0);
        end
        assert (queue_count_q <= (QUEUE_W + 1)'(QUEUE - 1));

        // the value, A and k of each material code as it moves from S1 to S2
        if (u_compress.sum_rotate) begin
          assert (int'(s1_cursor) < MATERIALS);
          assert (s1_value == residual(s1_pixel, s1_cursor));
          assert (u_compress.sum == s1_sum && u_compress.k == rice_parameter(s1_sum));
        end

        // the flags code after the last material
        if (u_compress.s1_valid_q && !u_compress.s1_material_q && u_compress.advance) begin
          assert (int'(s1_cursor) == MATERIALS);
          assert (s1_value == OUT_W'(s1_pixel.flags));
        end

        // each code is the Rice or flags code of its value, and enters the packer unchanged
        if (u_compress.s1_valid_q && u_compress.advance) begin
          assert (u_compress.code == expected_code && u_compress.code_length == expected_length);
        end
        if (u_compress.s2_valid_q) begin
          assert (code == s2_expected_code_q && code_length == s2_expected_length_q);
        end

        // helpers: the queue holds the pixels of the codes in S0, S1 and S2
        if (view_open_q && view_compressed_q) begin
          assert (32'(queue_count_q) * (MATERIALS + 1) - 32'(cursor_q) == 32'(coder_codes));
          assert (32'(cursor_q) == 32'(codes_q) % (MATERIALS + 1));
          for (int unsigned j = 0; j < QUEUE; j++) begin
            if (j < int'(queue_count_q)) begin
              assert (queue_q[queue_head_q+QUEUE_W'(j)].view_first ==
                      (j == 0 && 32'(codes_q) < MATERIALS + 1));
            end
          end
        end else begin
          assert (queue_count_q == '0 && cursor_q == '0);
        end

        // helpers: the pixel in S0 is the last one queued, with the predictors of its next code
        if (u_compress.s0_valid_q) begin
          assert (u_compress.s0_flags_q == s0_pixel.flags);
          assert (u_compress.s0_row_start_q == s0_pixel.row_start);
          assert (u_compress.s0_view_first_q == s0_pixel.view_first);
          assert (previous_q == s0_pixel.value);
          assert (row_first_q == (s0_pixel.row_start ? s0_pixel.value : s0_pixel.row_first));
          assert (s0_pixel.row_start || !s0_pixel.view_first);
          for (int unsigned i = 0; i < MATERIALS; i++) begin
            if (i + int'(u_compress.s0_step_q) < MATERIALS) begin
              assert (u_compress.s0_material_q[i] ==
                      s0_pixel.value[i+int'(u_compress.s0_step_q)]);
              if (!s0_pixel.view_first) begin
                assert (u_compress.previous_q[i] ==
                        s0_pixel.previous[i+int'(u_compress.s0_step_q)]);
                assert (u_compress.row_first_q[i] ==
                        s0_pixel.row_first[i+int'(u_compress.s0_step_q)]);
              end
            end else begin
              assert (u_compress.previous_q[i] ==
                      s0_pixel.value[i+int'(u_compress.s0_step_q)-MATERIALS]);
              assert (u_compress.row_first_q[i] == (s0_pixel.row_start ?
                      s0_pixel.value[i+int'(u_compress.s0_step_q)-MATERIALS] :
                      s0_pixel.row_first[i+int'(u_compress.s0_step_q)-MATERIALS]));
            end
          end
        end else if (view_open_q && view_compressed_q) begin
          assert (u_compress.previous_q == previous_q);
          assert (u_compress.row_first_q == row_first_q);
        end
        assert (row_start_q == u_compress.row_start_q && (view_open_q || row_start_q));

        // helpers: S1 and the sums, which rotate so that index 0 is the next material into S2
        if (u_compress.s1_valid_q) begin
          assert (u_compress.s1_view_first_q == s1_pixel.view_first);
          if (u_compress.s1_material_q) begin
            assert (s1_value == residual(s1_pixel, s1_cursor));
            assert (u_compress.rice_k_q == rice_parameter(u_compress.sum_q[0]));
          end else begin
            assert (s1_value == OUT_W'(s1_pixel.flags));
          end
        end
        for (int unsigned i = 0; i < MATERIALS; i++) begin
          if (view_open_q && view_compressed_q && material_coded[rotation_material[i]]) begin
            assert (u_compress.sum_q[i] == rtl_sum[rotation_material[i]]);
          end
        end

        // helpers: the RTL's own model of A, kept by material
        assert (32'(u_compress.model_material_q) == 32'(rotation_material[0]));
        for (int unsigned m = 0; m < MATERIALS; m++) begin
          if (view_open_q && view_compressed_q && material_coded[m]) begin
            assert (u_compress.model_sum_q[m] == rtl_sum[m]);
          end
        end
      end
    end
  end

  // PROGRESS
  // Waits are counted in cycles with the output ready. With READY_ALWAYS the output is ready in
  // every cycle.
  logic [CURSOR_W+1:0] in_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wait_q <= '0;
    end else if (!in_valid_i || in_ready) begin
      in_wait_q <= '0;
    end else if (m_axis_tready_i && in_wait_q != '1) begin
      in_wait_q <= in_wait_q + 1'b1;
    end
  end

  if (CHECK_PROGRESS) begin : g_progress
    always_comb begin
      if (checking) begin
        // a code in S2 enters the packer in every cycle with the output ready
        assert (!(u_compress.s2_valid_q && m_axis_tready_i && !code_in));
        if (READY_ALWAYS) begin
          assume (m_axis_tready_i);
          if (in_valid_i && !in_last_i) begin
            assert (int'(in_wait_q) <= MATERIALS);
          end
        end else begin
          if (in_valid_i && !in_last_i) begin
            assert (int'(in_wait_q) <= MATERIALS + 1);
          end
        end
      end
    end
  end

  // REACHED CASES
  if (READY_ALWAYS) begin : g_reached_ready
    always_comb begin
      if (checking) begin
        cover (pixel_taken && int'(in_wait_q) == MATERIALS);
      end
    end
  end else begin : g_reached
    always_comb begin
      if (checking) begin
        cover (compressed_trailer_taken && view_pixels_q > 1 && code_bits_q % BITS_W'(W) != '0 &&
               code_bits_q % BITS_W'(W) <= BITS_W'(FIELD_LSB));
        cover (compressed_trailer_taken && code_bits_q % BITS_W'(W) > BITS_W'(FIELD_LSB));
        cover (compressed_trailer_taken && code_bits_q % BITS_W'(W) == '0);
        cover (compressed_trailer_taken && view_pixels_q > 1 && first_row_q == 1);
        cover (trailer_taken && !view_compressed && plain_pending_q);
        cover (plain_taken && !view_open_q && trailer_pending_q);
        cover (coded_taken && !view_open_q && trailer_pending_q);
        cover (code_in && code_length == CODE_LENGTH_W'(CODE_W) && !head.view_first);
        cover (watch_leaves && watch_place_q >= BITS_W'(W));
        cover (pixel_taken && int'(in_wait_q) == MATERIALS + 1);
        cover (u_compress.s2_valid_q && !code_in);
      end
    end
  end

endmodule
