// Calibration loader: descriptor list, table checks and writes to the table owners.
module pmd_cal_loader
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t    CFG           = PMD_CFG_DEFAULT,
    parameter int unsigned ADDR_W        = 32,
    parameter int unsigned ID_W          = 4,
    parameter type         table_write_t = logic
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions sample rst_ni for their disable condition only.
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // read master
    output logic [      ID_W-1:0] m_axi_arid_o,
    output logic [    ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    input  logic [      ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,

    // list request
    input logic                         start_i,
    // verilator lint_off UNUSEDSIGNAL
    // Address bits above ADDR_W are ignored.
    input logic        [          63:0] desc_base_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [           7:0] desc_count_i,
    input logic        [  DEGREE_W-1:0] degree_i,
    input logic                         pileup_i,          // MODES.PILEUP of the staged parameters
    input logic                         binning_i,         // MODES.BINNING of the staged parameters
    input logic                         active_binning_i,  // MODES.BINNING of the active epoch
    input logic                         quiesce_i,
    input pmd_select_t                  active_select_i,
    input logic        [CFG.GROUPS-1:0] active_mask_i,
    input logic                         calibrated_i,

    // quiesced list
    output logic hold_request_o,
    input  logic hold_granted_i,

    // table writes
    output logic         table_write_valid_o,
    output table_write_t table_write_o,

    // list result
    output logic                             busy_o,
    output logic                             done_o,
    output logic                             error_o,
    output pmd_load_error_e                  error_code_o,
    output logic            [           7:0] error_index_o,
    output logic                             lost_o,
    output pmd_select_t                      tables_o,
    output logic                             map_mask_valid_o,
    output logic            [CFG.GROUPS-1:0] map_mask_o,

    // loaded bit of every table copy
    output pmd_select_t [1:0] loaded_o
);

  // SIZES
  localparam int unsigned GROUPS = CFG.GROUPS;
  localparam int unsigned MAX_DEGREE = CFG.MAX_DEGREE;
  localparam int unsigned GROUP_W = group_width(CFG);
  localparam int unsigned SLOT_W = slot_width(CFG);
  localparam int unsigned AIR_BEATS = air_beats(CFG);
  localparam int unsigned LANE_SHIFT = $clog2(CFG.LANES);
  localparam int unsigned WORD_SHIFT = 2;  // 4 bytes a coefficient
  localparam int unsigned BEAT_SHIFT = 3;  // 8 bytes a beat

  // product by shifts and adds, so a constant factor leaves only adders
  function automatic logic [31:0] scale(logic [31:0] value, int unsigned factor);
    logic [31:0] result;
    result = '0;
    for (int unsigned i = 0; i < 32; i++) begin
      if (factor[i]) begin
        result = result + (value << i);
      end
    end
    return result;
  endfunction

  function automatic int unsigned group_bytes(int unsigned degree);
    return rounds(CFG, degree) << (LANE_SHIFT + WORD_SHIFT);
  endfunction

  function automatic int unsigned max2(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // bit of a table type in a select set, none for COEF
  function automatic pmd_select_t table_bit(logic [2:0] kind);
    pmd_select_t result;
    result = '0;
    unique case (kind)
      TABLE_RATE:   result.rate = 1'b1;
      TABLE_AIR:    result.air = 1'b1;
      TABLE_BAD:    result.bad = 1'b1;
      TABLE_MAP:    result.map = 1'b1;
      TABLE_PILEUP: result.pileup = 1'b1;
      default: begin
      end
    endcase
    return result;
  endfunction

  function automatic logic select_of(pmd_select_t select, logic [2:0] kind);
    return |(select & table_bit(kind));
  endfunction

  localparam int unsigned RATE_BYTES = RATE_SEGMENTS << 4;
  localparam int unsigned AIR_BYTES = CFG.PIXELS_MAX << (BEAT_SHIFT + AIR_BEATS - 1);
  localparam int unsigned BAD_BYTES = CFG.PIXELS_MAX >> 3;
  localparam int unsigned MAP_BYTES = CFG.PIXELS_MAX;
  localparam int unsigned PILEUP_BYTES = (CFG.BINS - 1) << 8;
  localparam int unsigned COEF_BYTES = int'(scale(32'(GROUPS), group_bytes(MAX_DEGREE)));
  localparam int unsigned MAX_BYTES = max2(
      max2(max2(RATE_BYTES, AIR_BYTES), max2(BAD_BYTES, MAP_BYTES)), max2(PILEUP_BYTES, COEF_BYTES)
  );
  localparam int unsigned BEAT_W = $clog2((MAX_BYTES >> BEAT_SHIFT) + 1);
  localparam int unsigned DESC_BEATS = 4;
  localparam int unsigned DESC_SHIFT = 5;  // 32 bytes a descriptor
  localparam int unsigned PAGE_SHIFT = 12;

  // CONTROL STATE
  typedef enum logic [3:0] {
    S_IDLE,
    S_DESC_ISSUE,
    S_DESC_WAIT,
    S_CHECK,
    S_DATA,
    S_CRC,
    S_END,
    S_FINAL,
    S_HOLD,
    S_DRAIN,
    S_REPORT
  } state_e;

  state_e                                    state_q;

  // list captured at start
  logic            [    ADDR_W-1:DESC_SHIFT] list_base_q;
  logic            [                    7:0] list_count_q;
  logic            [           DEGREE_W-1:0] degree_q;
  logic                                      pileup_q;
  logic                                      binning_q;
  logic                                      active_binning_q;
  logic                                      quiesce_q;
  logic                                      write_pass_q;
  logic            [             SLOT_W-1:0] slot_last_q;  // last even slot of a padded group
  logic            [    ADDR_W-1:PAGE_SHIFT] desc_page_q;
  logic            [    ADDR_W-1:PAGE_SHIFT] desc_page_next_q;
  logic            [PAGE_SHIFT-1:DESC_SHIFT] desc_slot_q;
  logic            [                    7:0] index_q;

  // current descriptor
  logic            [                    2:0] desc_type_q;
  logic                                      desc_reserved_q;
  logic            [                    7:0] desc_first_q;
  logic            [                    7:0] desc_groups_q;
  logic            [                   31:0] desc_length_q;
  logic            [             ADDR_W-1:0] desc_source_q;
  logic                                      desc_misaligned_q;
  logic            [                   31:0] desc_crc_q;
  logic                                      length_ok_q;

  // data stream
  logic                                      beat_valid_q;
  logic            [                   63:0] beat_data_q;
  logic                                      beat_error_q;
  logic                                      beat_last_q;
  logic            [             BEAT_W-1:0] beat_index_q;
  logic            [             BEAT_W-1:0] last_index_q;

  // results
  logic                                      list_start;
  logic                                      crc_good;
  logic            [             GROUPS-1:0] range;
  logic                                      live;
  logic                                      invalid;
  logic            [             GROUPS-1:0] map_mask;
  pmd_select_t                               tables_q;
  pmd_select_t     [                    1:0] loaded_q;
  pmd_load_error_e                           fault_q;
  logic                                      hold_q;
  logic                                      done_q;
  logic                                      error_q;
  logic                                      lost_q;
  pmd_load_error_e                           error_code_q;
  logic            [                    7:0] error_index_q;


  // FETCH ENGINE
  logic                                      fetch_start;
  logic            [             ADDR_W-1:0] fetch_addr;
  logic            [             BEAT_W-1:0] fetch_beats;
  logic                                      fetch_idle;
  logic                                      burst_done;

  assign burst_done = m_axi_rvalid_i && m_axi_rlast_i;

  pmd_cal_fetch #(
      .ADDR_W     (ADDR_W),
      .ID_W       (ID_W),
      .BEAT_W     (BEAT_W),
      .OUTSTANDING(4)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (fetch_start),
      .start_addr_i   (fetch_addr),
      .start_beats_i  (fetch_beats),
      .stop_i         (state_q == S_DRAIN),
      .burst_done_i   (burst_done),
      .idle_o         (fetch_idle),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i)
  );

  // READ DATA REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_data_q  <= '0;
      beat_error_q <= 1'b0;
      beat_last_q  <= 1'b0;
    end else begin
      beat_valid_q <= m_axi_rvalid_i;
      if (m_axi_rvalid_i) begin
        beat_data_q  <= m_axi_rdata_i;
        beat_error_q <= m_axi_rresp_i != 2'b00;
        beat_last_q  <= m_axi_rlast_i;
      end
    end
  end

  // RREADY follows the synchronized reset itself, so it is high from the first
  // cycle out of reset and every beat is taken.
  assign m_axi_rready_o = rst_ni;

  // DESCRIPTOR CHECKS
  logic [       8:0] group_end;
  logic [      31:0] coef_length;
  logic [      31:0] expected_length;
  logic              type_error;  // registered
  logic              group_error;  // registered
  logic              writing;
  logic [SLOT_W-1:0] slot_last;

  assign group_end = {1'b0, desc_first_q} + {1'b0, desc_groups_q};
  assign writing   = !quiesce_q || write_pass_q;

  always_comb begin
    coef_length = '0;
    slot_last   = '0;
    for (int unsigned d = 1; d <= MAX_DEGREE; d++) begin
      if (32'(degree_q) == d) begin
        coef_length = scale(32'(desc_groups_q), group_bytes(d));
      end
      if (32'(degree_i) == d) begin
        slot_last = SLOT_W'((rounds(CFG, d) << LANE_SHIFT) - 2);
      end
    end
  end

  always_comb begin
    unique case (desc_type_q)
      TABLE_RATE: expected_length = 32'(RATE_BYTES);
      TABLE_AIR: expected_length = 32'(AIR_BYTES);
      TABLE_BAD: expected_length = 32'(BAD_BYTES);
      TABLE_MAP: expected_length = 32'(MAP_BYTES);
      TABLE_PILEUP: expected_length = 32'(PILEUP_BYTES);
      default: expected_length = coef_length;
    endcase
  end


  // The check flags are registered from the first descriptor beat, which arrives at
  // least three cycles before the checks read them. The group range and live flags
  // follow one and two cycles later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      type_error  <= 1'b0;
      group_error <= 1'b0;
      length_ok_q <= 1'b0;
    end else begin
      type_error <= (desc_type_q > TABLE_PILEUP) || desc_reserved_q;
      group_error <= (desc_type_q == TABLE_COEF) &&
          ((desc_groups_q == '0) || (group_end > 9'(GROUPS)));
      length_ok_q <= desc_length_q == expected_length;
    end
  end

  // BEAT DECODE
  logic data_beat;
  logic beat_end;
  logic map_entry_error;

  assign data_beat = beat_valid_q && (state_q == S_DATA) && !beat_error_q;
  assign beat_end  = beat_index_q == last_index_q;

  // CRC
  logic [31:0] crc;

  pmd_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(state_q == S_CHECK),
      .valid_i(data_beat),
      .data_i (beat_data_q),
      .crc_o  (crc)
  );

  // SEQUENCE
  pmd_load_error_e check_fault;
  logic            check_ok;
  logic            end_fault;
  logic            pileup_copy;
  logic            pileup_ready;
  logic            binning_fault;
  logic            mode_fault;

  always_comb begin
    check_fault = LOAD_OK;
    if (type_error) begin
      check_fault = LOAD_ERR_TYPE;
    end else if (desc_misaligned_q) begin
      check_fault = LOAD_ERR_ALIGN;
    end else if (group_error) begin
      check_fault = LOAD_ERR_GROUP;
    end else if (!length_ok_q) begin
      check_fault = LOAD_ERR_LENGTH;
    end else if (live) begin
      check_fault = LOAD_ERR_LIVE;
    end
  end

  assign check_ok = check_fault == LOAD_OK;
  assign end_fault = !calibrated_i && !(tables_q.rate && tables_q.air && tables_q.bad && tables_q.map);

  // A verify pass writes nothing, so a PILEUP image whose CRC matched there stands for the
  // copy that the write pass will load.
  assign pileup_copy  = active_select_i.pileup ^ tables_q.pileup;
  assign pileup_ready = loaded_q[pileup_copy].pileup || (tables_q.pileup && !writing);

  // The layout of AIR and MAP follows the binning enable, so a list that changes it must load
  // both. Each counts once its CRC has matched, which a verify pass also records.
  assign binning_fault = (binning_q != active_binning_q) && !(tables_q.air && tables_q.map);
  assign mode_fault    = (pileup_q && !pileup_ready) || binning_fault;

  // The fetch starts one cycle after the state that asks for it, to keep the state
  // decode off the burst registers. Its address and length sources are stable then.
  logic fetch_table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_start   <= 1'b0;
      fetch_table_q <= 1'b0;
    end else begin
      fetch_start   <= (state_q == S_DESC_ISSUE) || (state_q == S_CHECK && check_ok);
      fetch_table_q <= state_q == S_CHECK;
    end
  end

  assign fetch_addr  = fetch_table_q ? desc_source_q : {desc_page_q, desc_slot_q, DESC_SHIFT'(0)};
  assign fetch_beats = fetch_table_q ? desc_length_q[BEAT_SHIFT+:BEAT_W] : BEAT_W'(DESC_BEATS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= S_IDLE;
      list_base_q      <= '0;
      list_count_q     <= '0;
      degree_q         <= '0;
      pileup_q         <= 1'b0;
      binning_q        <= 1'b0;
      active_binning_q <= 1'b0;
      quiesce_q        <= 1'b0;
      write_pass_q     <= 1'b0;
      slot_last_q      <= '0;
      desc_page_q      <= '0;
      desc_slot_q      <= '0;
      index_q          <= '0;
      fault_q          <= LOAD_OK;
      hold_q           <= 1'b0;
      done_q           <= 1'b0;
      error_q          <= 1'b0;
      lost_q           <= 1'b0;
    end else begin
      done_q  <= 1'b0;
      error_q <= 1'b0;
      lost_q  <= 1'b0;
      if (done_q || error_q) begin
        hold_q <= 1'b0;
      end

      unique case (state_q)
        S_IDLE: begin
          if (start_i) begin
            list_base_q      <= desc_base_i[ADDR_W-1:DESC_SHIFT];
            list_count_q     <= desc_count_i;
            degree_q         <= degree_i;
            pileup_q         <= pileup_i;
            binning_q        <= binning_i;
            active_binning_q <= active_binning_i;
            quiesce_q        <= quiesce_i;
            write_pass_q     <= 1'b0;
            slot_last_q      <= slot_last;
            desc_page_q      <= desc_base_i[ADDR_W-1:PAGE_SHIFT];
            desc_slot_q      <= desc_base_i[PAGE_SHIFT-1:DESC_SHIFT];
            index_q          <= '0;
            if (desc_count_i == '0) begin
              state_q <= S_END;
            end else if (desc_base_i[DESC_SHIFT-1:0] != '0) begin
              fault_q <= LOAD_ERR_ALIGN;
              state_q <= S_REPORT;
            end else begin
              state_q <= S_DESC_ISSUE;
            end
          end
        end

        S_DESC_ISSUE: begin
          state_q <= S_DESC_WAIT;
        end

        S_DESC_WAIT: begin
          if (beat_valid_q) begin
            if (beat_error_q) begin
              fault_q <= LOAD_ERR_AXI;
              state_q <= beat_last_q ? S_REPORT : S_DRAIN;
            end else if (beat_last_q) begin
              state_q <= S_CHECK;
            end
          end
        end

        // the descriptor burst is complete, so its address can step on
        S_CHECK: begin
          desc_slot_q <= desc_slot_q + 1'b1;
          if (desc_slot_q == '1) begin
            desc_page_q <= desc_page_next_q;
          end
          if (check_ok) begin
            state_q <= S_DATA;
          end else begin
            fault_q <= check_fault;
            state_q <= S_REPORT;
          end
        end

        S_DATA: begin
          if (beat_valid_q) begin
            if (beat_error_q) begin
              fault_q <= LOAD_ERR_AXI;
              state_q <= S_DRAIN;
            end else if (map_entry_error) begin
              fault_q <= LOAD_ERR_MAP_ENTRY;
              state_q <= S_DRAIN;
            end else if (beat_end) begin
              state_q <= S_CRC;
            end
          end
        end

        S_CRC: begin
          if (crc != desc_crc_q) begin
            fault_q <= LOAD_ERR_CRC;
            state_q <= S_REPORT;
          end else if (index_q == list_count_q - 1'b1) begin
            index_q <= list_count_q;
            state_q <= S_END;
          end else begin
            index_q <= index_q + 1'b1;
            state_q <= S_DESC_ISSUE;
          end
        end

        // the invalid flag needs one cycle after the last valid-bit update
        S_END: begin
          index_q <= list_count_q;
          state_q <= S_FINAL;
        end

        S_FINAL: begin
          if (end_fault) begin
            fault_q <= LOAD_ERR_INCOMPLETE;
            state_q <= S_REPORT;
          end else if (invalid) begin
            fault_q <= LOAD_ERR_INVALID;
            state_q <= S_REPORT;
          end else if (mode_fault) begin
            fault_q <= LOAD_ERR_MODE_TABLE;
            state_q <= S_REPORT;
          end else if (quiesce_q && !write_pass_q) begin
            hold_q  <= 1'b1;
            state_q <= S_HOLD;
          end else begin
            done_q  <= 1'b1;
            state_q <= S_IDLE;
          end
        end

        S_HOLD: begin
          if (hold_granted_i) begin
            write_pass_q               <= 1'b1;
            {desc_page_q, desc_slot_q} <= list_base_q;
            index_q                    <= '0;
            state_q                    <= (list_count_q == '0) ? S_END : S_DESC_ISSUE;
          end
        end

        S_DRAIN: begin
          if (fetch_idle) begin
            state_q <= S_REPORT;
          end
        end

        S_REPORT: begin
          error_q <= 1'b1;
          lost_q  <= quiesce_q && write_pass_q;
          state_q <= S_IDLE;
        end

        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  // The next descriptor page is registered to keep its incrementer off the state
  // decode. It is stale for one cycle after a page change, and the page is stepped
  // again only in a later S_CHECK.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_page_next_q <= '0;
    end else begin
      desc_page_next_q <= desc_page_q + 1'b1;
    end
  end

  // DESCRIPTOR CAPTURE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_type_q       <= '0;
      desc_reserved_q   <= 1'b0;
      desc_first_q      <= '0;
      desc_groups_q     <= '0;
      desc_length_q     <= '0;
      desc_source_q     <= '0;
      desc_misaligned_q <= 1'b0;
      desc_crc_q        <= '0;
    end else if (beat_valid_q && state_q == S_DESC_WAIT) begin
      unique case (beat_index_q[1:0])
        2'd0: begin
          desc_type_q     <= beat_data_q[2:0];
          desc_reserved_q <= (beat_data_q[7:3] != '0) || (beat_data_q[31:24] != '0);
          desc_first_q    <= beat_data_q[15:8];
          desc_groups_q   <= beat_data_q[23:16];
          desc_length_q   <= beat_data_q[63:32];
        end
        2'd1: begin
          desc_source_q     <= beat_data_q[ADDR_W-1:0];
          desc_misaligned_q <= beat_data_q[2:0] != '0;
        end
        2'd2: begin
          desc_crc_q <= beat_data_q[31:0];
        end
        default: begin
        end
      endcase
    end
  end

  // STREAM POSITION
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_index_q <= '0;
      last_index_q <= '0;
    end else if (state_q == S_DESC_ISSUE || state_q == S_CHECK) begin
      beat_index_q <= '0;
      last_index_q <= desc_length_q[BEAT_SHIFT+:BEAT_W] - 1'b1;
    end else if (beat_valid_q) begin
      beat_index_q <= beat_index_q + 1'b1;
    end
  end

  // TABLE SINK
  pmd_cal_sink #(
      .CFG          (CFG),
      .BEAT_W       (BEAT_W),
      .table_write_t(table_write_t)
  ) u_sink (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .restart_i          (state_q == S_CHECK),
      .kind_i             (desc_type_q),
      .first_i            (GROUP_W'(desc_first_q)),
      .slot_last_i        (slot_last_q),
      .write_i            (writing),
      .active_select_i    (active_select_i),
      .beat_i             (data_beat),
      .index_i            (beat_index_q),
      .data_i             (beat_data_q),
      .map_error_o        (map_entry_error),
      .map_mask_o         (map_mask),
      .table_write_valid_o(table_write_valid_o),
      .table_write_o      (table_write_o)
  );

  // GROUPS, TABLES AND MAP MASK
  assign list_start = (state_q == S_IDLE && start_i) || (state_q == S_HOLD && hold_granted_i);
  assign crc_good   = (state_q == S_CRC) && (crc == desc_crc_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tables_q <= '0;
    end else begin
      if (list_start) begin
        tables_q <= '0;
      end
      if (crc_good) begin
        unique case (desc_type_q)
          TABLE_RATE:   tables_q.rate <= 1'b1;
          TABLE_AIR:    tables_q.air <= 1'b1;
          TABLE_BAD:    tables_q.bad <= 1'b1;
          TABLE_MAP:    tables_q.map <= 1'b1;
          TABLE_PILEUP: tables_q.pileup <= 1'b1;
          default: begin
          end
        endcase
      end
    end
  end

  // LOADED BITS
  // A descriptor clears the bit of the copy it writes once its early checks pass, where a COEF
  // descriptor clears its valid bits, and sets it when its CRC matches.
  logic              shadow_copy;
  pmd_select_t [1:0] loaded_clear;
  pmd_select_t [1:0] loaded_set;

  assign shadow_copy = !select_of(active_select_i, desc_type_q);

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      loaded_clear[c] = '0;
      loaded_set[c]   = '0;
      if (state_q == S_CHECK && check_ok && writing && shadow_copy == c[0]) begin
        loaded_clear[c] = table_bit(desc_type_q);
      end
      if (crc_good && writing && shadow_copy == c[0]) begin
        loaded_set[c] = table_bit(desc_type_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= '0;
    end else begin
      for (int unsigned c = 0; c < 2; c++) begin
        loaded_q[c] <= (loaded_q[c] & ~loaded_clear[c]) | loaded_set[c];
      end
    end
  end

  pmd_cal_groups #(
      .CFG(CFG)
  ) u_groups (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .first_i      (desc_first_q),
      .end_i        (group_end),
      .live_check_i ((desc_type_q == TABLE_COEF) && !quiesce_q),
      .active_mask_i(active_mask_i),
      .range_o      (range),
      .live_o       (live),
      .list_start_i (list_start),
      .clear_i      (state_q == S_CHECK && check_ok && desc_type_q == TABLE_COEF),
      .set_i        (crc_good && desc_type_q == TABLE_COEF),
      .write_i      (writing),
      .degree_i     (degree_q),
      .new_mask_i   (tables_q.map ? map_mask : active_mask_i),
      .invalid_o    (invalid)
  );

  // RESULT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_code_q  <= LOAD_OK;
      error_index_q <= '0;
    end else if (state_q == S_IDLE && start_i) begin
      error_code_q  <= LOAD_OK;
      error_index_q <= '0;
    end else if (state_q == S_REPORT) begin
      error_code_q  <= (quiesce_q && write_pass_q) ? LOAD_ERR_LOST : fault_q;
      error_index_q <= index_q;
    end
  end

  assign busy_o           = (state_q != S_IDLE) || done_q || error_q;
  assign done_o           = done_q;
  assign error_o          = error_q;
  assign lost_o           = lost_q;
  assign error_code_o     = error_code_q;
  assign error_index_o    = error_index_q;
  assign hold_request_o   = hold_q;
  assign tables_o         = tables_q;
  assign map_mask_valid_o = tables_q.map;
  assign map_mask_o       = map_mask;
  assign loaded_o         = loaded_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_desc_page_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == S_CHECK |-> desc_page_next_q == desc_page_q + 1'b1);

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == S_IDLE && !done_q);

  a_rid_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid_i |-> m_axi_rid_i == '0);

  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_q |-> state_q inside {S_DESC_WAIT, S_DATA, S_DRAIN});

  a_active_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o && $past(
      busy_o
  ) |-> $stable(
      active_select_i
  ) && $stable(
      active_mask_i
  ));

  a_no_write_in_verify :
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_write_valid_o |-> $past(writing));

  a_coef_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_write_valid_o && table_write_o.table_id == TABLE_COEF |-> range[table_write_o.addr[GROUP_W-1:0]]);

  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_q && error_q));

  a_hold_until_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_q && (done_q || error_q) |-> hold_request_o);

  // Read bookkeeping: bursts and beats accepted on AR and not yet returned.
  logic [2:0] bursts_owed_q;
  logic [6:0] beats_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_owed_q <= '0;
      beats_owed_q  <= '0;
    end else begin
      bursts_owed_q <= bursts_owed_q + 3'(m_axi_arvalid_o && m_axi_arready_i)
          - 3'(m_axi_rvalid_i && m_axi_rlast_i);
      beats_owed_q <= beats_owed_q
          + ((m_axi_arvalid_o && m_axi_arready_i) ? 7'(m_axi_arlen_o) + 7'd1 : 7'd0)
          - 7'(m_axi_rvalid_i);
    end
  end

  a_four_bursts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(bursts_owed_q) + 32'(m_axi_arvalid_o) <= 32'd4);

  a_beat_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid_i |-> beats_owed_q != '0);

  a_run_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {S_IDLE, S_CHECK, S_CRC, S_REPORT} |->
      beats_owed_q == '0 && bursts_owed_q == '0 && !m_axi_arvalid_o && fetch_idle);

  a_image_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == S_DATA && data_beat && beat_end |-> fetch_idle && beats_owed_q == '0);

  a_drain_issues_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == S_DRAIN |=> !m_axi_arvalid_o || $past(
      m_axi_arvalid_o && !m_axi_arready_i
  ));

  a_drain_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == S_DRAIN && beats_owed_q == '0 && !m_axi_arvalid_o |-> ##[1:2] state_q == S_REPORT);

  a_live_group_quiesced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_write_valid_o && table_write_o.table_id == TABLE_COEF &&
      active_mask_i[table_write_o.addr[GROUP_W-1:0]] |-> quiesce_q && write_pass_q && hold_q);

  a_write_inactive_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_write_valid_o && table_write_o.table_id != TABLE_COEF |->
      table_write_o.copy != select_of(active_select_i, table_write_o.table_id));

  a_write_known_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_write_valid_o |-> table_write_o.table_id <= TABLE_PILEUP);

  // loaded bits
  for (genvar c = 0; c < 2; c++) begin : g_loaded
    for (genvar t = 0; t <= TABLE_PILEUP; t++) begin : g_table
      if (t != TABLE_COEF) begin : g_copy
        logic loaded;
        logic active;  // the active epoch reads this copy
        logic started;
        logic matched;
        logic written;

        assign loaded  = select_of(loaded_q[c], 3'(t));
        assign active  = select_of(active_select_i, 3'(t)) == 1'(c);
        assign started = state_q == S_CHECK && check_fault == LOAD_OK && writing &&
            desc_type_q == 3'(t) && !active;
        assign matched = crc_good && writing && desc_type_q == 3'(t) && !active;
        assign written = table_write_valid_o && table_write_o.table_id == 3'(t) &&
            table_write_o.copy == 1'(c);

        // The causes are registered here, because a simulator may sample $past of a
        // combinational term after the edge has updated its inputs.
        logic loaded_q1;
        logic started_q1;
        logic matched_q1;

        always_ff @(posedge clk_i) begin
          loaded_q1  <= loaded;
          started_q1 <= started;
          matched_q1 <= matched;
        end

        a_loaded_set_by_crc :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            loaded && !loaded_q1 |-> matched_q1);

        a_loaded_cleared_at_start :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !loaded && loaded_q1 |-> started_q1);

        // a copy under a write reads as not loaded until its CRC has matched
        a_written_not_loaded :
        assert property (@(posedge clk_i) disable iff (!rst_ni) written |-> !loaded);

        a_active_copy_kept :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            busy_o && $past(busy_o) && loaded_q1 && active |-> loaded);
      end
    end
  end

  a_verify_keeps_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(!writing) && $past(!writing, 2) |-> $stable(loaded_q));

  a_mode_table_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q |-> (!pileup_q || pileup_ready) && !binning_fault);

  a_mode_table_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      error_q && error_code_q == LOAD_ERR_MODE_TABLE |-> (pileup_q && !pileup_ready) || binning_fault);

  a_binning_change_loads_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_q && binning_q != active_binning_q |-> tables_q.air && tables_q.map);

  a_mode_table_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == S_REPORT && fault_q == LOAD_ERR_MODE_TABLE |-> index_q == list_count_q);
`endif

endmodule
