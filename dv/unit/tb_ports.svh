// Flat ports of the unit testbench wrappers for the tag fields and the table write bus.

// A wrapper names the tag fields PREFIX_seq_i to PREFIX_flags_i on the way in and PREFIX_seq_o
// to PREFIX_flags_o on the way out. The WIDE and BAD bits are not among them, so a wrapper that
// passes them declares and connects their ports itself. The port macros need CFG and pmd_pkg in
// the module header, and the packing macros need the types of pmd_payload.svh.

`ifndef PMD_TB_PORTS_SVH
`define PMD_TB_PORTS_SVH

// TAG PORTS
`define PMD_TB_TAG_INPUTS(prefix) \
    input logic [  seq_width(CFG)-1:0] prefix``_seq_i, \
    input logic [pixel_width(CFG)-1:0] prefix``_index_i, \
    input logic                        prefix``_row_end_i, \
    input logic                        prefix``_view_first_i, \
    input logic                        prefix``_view_last_i, \
    input logic                        prefix``_epoch_i, \
    input logic [          FLAG_W-1:0] prefix``_flags_i

`define PMD_TB_TAG_OUTPUTS(prefix) \
    output logic [  seq_width(CFG)-1:0] prefix``_seq_o, \
    output logic [pixel_width(CFG)-1:0] prefix``_index_o, \
    output logic                        prefix``_row_end_o, \
    output logic                        prefix``_view_first_o, \
    output logic                        prefix``_view_last_o, \
    output logic                        prefix``_epoch_o, \
    output logic [          FLAG_W-1:0] prefix``_flags_o

// TAG PACKING
`define PMD_TB_TAG_IN(tag, prefix) \
  tag.seq        = prefix``_seq_i; \
  tag.index      = prefix``_index_i; \
  tag.row_end    = prefix``_row_end_i; \
  tag.view_first = prefix``_view_first_i; \
  tag.view_last  = prefix``_view_last_i; \
  tag.epoch      = prefix``_epoch_i; \
  tag.flags      = prefix``_flags_i;

`define PMD_TB_TAG_OUT(prefix, tag) \
  assign prefix``_seq_o        = tag.seq; \
  assign prefix``_index_o      = tag.index; \
  assign prefix``_row_end_o    = tag.row_end; \
  assign prefix``_view_first_o = tag.view_first; \
  assign prefix``_view_last_o  = tag.view_last; \
  assign prefix``_epoch_o      = tag.epoch; \
  assign prefix``_flags_o      = tag.flags;

// TABLE WRITE BUS
`define PMD_TB_TABLE_WRITE_INPUTS \
    input logic                             table_write_valid_i, \
    input logic [                      2:0] table_id_i, \
    input logic                             table_copy_i, \
    input logic [table_addr_width(CFG)-1:0] table_addr_i, \
    input logic [table_data_width(CFG)-1:0] table_data_i

`define PMD_TB_TABLE_WRITE(write) \
  always_comb begin \
    write.table_id = pmd_table_e'(table_id_i); \
    write.copy     = table_copy_i; \
    write.addr     = table_addr_i; \
    write.data     = table_data_i; \
  end

`endif
