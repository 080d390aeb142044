// Reset of the netlist from unknown state: control outputs must be known once reset releases.
module tb_xreset;
  import pmd_pkg::*;

  localparam pmd_cfg_t CFG = PMD_CFG_DEFAULT;
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned ID_W = 4;
  localparam int unsigned IN_W = CFG.BINS * COUNT_W;
  localparam int unsigned OUT_DATA_W = out_data_width(CFG);
  localparam realtime HALF_PERIOD = 1.176;
  localparam int unsigned POWER_UP_CYCLES = 3;  // clocks with every input unknown
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned SYNC_STAGES = 2;  // clocks from rst_ni rising to the internal release
  localparam int unsigned CHECK_CYCLES = 500;
  localparam int unsigned CONTROLS = 8;
  localparam int unsigned MAX_REPORTS = 10;

  // PORTS
  logic                    clk;
  logic                    rst_ni;
  logic [        IN_W-1:0] s_axis_tdata;
  logic                    s_axis_tuser;
  logic                    s_axis_tvalid;
  logic                    s_axis_tready;
  logic                    m_axis_tlast;
  logic                    m_axis_tvalid;
  logic                    m_axis_tready;
  logic                    m_axi_arvalid;
  logic                    m_axi_arready;
  logic [        ID_W-1:0] m_axi_rid;
  logic [  AXI_DATA_W-1:0] m_axi_rdata;
  logic [             1:0] m_axi_rresp;
  logic                    m_axi_rlast;
  logic                    m_axi_rvalid;
  logic                    m_axi_rready;
  logic [  APB_ADDR_W-1:0] s_apb_paddr;
  logic                    s_apb_psel;
  logic                    s_apb_penable;
  logic                    s_apb_pwrite;
  logic [  APB_DATA_W-1:0] s_apb_pwdata;
  logic [APB_DATA_W/8-1:0] s_apb_pstrb;
  logic [             2:0] s_apb_pprot;
  logic                    s_apb_pready;
  logic                    s_apb_pslverr;
  logic                    irq_o;

  // DATA OUTPUTS
  // verilator lint_off UNUSEDSIGNAL
  // Only the control outputs are judged, the data outputs may stay unknown while idle.
  logic [  OUT_DATA_W-1:0] m_axis_tdata;
  logic [        ID_W-1:0] m_axi_arid;
  logic [      ADDR_W-1:0] m_axi_araddr;
  logic [             7:0] m_axi_arlen;
  logic [             2:0] m_axi_arsize;
  logic [             1:0] m_axi_arburst;
  logic [             3:0] m_axi_arcache;
  logic [             2:0] m_axi_arprot;
  logic [  APB_DATA_W-1:0] s_apb_prdata;
  // verilator lint_on UNUSEDSIGNAL

  logic [    CONTROLS-1:0] controls;
  int                      failures = 0;

  pmd_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq_o        (irq_o)
  );

  assign controls = {
    s_axis_tready,
    m_axis_tvalid,
    m_axis_tlast,
    m_axi_arvalid,
    m_axi_rready,
    s_apb_pready,
    s_apb_pslverr,
    irq_o
  };

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // IDLE INPUTS
  task automatic drive_idle();
    s_axis_tdata  = '0;
    s_axis_tuser  = 1'b0;
    s_axis_tvalid = 1'b0;
    m_axis_tready = 1'b1;
    m_axi_arready = 1'b0;
    m_axi_rid     = '0;
    m_axi_rdata   = '0;
    m_axi_rresp   = '0;
    m_axi_rlast   = 1'b0;
    m_axi_rvalid  = 1'b0;
    s_apb_paddr   = '0;
    s_apb_psel    = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite  = 1'b0;
    s_apb_pwdata  = '0;
    s_apb_pstrb   = '0;
    s_apb_pprot   = '0;
  endtask

  task automatic check_controls(int unsigned cycle);
    if ($isunknown(controls)) begin
      failures++;
      if (failures <= MAX_REPORTS) begin
        $error("cycle %0d after release: s_axis_tready %b m_axis_tvalid %b m_axis_tlast %b \
m_axi_arvalid %b m_axi_rready %b s_apb_pready %b s_apb_pslverr %b irq_o %b",
               cycle, s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axi_arvalid, m_axi_rready,
               s_apb_pready, s_apb_pslverr, irq_o);
      end
    end
  endtask

  // SEQUENCE
  // Inputs and flops start unknown. Reset is asserted and released on falling edges, and the
  // controls are sampled on falling edges, away from the flops' clock edge.
  initial begin
    rst_ni = 1'bx;
    repeat (POWER_UP_CYCLES) @(negedge clk);

    rst_ni = 1'b0;
    drive_idle();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_ni = 1'b1;

    repeat (SYNC_STAGES) @(posedge clk);
    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls(cycle);
    end

    if (failures > 0) begin
      $error("%0d of %0d cycles with an unknown control output", failures, CHECK_CYCLES);
    end else begin
      $display("PASS: control outputs known for %0d cycles after the reset release", CHECK_CYCLES);
    end
    $finish;
  end

endmodule
