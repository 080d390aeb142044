// Rice coder of compressed views between the output packer and the output stream.
module pmd_compress
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT,
    localparam int unsigned OUT_DATA_W = out_data_width(CFG),
    localparam int unsigned PIX_W = pixel_width(CFG)
) (
    input logic clk_i,
    // The reset also holds in_ready_o low and disables the assertions.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // plain beats from the packer
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [OUT_DATA_W-1:0] in_data_i,
    input  logic                  in_last_i,
    input  logic                  in_row_end_i,
    input  logic                  in_epoch_i,

    input logic [1:0] compress_i,  // MODES.COMPRESS of each epoch

    // output stream
    output logic [OUT_DATA_W-1:0] m_axis_tdata_o,
    output logic                  m_axis_tlast_o,
    output logic                  m_axis_tvalid_o,
    input  logic                  m_axis_tready_i,

    output logic [PIX_W:0] pixels_sent_o,  // combinational from the input handshake

    // registered at the m_axis handshake of a compressed view's trailer
    output logic [     VIEW_W-1:0] compress_view_o,
    output logic [VIEW_BITS_W-1:0] compress_length_o
);

  // SIZES
  localparam int unsigned MATERIALS = CFG.MATERIALS;
  localparam int unsigned PACK_W = OUT_DATA_W + CODE_W;
  localparam int unsigned FILL_W = $clog2(PACK_W);
  localparam int unsigned PLACE_W = $clog2(OUT_DATA_W);  // bit of the packer where a code starts
  localparam int unsigned STEP_W = $clog2(MATERIALS + 1);  // code of a pixel, materials then flags
  localparam int unsigned FLAG_BITS = FLAG_W - 1;  // flag bit 7 is always zero
  localparam int unsigned FLAGS_LSB = MATERIALS << $clog2(OUT_W);
  localparam int unsigned PIXEL_BITS_MAX = int'(times(CODE_W, MATERIALS)) + FLAG_W;
  localparam int unsigned LENGTH_W = $clog2(times(CFG.PIXELS_MAX, PIXEL_BITS_MAX) + 1);
  localparam int unsigned COUNT_FIELD_W = VIEW_FIELD_W >> 1;
  localparam int unsigned FIELD_LSB = OUT_DATA_W - VIEW_FIELD_W;
  localparam int unsigned RECEIVED_W = 16;
  localparam int unsigned COMPRESSED_BIT = VIEW_W + RECEIVED_W + SUM_COMPRESSED;
  localparam int unsigned NEXT_SUM = (MATERIALS > 1) ? 1 : 0;

  localparam logic [STEP_W-1:0] FLAGS_STEP = STEP_W'(MATERIALS);
  localparam logic [FILL_W-1:0] BEAT_FILL = FILL_W'(OUT_DATA_W);
  localparam logic [FILL_W-1:0] FIELD_FILL_MAX = FILL_W'(FIELD_LSB);
  localparam logic [CODE_LENGTH_W-1:0] ESCAPE_LENGTH = CODE_LENGTH_W'(CODE_W);
  localparam logic [CODE_LENGTH_W-1:0] FLAGS_LENGTH = CODE_LENGTH_W'(FLAG_W);

  if (OUT_DATA_W < VIEW_FIELD_W + CODE_W || PIX_W + 1 > COUNT_FIELD_W) begin : g_field_width
    $fatal(1, "view field does not fit the output beat");
  end

  // Position of the leading one of A >> 4, 0 when none, limited to the widest k.
  function automatic logic [RICE_K_W-1:0] rice_k(logic [RICE_SUM_W-1:0] sum);
    logic [RICE_SUM_W-1:0] scaled;
    logic [  RICE_K_W-1:0] k;
    scaled = sum >> RICE_SUM_SHIFT;
    k = '0;
    for (int unsigned i = 1; i < RICE_SUM_W; i++) begin
      if (scaled[i]) begin
        k = (i < (1 << RICE_K_W)) ? RICE_K_W'(i) : '1;
      end
    end
    return k;
  endfunction

  localparam logic [RICE_K_W-1:0] RICE_K_START = rice_k(RICE_SUM_START);

  // VIEW MODE
  logic beat_compressed;  // mode of the beat offered at the input
  logic view_start_q;  // the next beat is the first of a view
  logic view_compressed_q;
  logic take;
  logic take_pixel;
  logic take_trailer;
  logic take_plain;
  logic take_compressed_trailer;

  // A trailer that starts a view is sent plain, because in_epoch_i is valid only on pixel beats.
  assign beat_compressed = view_start_q ? compress_i[in_epoch_i] && !in_last_i : view_compressed_q;
  assign take = in_valid_i && in_ready_o;
  assign take_pixel = take && !in_last_i;
  assign take_trailer = take && in_last_i;
  assign take_plain = take && !beat_compressed;
  assign take_compressed_trailer = take_trailer && beat_compressed;

  // OUTPUT HANDSHAKE
  logic                  out_valid_q;
  logic                  out_last_q;
  logic [OUT_DATA_W-1:0] out_data_q;
  logic                  out_free;
  logic                  trailer_sent;
  logic                  length_held;  // a compressed trailer waits on the output

  assign out_free = !out_valid_q || m_axis_tready_i;
  assign length_held = out_valid_q && out_last_q && out_data_q[COMPRESSED_BIT];
  assign trailer_sent = length_held && m_axis_tready_i;

  // CODER CONTROL
  logic [PACK_W-1:0] pack_q;
  logic [FILL_W-1:0] fill_q;
  logic              full_beat;
  logic              send_beat;
  logic              advance;  // the coder moves one step
  logic              code_in;
  logic              coder_empty;
  logic              close_view;  // last code beat or field beat
  logic              field_fits;
  logic              field_sent_q;
  logic              s0_valid_q;
  logic              s1_valid_q;
  logic              s2_valid_q;
  logic [STEP_W-1:0] s0_step_q;
  logic              s0_ready;

  assign full_beat = fill_q >= BEAT_FILL;
  assign send_beat = full_beat && out_free;

  // Codes of the next view are held out of the packer while the compressed trailer before it
  // waits on the output, so that one register holds B for COMPRESS_LENGTH. The coder is empty when
  // that trailer is loaded, so the hold costs cycles only under output backpressure.
  assign advance = (!full_beat || out_free) && !length_held;
  assign code_in = s2_valid_q && advance;

  assign coder_empty = !s0_valid_q && !s1_valid_q && !s2_valid_q;
  assign close_view = in_valid_i && in_last_i && beat_compressed && !field_sent_q && coder_empty
      && !full_beat && out_free;
  assign field_fits = fill_q <= FIELD_FILL_MAX;

  assign s0_ready = !s0_valid_q || (advance && s0_step_q == FLAGS_STEP);

  always_comb begin
    if (!beat_compressed) begin
      in_ready_o = out_free;
    end else if (in_last_i) begin
      in_ready_o = field_sent_q && out_free;
    end else begin
      in_ready_o = s0_ready;
    end
    in_ready_o = in_ready_o && rst_ni;
  end

  // VIEW COUNTS
  logic [PIX_W:0] pixel_count_q;
  logic [PIX_W:0] first_row_q;
  logic           first_row_done_q;
  logic           row_start_q;  // the next pixel starts a row

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_start_q      <= 1'b1;
      view_compressed_q <= 1'b0;
      row_start_q       <= 1'b1;
      first_row_done_q  <= 1'b0;
      pixel_count_q     <= '0;
      first_row_q       <= '0;
    end else begin
      if (take) begin
        view_start_q      <= in_last_i;
        view_compressed_q <= beat_compressed;
      end

      if (take_trailer) begin
        row_start_q      <= 1'b1;
        first_row_done_q <= 1'b0;
        pixel_count_q    <= '0;
        first_row_q      <= '0;
      end else if (take_pixel) begin
        row_start_q   <= in_row_end_i;
        pixel_count_q <= pixel_count_q + 1'b1;
        if (!first_row_done_q) begin
          first_row_q      <= first_row_q + 1'b1;
          first_row_done_q <= in_row_end_i;
        end
      end
    end
  end

  always_comb begin
    pixels_sent_o = '0;
    if (take_pixel && !beat_compressed) begin
      pixels_sent_o = (PIX_W + 1)'(1);
    end else if (take_compressed_trailer) begin
      pixels_sent_o = pixel_count_q;
    end
  end

  // S0 PIXEL REGISTER
  logic [MATERIALS-1:0][OUT_W-1:0] s0_material_q;
  logic [FLAG_BITS-1:0]            s0_flags_q;
  logic                            s0_row_start_q;
  logic                            s0_view_first_q;
  logic                            s0_take;
  logic                            s0_material_step;

  assign s0_take = take_pixel && beat_compressed;
  assign s0_material_step = s0_step_q != FLAGS_STEP;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s0_step_q  <= '0;
    end else if (s0_take) begin
      s0_valid_q <= 1'b1;
      s0_step_q  <= '0;
    end else if (s0_valid_q && advance) begin
      s0_valid_q <= s0_material_step;
      s0_step_q  <= s0_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_take) begin
      s0_material_q   <= in_data_i[FLAGS_LSB-1:0];
      s0_flags_q      <= in_data_i[FLAGS_LSB+:FLAG_BITS];
      s0_row_start_q  <= row_start_q;
      s0_view_first_q <= view_start_q;
    end else if (s0_valid_q && s0_material_step && advance) begin
      for (int unsigned m = 0; m + 1 < MATERIALS; m++) begin
        s0_material_q[m] <= s0_material_q[m+1];
      end
    end
  end

  // S1 PREDICT AND MAP
  // The previous pixel and the first pixel of the row rotate by one material a code, so that the
  // material being coded is always at index 0.
  logic [MATERIALS-1:0][OUT_W-1:0] previous_q;
  logic [MATERIALS-1:0][OUT_W-1:0] row_first_q;
  logic [    OUT_W-1:0]            prediction;
  logic [    OUT_W-1:0]            residual;
  logic [    OUT_W-1:0]            mapped;
  logic                            s0_material_code;
  logic                            s1_material_q;  // a material code, else the flags code
  logic [    OUT_W-1:0]            s1_value_q;  // u, or the flags
  logic                            s1_view_first_q;

  assign s0_material_code = s0_valid_q && s0_material_step && advance;

  always_comb begin
    if (s0_view_first_q) begin
      prediction = '0;
    end else if (s0_row_start_q) begin
      prediction = row_first_q[0];
    end else begin
      prediction = previous_q[0];
    end
    residual = s0_material_q[0] - prediction;
    mapped   = {residual[OUT_W-2:0], 1'b0} ^ {OUT_W{residual[OUT_W-1]}};
  end

  always_ff @(posedge clk_i) begin
    if (s0_material_code) begin
      for (int unsigned m = 0; m + 1 < MATERIALS; m++) begin
        previous_q[m]  <= previous_q[m+1];
        row_first_q[m] <= row_first_q[m+1];
      end
      previous_q[MATERIALS-1]  <= s0_material_q[0];
      row_first_q[MATERIALS-1] <= s0_row_start_q ? s0_material_q[0] : row_first_q[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s1_material_q   <= s0_material_step;
      s1_value_q      <= s0_material_step ? mapped : OUT_W'(s0_flags_q);
      s1_view_first_q <= s0_view_first_q;
    end
  end

  // S2 RICE CODE
  localparam int unsigned QUOTIENT_W = $clog2(RICE_LIMIT);

  logic [    MATERIALS-1:0][RICE_SUM_W-1:0] sum_q;  // A, rotating like the predictors
  logic [     RICE_K_W-1:0]                 rice_k_q;  // k of the material at sum_q[0]
  logic [   RICE_SUM_W-1:0]                 sum;
  logic [   RICE_SUM_W-1:0]                 sum_next;
  logic [     RICE_K_W-1:0]                 k;
  logic [        OUT_W-1:0]                 quotient;
  logic [        OUT_W-1:0]                 remainder;
  logic                                     escape;
  logic                                     sum_rotate;
  logic [       CODE_W-1:0]                 code;
  logic [CODE_LENGTH_W-1:0]                 code_length;
  logic [       CODE_W-1:0]                 s2_code_q;
  logic [CODE_LENGTH_W-1:0]                 s2_length_q;

  assign sum = s1_view_first_q ? RICE_SUM_START : sum_q[0];
  assign k = s1_view_first_q ? RICE_K_START : rice_k_q;
  assign sum_next = sum + RICE_SUM_W'(s1_value_q) - (sum >> RICE_SUM_SHIFT);
  assign sum_rotate = s1_valid_q && s1_material_q && advance;

  always_comb begin
    quotient  = s1_value_q >> k;
    remainder = s1_value_q & ~({OUT_W{1'b1}} << k);
    escape    = quotient >= OUT_W'(RICE_LIMIT);
    if (!s1_material_q) begin
      if (s1_value_q[FLAG_BITS-1:0] == '0) begin
        code        = '0;
        code_length = CODE_LENGTH_W'(1);
      end else begin
        code        = CODE_W'({s1_value_q[FLAG_BITS-1:0], 1'b1});
        code_length = FLAGS_LENGTH;
      end
    end else if (escape) begin
      code        = {s1_value_q, {RICE_LIMIT{1'b1}}};
      code_length = ESCAPE_LENGTH;
    end else begin
      // q ones, a zero and the remainder, built by shifting the longest unary prefix down
      code = CODE_W'({remainder, 1'b0, {(RICE_LIMIT - 1) {1'b1}}} >>
                     (QUOTIENT_W'(RICE_LIMIT - 1) - quotient[QUOTIENT_W-1:0]));
      code_length = CODE_LENGTH_W'(quotient[QUOTIENT_W-1:0]) + CODE_LENGTH_W'(k) + 1'b1;
    end
  end

  // With MATERIALS 1 the sum written by a code is read back two cycles later at the earliest,
  // after the flags code, so k is loaded from sum_q[0] every cycle and is right by then. With
  // more materials the sum that rotates into index 0 is already final.
  always_ff @(posedge clk_i) begin
    if (sum_rotate) begin
      for (int unsigned m = 0; m + 1 < MATERIALS; m++) begin
        sum_q[m] <= sum_q[m+1];
      end
      sum_q[MATERIALS-1] <= sum_next;
    end
    rice_k_q <= rice_k(sum_rotate ? sum_q[NEXT_SUM] : sum_q[0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      s2_code_q   <= code;
      s2_length_q <= code_length;
    end
  end

  // S3 PACKER
  logic [  PLACE_W-1:0] place;
  logic [   FILL_W-1:0] fill_left;
  logic [   PACK_W-1:0] pack_left;
  logic [ LENGTH_W-1:0] length_q;  // B of the view
  logic [VIEW_FIELD_W-1:0] field;

  assign fill_left = send_beat ? fill_q - BEAT_FILL : fill_q;
  assign pack_left = send_beat ? pack_q >> OUT_DATA_W : pack_q;
  assign place = PLACE_W'(fill_left);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_q       <= '0;
      fill_q       <= '0;
      field_sent_q <= 1'b0;
    end else begin
      if (close_view) begin
        pack_q <= '0;
        fill_q <= '0;
      end else if (code_in) begin
        pack_q <= pack_left | (PACK_W'(s2_code_q) << place);
        fill_q <= fill_left + FILL_W'(s2_length_q);
      end else begin
        pack_q <= pack_left;
        fill_q <= fill_left;
      end

      if (close_view && field_fits) begin
        field_sent_q <= 1'b1;
      end else if (take_compressed_trailer) begin
        field_sent_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= '0;
    end else if (trailer_sent) begin
      length_q <= '0;
    end else if (code_in) begin
      length_q <= length_q + LENGTH_W'(s2_length_q);
    end
  end

  assign field = {COUNT_FIELD_W'(first_row_q), COUNT_FIELD_W'(pixel_count_q)};

  // OUTPUT REGISTER
  logic                  load_input;
  logic                  load_packer;
  logic [OUT_DATA_W-1:0] packer_beat;

  assign load_input = take_plain || take_compressed_trailer;
  assign load_packer = send_beat || close_view;
  assign packer_beat = pack_q[OUT_DATA_W-1:0]
      | ((close_view && field_fits) ? {field, FIELD_LSB'(0)} : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else if (load_input || load_packer) begin
      out_valid_q <= 1'b1;
      out_last_q  <= load_input && in_last_i;
    end else if (m_axis_tready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_input) begin
      out_data_q <= in_data_i | (OUT_DATA_W'(take_compressed_trailer) << COMPRESSED_BIT);
    end else if (load_packer) begin
      out_data_q <= packer_beat;
    end
  end

  // LENGTH REGISTERS
  logic [  VIEW_W-1:0] compress_view_q;
  logic [LENGTH_W-1:0] compress_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compress_view_q   <= '0;
      compress_length_q <= '0;
    end else if (trailer_sent) begin
      compress_view_q   <= out_data_q[VIEW_W-1:0];
      compress_length_q <= length_q;
    end
  end

  // OUTPUTS
  assign m_axis_tdata_o    = out_data_q;
  assign m_axis_tlast_o    = out_last_q;
  assign m_axis_tvalid_o   = out_valid_q;
  assign compress_view_o   = compress_view_q;
  assign compress_length_o = VIEW_BITS_W'(compress_length_q);

  // ASSERTIONS
  // Each property is one expression without implication or $stable, so that the formal flow can
  // take it as written. Earlier values are kept in flops of their own.
`ifndef SYNTHESIS
  localparam int unsigned MATERIAL_W = clog2_min1(MATERIALS);

  logic                  axis_held_q;  // the beat on m_axis was offered and not taken
  logic [OUT_DATA_W-1:0] axis_data_q;
  logic                  axis_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axis_held_q <= 1'b0;
    end else begin
      axis_held_q <= m_axis_tvalid_o && !m_axis_tready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    axis_data_q <= m_axis_tdata_o;
    axis_last_q <= m_axis_tlast_o;
  end

  a_axis_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !axis_held_q || (m_axis_tvalid_o && m_axis_tdata_o == axis_data_q
      && m_axis_tlast_o == axis_last_q));

  a_quiet_in_reset :
  assert property (@(posedge clk_i) rst_ni || (!m_axis_tvalid_o && !in_ready_o));

  // PACKER AND CODES
  a_fill_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(fill_q) <= PACK_W - 1);

  a_packer_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pack_q >> fill_q) == '0);

  a_code_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !s2_valid_q || (s2_length_q != '0 && int'(s2_length_q) <= CODE_W));

  a_code_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !s2_valid_q || (s2_code_q >> s2_length_q) == '0);

  // VIEWS
  a_trailer_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !take_compressed_trailer || (field_sent_q && coder_empty && fill_q == '0));

  a_plain_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !take_plain || (coder_empty && fill_q == '0 && !field_sent_q));

  a_one_output_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(load_input && load_packer));

  a_pixel_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(pixel_count_q) <= CFG.PIXELS_MAX && first_row_q <= pixel_count_q);

  // INPUT BEATS
  a_trailer_summary_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(in_valid_i && in_last_i && in_data_i[COMPRESSED_BIT]));

  a_flag_seven_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(in_valid_i && !in_last_i && beat_compressed && in_data_i[FLAGS_LSB+FLAG_W-1]));

  logic                  input_due_q;  // an input beat was loaded into the output register
  logic [OUT_DATA_W-1:0] input_data_q;
  logic                  input_last_q;
  logic                  input_compressed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      input_due_q <= 1'b0;
    end else begin
      input_due_q <= load_input;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_input) begin
      input_data_q       <= in_data_i;
      input_last_q       <= in_last_i;
      input_compressed_q <= take_compressed_trailer;
    end
  end

  a_plain_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(input_due_q && !input_compressed_q) || (m_axis_tvalid_o && m_axis_tdata_o == input_data_q
      && m_axis_tlast_o == input_last_q));

  a_compressed_trailer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(input_due_q && input_compressed_q) || (m_axis_tvalid_o && m_axis_tlast_o
      && m_axis_tdata_o == (input_data_q | (OUT_DATA_W'(1) << COMPRESSED_BIT))));

  // RICE PARAMETER
  // A of each material kept by index, to check the rotating sums and the k of every code.
  logic [ MATERIALS-1:0][RICE_SUM_W-1:0] model_sum_q;
  logic [MATERIAL_W-1:0]                 model_material_q;
  logic [RICE_SUM_W-1:0]                 model_sum;
  logic [RICE_SUM_W-1:0]                 model_scaled;

  assign model_sum = s1_view_first_q ? RICE_SUM_START : model_sum_q[model_material_q];
  assign model_scaled = model_sum >> RICE_SUM_SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_material_q <= '0;
    end else if (sum_rotate) begin
      model_material_q <= (int'(model_material_q) == MATERIALS - 1) ? '0 : model_material_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_rotate) begin
      model_sum_q[model_material_q] <= model_sum + RICE_SUM_W'(s1_value_q)
          - (model_sum >> RICE_SUM_SHIFT);
    end
  end

  a_rice_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sum_rotate || sum == model_sum);

  a_rice_k :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !sum_rotate || (model_scaled == '0 ? k == '0 : (model_scaled >> k) == RICE_SUM_W'(1)));

  // PROGRESS AND INPUT RULES
  logic [      STEP_W:0] pixel_wait_q;  // cycles with the output ready that the offered beat waited
  logic                  in_held_q;  // the beat at the input was offered and not taken
  logic [OUT_DATA_W-1:0] in_held_data_q;
  logic                  in_held_last_q;
  logic                  in_held_row_end_q;
  logic                  in_held_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pixel_wait_q <= '0;
      in_held_q    <= 1'b0;
    end else begin
      in_held_q <= in_valid_i && !in_ready_o;
      if (!in_valid_i || in_ready_o) begin
        pixel_wait_q <= '0;
      end else if (m_axis_tready_i && int'(pixel_wait_q) <= MATERIALS + 1) begin
        pixel_wait_q <= pixel_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    in_held_data_q    <= in_data_i;
    in_held_last_q    <= in_last_i;
    in_held_row_end_q <= in_row_end_i;
    in_held_epoch_q   <= in_epoch_i;
  end

  a_data_in_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_packer || (!view_start_q && view_compressed_q));

  a_code_enters :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(s2_valid_q && m_axis_tready_i && !code_in));

  a_pixel_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !in_valid_i || in_last_i || int'(pixel_wait_q) <= MATERIALS + 1);

  a_input_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !in_held_q || (in_valid_i && in_data_i == in_held_data_q && in_last_i == in_held_last_q
      && (in_last_i || (in_row_end_i == in_held_row_end_q && in_epoch_i == in_held_epoch_q))));

  a_view_has_pixel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(in_valid_i && in_last_i && view_start_q));
`endif

endmodule
