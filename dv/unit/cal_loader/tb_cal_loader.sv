// Loader testbench wrapper with flat write-bus and AXI signal names.
module tb_cal_loader
  import pmd_pkg::*;
#(
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned ID_W   = 4
) (
    input logic clk_i,
    input logic rst_ni,

    output logic [  ID_W-1:0] m_axi_arid,
    output logic [ADDR_W-1:0] m_axi_araddr,
    output logic [       7:0] m_axi_arlen,
    output logic [       2:0] m_axi_arsize,
    output logic [       1:0] m_axi_arburst,
    output logic [       3:0] m_axi_arcache,
    output logic [       2:0] m_axi_arprot,
    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,
    input  logic [  ID_W-1:0] m_axi_rid,
    input  logic [      63:0] m_axi_rdata,
    input  logic [       1:0] m_axi_rresp,
    input  logic              m_axi_rlast,
    input  logic              m_axi_rvalid,
    output logic              m_axi_rready,

    input logic                              start_i,
    input logic [                      63:0] desc_base_i,
    input logic [                       7:0] desc_count_i,
    input logic [              DEGREE_W-1:0] degree_i,
    input logic                              pileup_i,
    input logic                              binning_i,
    input logic                              active_binning_i,
    input logic                              quiesce_i,
    input logic [                       4:0] active_select_i,
    input logic [PMD_CFG_DEFAULT.GROUPS-1:0] active_mask_i,
    input logic                              calibrated_i,

    output logic hold_request_o,
    input  logic hold_granted_i,

    output logic                                         write_valid_o,
    output logic [                                  2:0] write_table_o,
    output logic                                         write_copy_o,
    output logic [table_addr_width(PMD_CFG_DEFAULT)-1:0] write_addr_o,
    output logic [table_data_width(PMD_CFG_DEFAULT)-1:0] write_data_o,

    output logic                              busy_o,
    output logic                              done_o,
    output logic                              error_o,
    output logic [                       3:0] error_code_o,
    output logic [                       7:0] error_index_o,
    output logic                              lost_o,
    output logic [                       4:0] tables_o,
    output logic                              map_mask_valid_o,
    output logic [PMD_CFG_DEFAULT.GROUPS-1:0] map_mask_o,
    // copy c in bits [5c+4:5c]
    output logic [                       9:0] loaded_o,

    output logic [15:0] cfg_bins,
    output logic [15:0] cfg_materials,
    output logic [15:0] cfg_max_degree,
    output logic [15:0] cfg_lanes,
    output logic [15:0] cfg_pixels_max,
    output logic [15:0] cfg_groups
);

  localparam pmd_cfg_t CFG = PMD_CFG_DEFAULT;

  `include "pmd_payload.svh"

  table_write_t          table_write;
  pmd_load_error_e       error_code;
  pmd_select_t           tables;
  pmd_select_t     [1:0] loaded;

  pmd_cal_loader #(
      .CFG          (CFG),
      .ADDR_W       (ADDR_W),
      .ID_W         (ID_W),
      .table_write_t(table_write_t)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .m_axi_arid_o       (m_axi_arid),
      .m_axi_araddr_o     (m_axi_araddr),
      .m_axi_arlen_o      (m_axi_arlen),
      .m_axi_arsize_o     (m_axi_arsize),
      .m_axi_arburst_o    (m_axi_arburst),
      .m_axi_arcache_o    (m_axi_arcache),
      .m_axi_arprot_o     (m_axi_arprot),
      .m_axi_arvalid_o    (m_axi_arvalid),
      .m_axi_arready_i    (m_axi_arready),
      .m_axi_rid_i        (m_axi_rid),
      .m_axi_rdata_i      (m_axi_rdata),
      .m_axi_rresp_i      (m_axi_rresp),
      .m_axi_rlast_i      (m_axi_rlast),
      .m_axi_rvalid_i     (m_axi_rvalid),
      .m_axi_rready_o     (m_axi_rready),
      .start_i            (start_i),
      .desc_base_i        (desc_base_i),
      .desc_count_i       (desc_count_i),
      .degree_i           (degree_i),
      .pileup_i           (pileup_i),
      .binning_i          (binning_i),
      .active_binning_i   (active_binning_i),
      .quiesce_i          (quiesce_i),
      .active_select_i    (pmd_select_t'(active_select_i)),
      .active_mask_i      (active_mask_i),
      .calibrated_i       (calibrated_i),
      .hold_request_o     (hold_request_o),
      .hold_granted_i     (hold_granted_i),
      .table_write_valid_o(write_valid_o),
      .table_write_o      (table_write),
      .busy_o             (busy_o),
      .done_o             (done_o),
      .error_o            (error_o),
      .error_code_o       (error_code),
      .error_index_o      (error_index_o),
      .lost_o             (lost_o),
      .tables_o           (tables),
      .map_mask_valid_o   (map_mask_valid_o),
      .map_mask_o         (map_mask_o),
      .loaded_o           (loaded)
  );

  assign write_table_o  = table_write.table_id;
  assign write_copy_o   = table_write.copy;
  assign write_addr_o   = table_write.addr;
  assign write_data_o   = table_write.data;
  assign error_code_o   = error_code;
  assign tables_o       = tables;
  assign loaded_o       = loaded;

  assign cfg_bins       = 16'(CFG.BINS);
  assign cfg_materials  = 16'(CFG.MATERIALS);
  assign cfg_max_degree = 16'(CFG.MAX_DEGREE);
  assign cfg_lanes      = 16'(CFG.LANES);
  assign cfg_pixels_max = 16'(CFG.PIXELS_MAX);
  assign cfg_groups     = 16'(CFG.GROUPS);

endmodule
