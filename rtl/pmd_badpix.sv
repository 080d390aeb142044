// Bad-pixel replacement from the nearest good neighbours in the same row.
module pmd_badpix
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG          = PMD_CFG_DEFAULT,
    parameter type      line_pixel_t = logic
) (
    input logic clk_i,
    // The reset also disables the assertions.
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic        in_valid_i,
    output logic        in_ready_o,
    input  line_pixel_t in_data_i,

    output logic        out_valid_o,
    input  logic        out_ready_i,
    output line_pixel_t out_data_o
);

  // SIZES
  localparam int unsigned BINS = CFG.BINS;
  localparam int unsigned PIX_W = pixel_width(CFG);

  typedef logic [BINS-1:0][X_W-1:0] bins_t;

  logic        handshake;

  // LOOKAHEAD
  logic        look_valid_q;
  line_pixel_t look_q;
  logic        look_bad;
  logic        look_move;

  assign handshake = in_valid_i && in_ready_o;
  assign look_bad  = look_q.tag.bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
    end else if (in_ready_o) begin
      look_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (handshake) begin
      look_q <= in_data_i;
    end
  end

  // CENTER
  logic        center_valid_q;
  line_pixel_t center_q;
  logic        center_bad;
  logic        center_padded;
  logic        center_replace;
  logic        center_release;
  logic        center_move;
  logic        out_free;

  assign center_bad = center_q.tag.bad;
  assign center_padded = center_q.tag.flags[FLAG_PADDED];
  assign center_replace = center_bad && !center_padded;

  // A bad pixel inside a row waits for its right neighbour.
  assign center_release = center_valid_q && (!center_replace || center_q.tag.row_end || look_valid_q);
  assign out_free = !out_valid_o || out_ready_i;
  assign center_move = center_release && out_free;
  assign look_move = look_valid_q && (!center_valid_q || center_move);
  assign in_ready_o = !look_valid_q || look_move;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      center_valid_q <= 1'b0;
    end else if (!center_valid_q || center_move) begin
      center_valid_q <= look_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (look_move) begin
      center_q <= look_q;
    end
  end

  // LEFT CANDIDATE
  logic  left_valid_q;
  bins_t left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_valid_q <= 1'b0;
    end else if (center_move) begin
      if (center_q.tag.row_end) begin
        left_valid_q <= 1'b0;
      end else if (!center_bad && !center_padded) begin
        left_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (center_move && !center_bad && !center_padded) begin
      left_q <= center_q.x;
    end
  end

  // REPLACEMENT
  logic        right_valid;
  bins_t       mean;
  line_pixel_t replaced;

  assign right_valid = !center_q.tag.row_end && look_valid_q && !look_bad
      && !look_q.tag.flags[FLAG_PADDED];

  always_comb begin
    for (int unsigned b = 0; b < BINS; b++) begin
      mean[b] = X_W'(({1'b0, left_q[b]} + {1'b0, look_q.x[b]} + (X_W + 1)'(1)) >> 1);
    end
  end

  always_comb begin
    replaced = center_q;
    if (center_replace) begin
      replaced.tag.flags[FLAG_REPLACED] = left_valid_q || right_valid;
      replaced.tag.flags[FLAG_UNREPLACEABLE] = !(left_valid_q || right_valid);
      if (left_valid_q && right_valid) begin
        replaced.x = mean;
      end else if (left_valid_q) begin
        replaced.x = left_q;
      end else if (right_valid) begin
        replaced.x = look_q.x;
      end
    end
  end

  // OUTPUT REGISTER
  logic        out_valid_q;
  line_pixel_t out_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= center_release;
    end
  end

  always_ff @(posedge clk_i) begin
    if (center_move) begin
      out_data_q <= replaced;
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

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   center_valid_q && look_valid_q && !center_q.tag.row_end
                   |-> look_q.tag.index == center_q.tag.index + PIX_W'(1))
  else $error("lookahead pixel is not the right neighbour");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && out_data_o.tag.flags[FLAG_PADDED]
                   |-> !out_data_o.tag.flags[FLAG_REPLACED] && !out_data_o.tag.flags[FLAG_UNREPLACEABLE])
  else $error("padded pixel marked as replaced");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_ready_o, out_valid_o}))
  else $error("handshake unknown");

  // PROGRESS
  // A bad pixel inside a row waits in the centre until the stage upstream offers its right
  // neighbour, so those cycles are left out of its latency.
  logic neighbour_wait;

  assign neighbour_wait = center_valid_q && center_replace && !center_q.tag.row_end &&
      !look_valid_q;

  pmd_progress_check #(
      .WAIT_BASE     (0),
      .WAIT_STALLS   (1),
      .LATENCY_BASE  (3),
      .LATENCY_STALLS(3)
  ) u_progress_check (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_i (in_ready_o),
      .out_valid_i(out_valid_o),
      .out_ready_i(out_ready_i),
      .exempt_i   (neighbour_wait)
  );

`endif

endmodule
