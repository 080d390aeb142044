// The including module has the ports of pmd_compress_formal and declares CFG before it includes
// this file.

  // SIZES
  localparam int unsigned MATERIALS = CFG.MATERIALS;
  localparam int unsigned OUT_DATA_W = out_data_width(CFG);
  localparam int unsigned PIX_W = pixel_width(CFG);
  localparam int unsigned FLAGS_LSB = MATERIALS * OUT_W;
  localparam int unsigned FLAG_SEVEN = FLAGS_LSB + FLAG_W - 1;
  localparam int unsigned COMPRESSED_BIT = VIEW_W + 16 + SUM_COMPRESSED;

  // RESET
  // The solver takes this initial value as the first state, to hold reset in step 0 only.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // DESIGN UNDER PROOF
  logic                  in_ready;
  logic [OUT_DATA_W-1:0] out_data;
  logic                  out_last;
  logic                  out_valid;
  logic [     PIX_W:0]   pixels_sent;
  logic [    VIEW_W-1:0] compress_view;
  logic [VIEW_BITS_W-1:0] compress_length;

  pmd_compress #(
      .CFG(CFG)
  ) u_compress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (in_valid_i),
      .in_ready_o       (in_ready),
      .in_data_i        (in_data_i),
      .in_last_i        (in_last_i),
      .in_row_end_i     (in_row_end_i),
      .in_epoch_i       (in_epoch_i),
      .compress_i       (compress_i),
      .m_axis_tdata_o   (out_data),
      .m_axis_tlast_o   (out_last),
      .m_axis_tvalid_o  (out_valid),
      .m_axis_tready_i  (m_axis_tready_i),
      .pixels_sent_o    (pixels_sent),
      .compress_view_o  (compress_view),
      .compress_length_o(compress_length)
  );

  // HANDSHAKES
  logic in_taken;
  logic out_taken;

  assign in_taken  = in_valid_i && in_ready;
  assign out_taken = out_valid && m_axis_tready_i;

  // INPUT VIEWS
  // A view opens with the handshake of its first beat, which latches the mode of its epoch, and
  // closes with the handshake of its trailer.
  logic             view_open_q;
  logic             view_compressed_q;
  logic [  PIX_W:0] view_pixels_q;
  logic [  PIX_W:0] first_row_q;
  logic             first_row_done_q;
  logic             view_compressed;
  logic             pixel_taken;
  logic             trailer_taken;

  assign view_compressed = view_open_q ? view_compressed_q : compress_i[in_epoch_i];
  assign pixel_taken = in_taken && !in_last_i;
  assign trailer_taken = in_taken && in_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_open_q       <= 1'b0;
      view_compressed_q <= 1'b0;
      view_pixels_q     <= '0;
      first_row_q       <= '0;
      first_row_done_q  <= 1'b0;
    end else if (trailer_taken) begin
      view_open_q      <= 1'b0;
      view_pixels_q    <= '0;
      first_row_q      <= '0;
      first_row_done_q <= 1'b0;
    end else if (pixel_taken) begin
      view_open_q       <= 1'b1;
      view_compressed_q <= view_compressed;
      view_pixels_q     <= view_pixels_q + 1'b1;
      if (!first_row_done_q) begin
        first_row_q      <= first_row_q + 1'b1;
        first_row_done_q <= in_row_end_i;
      end
    end
  end

  // INPUT RULES
  logic                  in_waiting_q;
  logic [OUT_DATA_W-1:0] in_data_q;
  logic                  in_last_q;
  logic                  in_row_end_q;
  logic                  in_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_waiting_q <= 1'b0;
    end else begin
      in_waiting_q <= in_valid_i && !in_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    in_data_q    <= in_data_i;
    in_last_q    <= in_last_i;
    in_row_end_q <= in_row_end_i;
    in_epoch_q   <= in_epoch_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      if (in_waiting_q) begin
        assume (in_valid_i && in_data_i == in_data_q && in_last_i == in_last_q);
      end

      // row end and epoch are valid on pixel beats only
      if (in_waiting_q && !in_last_q) begin
        assume (in_row_end_i == in_row_end_q && in_epoch_i == in_epoch_q);
      end
      if (in_valid_i && !view_open_q) begin
        assume (!in_last_i);
      end
      if (in_valid_i && int'(view_pixels_q) == CFG.PIXELS_MAX) begin
        assume (in_last_i);
      end
      if (in_valid_i && !in_last_i) begin
        assume (!in_data_i[FLAG_SEVEN]);
      end
      if (in_valid_i && in_last_i) begin
        assume (!in_data_i[COMPRESSED_BIT]);
      end
    end
  end
