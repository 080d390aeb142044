// Calibration read bursts: splits a run of beats into AXI4 INCR bursts.
module pmd_cal_fetch #(
    parameter int unsigned ADDR_W      = 32,
    parameter int unsigned ID_W        = 4,
    parameter int unsigned BEAT_W      = 16,
    parameter int unsigned OUTSTANDING = 4
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic              start_i,
    input  logic [ADDR_W-1:0] start_addr_i,
    input  logic [BEAT_W-1:0] start_beats_i,
    input  logic              stop_i,
    input  logic              burst_done_i,
    output logic              idle_o,

    output logic [  ID_W-1:0] m_axi_arid_o,
    output logic [ADDR_W-1:0] m_axi_araddr_o,
    output logic [       7:0] m_axi_arlen_o,
    output logic [       2:0] m_axi_arsize_o,
    output logic [       1:0] m_axi_arburst_o,
    output logic [       3:0] m_axi_arcache_o,
    output logic [       2:0] m_axi_arprot_o,
    output logic              m_axi_arvalid_o,
    input  logic              m_axi_arready_i
);

  localparam int unsigned PAGE_W = 12;  // 4 KB
  localparam int unsigned OFFSET_W = PAGE_W - 3;  // beat offset in the page
  localparam int unsigned LEN_W = 5;
  localparam logic [LEN_W-1:0] BURST_MAX = 5'd16;
  localparam int unsigned COUNT_W = $clog2(OUTSTANDING + 1);

  // BURST STATE
  logic [ADDR_W-1:PAGE_W] page_q;
  logic [ADDR_W-1:PAGE_W] page_next_q;
  logic                   fresh_q;
  logic [   OFFSET_W-1:0] offset_q;
  logic [     BEAT_W-1:0] remaining_q;
  logic [    COUNT_W-1:0] outstanding_q;
  logic                   arvalid_q;
  logic [     ADDR_W-1:0] araddr_q;
  logic [      LEN_W-1:0] beats_q;

  // NEXT BURST LENGTH
  logic [     OFFSET_W:0] to_boundary;
  logic [      LEN_W-1:0] length;
  logic [     OFFSET_W:0] offset_next;
  logic                   issue;

  always_comb begin
    to_boundary = {1'b1, {OFFSET_W{1'b0}}} - {1'b0, offset_q};
    length = BURST_MAX;
    if (32'(remaining_q) < 32'(BURST_MAX) && 32'(remaining_q) < 32'(to_boundary)) begin
      length = LEN_W'(remaining_q);
    end else if (to_boundary < (OFFSET_W + 1)'(BURST_MAX)) begin
      length = LEN_W'(to_boundary);
    end
    offset_next = {1'b0, offset_q} + (OFFSET_W + 1)'(length);
  end

  assign issue = (remaining_q != '0) && !stop_i && !fresh_q && (!arvalid_q || m_axi_arready_i) &&
      (outstanding_q < COUNT_W'(OUTSTANDING));

  // ADDRESS CHANNEL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_q      <= '0;
      offset_q    <= '0;
      remaining_q <= '0;
      arvalid_q   <= 1'b0;
      araddr_q    <= '0;
      beats_q     <= '0;
    end else begin
      if (start_i) begin
        page_q      <= start_addr_i[ADDR_W-1:PAGE_W];
        offset_q    <= start_addr_i[PAGE_W-1:3];
        remaining_q <= start_beats_i;
      end else if (stop_i) begin
        remaining_q <= '0;
      end else if (issue) begin
        offset_q    <= offset_next[OFFSET_W-1:0];
        remaining_q <= remaining_q - BEAT_W'(length);
        if (offset_next[OFFSET_W]) begin
          page_q <= page_next_q;
        end
      end

      if (issue) begin
        arvalid_q <= 1'b1;
        araddr_q  <= {page_q, offset_q, 3'b000};
        beats_q   <= length;
      end else if (m_axi_arready_i) begin
        arvalid_q <= 1'b0;
      end
    end
  end

  // The next page is registered to keep the incrementer off the burst-length path.
  // It is one cycle stale after a start or a crossing, so no burst is issued in the
  // cycle after a start, and the next crossing is at least 32 bursts later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_next_q <= '0;
      fresh_q     <= 1'b0;
    end else begin
      page_next_q <= page_q + 1'b1;
      fresh_q     <= start_i;
    end
  end

  // OUTSTANDING BURSTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (issue && !burst_done_i) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!issue && burst_done_i) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  assign idle_o          = (outstanding_q == '0) && (remaining_q == '0);

  assign m_axi_arid_o    = '0;
  assign m_axi_araddr_o  = araddr_q;
  assign m_axi_arlen_o   = 8'(beats_q - 1'b1);
  assign m_axi_arsize_o  = 3'd3;
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o  = 3'b000;
  assign m_axi_arvalid_o = arvalid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ADDR_W > PAGE_W);
  end

  a_arvalid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o);

  a_ar_payload_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o && !m_axi_arready_i |=> $stable(
      m_axi_araddr_o
  ) && $stable(
      m_axi_arlen_o
  ));

  a_outstanding_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= COUNT_W'(OUTSTANDING));

  a_no_stray_burst_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_done_i |-> (outstanding_q != '0) && !(arvalid_q && outstanding_q == COUNT_W'(1)));

  a_no_4k_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o |->
      ({1'b0, m_axi_araddr_o[PAGE_W-1:3]} + 10'(m_axi_arlen_o) + 10'd1) <= 10'd512);

  a_page_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && offset_next[OFFSET_W] |-> page_next_q == page_q + 1'b1);

  a_burst_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o |-> (beats_q != '0) && (beats_q <= BURST_MAX));

  a_aligned_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> start_addr_i[2:0] == 3'b000);

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> idle_o && !arvalid_q);
`endif

endmodule
