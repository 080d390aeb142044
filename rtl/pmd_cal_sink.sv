// Calibration table beats to the table write bus, with the map checks.
module pmd_cal_sink
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG           = PMD_CFG_DEFAULT,
    parameter int unsigned BEAT_W        = 16,
    parameter type         table_write_t = logic
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // table
    input logic                               restart_i,
    input logic        [                 2:0] kind_i,
    input logic        [group_width(CFG)-1:0] first_i,
    input logic        [ slot_width(CFG)-1:0] slot_last_i,
    input logic                               write_i,
    input pmd_select_t                        active_select_i,

    // beats
    input  logic                  beat_i,
    input  logic [    BEAT_W-1:0] index_i,
    input  logic [          63:0] data_i,
    output logic                  map_error_o,
    output logic [CFG.GROUPS-1:0] map_mask_o,

    // table writes
    output logic         table_write_valid_o,
    output table_write_t table_write_o
);

  localparam int unsigned GROUPS = CFG.GROUPS;
  localparam int unsigned GROUP_W = group_width(CFG);
  localparam int unsigned SLOT_W = slot_width(CFG);
  localparam int unsigned TABLE_ADDR_W = table_addr_width(CFG);
  localparam int unsigned TABLE_DATA_W = table_data_width(CFG);
  localparam int unsigned AIR_BEATS = air_beats(CFG);
  localparam int unsigned PILEUP_BIN_W = pileup_bin_width(CFG);
  localparam int unsigned SEGMENT_W = $clog2(RATE_SEGMENTS);

  logic         [      SLOT_W-1:0] slot_q;  // even slot of the beat
  logic         [     GROUP_W-1:0] group_q;
  logic         [            63:0] air_low_q;
  logic         [   SEGMENT_W-1:0] segment_q;  // pile-up entry of the beat
  logic         [PILEUP_BIN_W-1:0] bin_q;  // b - 1
  logic         [      GROUPS-1:0] map_mask_q;
  logic                            write_valid_q;
  table_write_t                    write_q;

  // MAP ENTRIES
  logic         [ GROUPS-1:0] map_hits;
  logic                       entry_error;

  always_comb begin
    entry_error = 1'b0;
    map_hits    = '0;
    for (int unsigned b = 0; b < 8; b++) begin
      if (32'(data_i[8*b+:8]) >= GROUPS) begin
        entry_error = 1'b1;
      end else begin
        map_hits = map_hits | (GROUPS'(1) << data_i[8*b+:8]);
      end
    end
  end

  assign map_error_o = (kind_i == TABLE_MAP) && entry_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_mask_q <= '0;
    end else if (restart_i && kind_i == TABLE_MAP) begin
      map_mask_q <= '0;
    end else if (beat_i && kind_i == TABLE_MAP) begin
      map_mask_q <= map_mask_q | map_hits;
    end
  end

  assign map_mask_o = map_mask_q;

  // COEFFICIENT SLOT AND AIR LOW BEAT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q    <= '0;
      group_q   <= '0;
      air_low_q <= '0;
    end else begin
      if (restart_i) begin
        slot_q  <= '0;
        group_q <= first_i;
      end else if (beat_i) begin
        if (slot_q == slot_last_i) begin
          slot_q  <= '0;
          group_q <= group_q + 1'b1;
        end else begin
          slot_q <= slot_q + SLOT_W'(2);
        end
      end
      if (beat_i && !index_i[0]) begin
        air_low_q <= data_i;
      end
    end
  end

  // PILEUP SEGMENT AND BIN
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_q <= '0;
      bin_q     <= '0;
    end else if (restart_i) begin
      segment_q <= '0;
      bin_q     <= '0;
    end else if (beat_i) begin
      if (bin_q == PILEUP_BIN_W'(CFG.BINS - 2)) begin
        bin_q     <= '0;
        segment_q <= segment_q + 1'b1;
      end else begin
        bin_q <= bin_q + 1'b1;
      end
    end
  end

  // WRITE BUS
  logic                    write;
  logic [TABLE_ADDR_W-1:0] addr;
  logic [TABLE_DATA_W-1:0] data;
  logic                    copy;
  // verilator lint_off UNUSEDSIGNAL
  // Bins above BINS in the second beat of an air entry are ignored.
  logic [           127:0] air_pair;
  // verilator lint_on UNUSEDSIGNAL

  assign air_pair = {data_i, air_low_q};

  always_comb begin
    write = beat_i && write_i && !map_error_o;
    addr  = TABLE_ADDR_W'(index_i);
    data  = TABLE_DATA_W'(data_i);
    copy  = 1'b0;
    unique case (kind_i)
      TABLE_RATE: copy = !active_select_i.rate;
      TABLE_AIR: begin
        copy = !active_select_i.air;
        if (AIR_BEATS > 1) begin
          write = write && index_i[0];
          addr  = TABLE_ADDR_W'(index_i >> 1);
          data  = air_pair[TABLE_DATA_W-1:0];
        end
      end
      TABLE_BAD: copy = !active_select_i.bad;
      TABLE_MAP: copy = !active_select_i.map;
      TABLE_PILEUP: begin
        copy = !active_select_i.pileup;
        addr = TABLE_ADDR_W'({segment_q, bin_q});
      end
      default: addr = TABLE_ADDR_W'({slot_q, group_q});
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_q       <= '0;
    end else begin
      write_valid_q <= write;
      if (write) begin
        write_q.table_id <= pmd_table_e'(kind_i);
        write_q.copy     <= copy;
        write_q.addr     <= addr;
        write_q.data     <= data;
      end
    end
  end

  assign table_write_valid_o = write_valid_q;
  assign table_write_o       = write_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_kind_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_i |-> kind_i <= TABLE_PILEUP);

  a_slot_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_q[0]);

  a_group_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i && kind_i == TABLE_COEF |-> 32'(group_q) < GROUPS);

  // first beat of the current segment, (BINS - 1) * s
  logic [BEAT_W-1:0] segment_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_base_q <= '0;
    end else if (restart_i) begin
      segment_base_q <= '0;
    end else if (beat_i && bin_q == PILEUP_BIN_W'(CFG.BINS - 2)) begin
      segment_base_q <= segment_base_q + BEAT_W'(CFG.BINS - 1);
    end
  end

  a_pileup_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i && kind_i == TABLE_PILEUP |-> index_i == segment_base_q + BEAT_W'(bin_q));

  a_pileup_in_image :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_i && kind_i == TABLE_PILEUP |-> 32'(bin_q) < CFG.BINS - 1);

  a_pileup_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_write_valid_o && table_write_o.table_id == TABLE_PILEUP |->
      table_write_o.copy != active_select_i.pileup);
`endif

endmodule
