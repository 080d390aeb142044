// Formal harness: the calibration loader against a legal AXI slave, alone or with the view sequencer.
module pmd_cal_loader_formal
  import pmd_pkg::*;
#(
    parameter pmd_cfg_t CFG = PMD_CFG_DEFAULT,
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned ID_W = 4,
    parameter bit SEQUENCER = 1'b0  // drive the list requests from the view sequencer
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the environment
    input logic                         start_wanted_i,
    input logic        [          63:0] desc_base_i,
    input logic        [           7:0] desc_count_i,
    input logic        [  DEGREE_W-1:0] degree_i,
    input logic                         quiesce_i,
    input logic                         pileup_i,
    input logic                         binning_i,
    input logic                         active_binning_i,
    input pmd_select_t                  active_select_i,
    input logic        [CFG.GROUPS-1:0] active_mask_i,
    input logic                         calibrated_i,
    input logic                         hold_granted_wanted_i,
    input logic                         arready_i,
    input logic                         rvalid_wanted_i,
    input logic        [AXI_DATA_W-1:0] rdata_i,
    input logic        [           1:0] rresp_i,

    // free choices of the register file and the pipeline, with the sequencer
    input logic                                              load_request_i,
    input pmd_params_t                                       staged_params_i,
    input logic        [ CFG.MATERIALS-1:0][OUT_SHIFT_W-1:0] staged_out_shift_i,
    input logic                                              staged_gains_i,
    input logic                                              header_wanted_i,
    input logic                                              pixel_in_wanted_i,
    input logic                                              pixel_last_i,
    input logic                                              pixel_out_wanted_i,
    input logic                                              pixel_out_epoch_i,
    input logic                                              pixel_merge_wanted_i,
    input logic                                              pixel_merge_epoch_i,
    input logic signed [FLIGHT_DELTA_W-1:0]                  pixel_merge_delta_i
);

  localparam int unsigned OUTSTANDING = 4;
  localparam int unsigned RUN_W = 10;  // beats of the longest image, with a spare bit

  // loader states, in the order of its state type
  localparam logic [3:0] S_IDLE = 4'd0;
  localparam logic [3:0] S_DESC_ISSUE = 4'd1;
  localparam logic [3:0] S_DESC_WAIT = 4'd2;
  localparam logic [3:0] S_CHECK = 4'd3;
  localparam logic [3:0] S_DATA = 4'd4;
  localparam logic [3:0] S_CRC = 4'd5;
  localparam logic [3:0] S_END = 4'd6;
  localparam logic [3:0] S_FINAL = 4'd7;
  localparam logic [3:0] S_HOLD = 4'd8;
  localparam logic [3:0] S_DRAIN = 4'd9;
  localparam logic [3:0] S_REPORT = 4'd10;

  // SIZES AND PAYLOADS
  `include "pmd_payload.svh"

  // DESIGN UNDER PROOF
  logic            [      ID_W-1:0] arid;
  logic            [    ADDR_W-1:0] araddr;
  logic            [           7:0] arlen;
  logic            [           2:0] arsize;
  logic            [           1:0] arburst;
  logic            [           3:0] arcache;
  logic            [           2:0] arprot;
  logic                             arvalid;
  logic                             rvalid;
  logic                             rlast;
  logic                             rready;
  logic                             start;
  pmd_select_t                      select;
  logic            [CFG.GROUPS-1:0] mask;
  logic                             calibrated;
  logic                             hold_request;
  logic                             hold_granted;
  logic                             busy;
  logic                             active_binning;
  // list results are outside this proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             write_valid;
  table_write_t                     write;
  logic                             done;
  logic                             error;
  pmd_load_error_e                  error_code;
  logic            [           7:0] error_index;
  logic                             lost;
  pmd_select_t                      tables;
  logic                             map_mask_valid;
  logic            [CFG.GROUPS-1:0] map_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  pmd_select_t     [           1:0] loaded;

  pmd_cal_loader #(
      .CFG          (CFG),
      .ADDR_W       (ADDR_W),
      .ID_W         (ID_W),
      .table_write_t(table_write_t)
  ) u_loader (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .m_axi_arid_o       (arid),
      .m_axi_araddr_o     (araddr),
      .m_axi_arlen_o      (arlen),
      .m_axi_arsize_o     (arsize),
      .m_axi_arburst_o    (arburst),
      .m_axi_arcache_o    (arcache),
      .m_axi_arprot_o     (arprot),
      .m_axi_arvalid_o    (arvalid),
      .m_axi_arready_i    (arready_i),
      .m_axi_rid_i        ('0),
      .m_axi_rdata_i      (rdata_i),
      .m_axi_rresp_i      (rresp_i),
      .m_axi_rlast_i      (rlast),
      .m_axi_rvalid_i     (rvalid),
      .m_axi_rready_o     (rready),
      .start_i            (start),
      .desc_base_i        (desc_base_i),
      .desc_count_i       (desc_count_i),
      .degree_i           (degree_i),
      .pileup_i           (pileup_i),
      .binning_i          (binning_i),
      .active_binning_i   (active_binning),
      .quiesce_i          (quiesce_i),
      .active_select_i    (select),
      .active_mask_i      (mask),
      .calibrated_i       (calibrated),
      .hold_request_o     (hold_request),
      .hold_granted_i     (hold_granted),
      .table_write_valid_o(write_valid),
      .table_write_o      (write),
      .busy_o             (busy),
      .done_o             (done),
      .error_o            (error),
      .error_code_o       (error_code),
      .error_index_o      (error_index),
      .lost_o             (lost),
      .tables_o           (tables),
      .map_mask_valid_o   (map_mask_valid),
      .map_mask_o         (map_mask),
      .loaded_o           (loaded)
  );

  // AXI SLAVE
  logic                             ar_take;
  logic [$clog2(OUTSTANDING+1)-1:0] bursts;
  logic [                      8:0] owed;
  logic                             overflow;

  assign ar_take = arvalid && arready_i;

  pmd_axi_slave_formal #(
      .DEPTH(OUTSTANDING)
  ) u_slave (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ar_take_i      (ar_take),
      .ar_len_i       (arlen),
      .rvalid_wanted_i(rvalid_wanted_i),
      .rvalid_o       (rvalid),
      .rlast_o        (rlast),
      .bursts_o       (bursts),
      .owed_o         (owed),
      .overflow_o     (overflow)
  );

  // ENVIRONMENT
  // The solver takes this initial value as the first state, to hold reset in step 0.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (degree_i >= DEGREE_W'(1) && degree_i <= DEGREE_W'(CFG.MAX_DEGREE));
  end

  // The sequencer starts a list only while the loader is idle, and changes the active
  // record and CALIBRATED only between lists. Without the sequencer these rules are
  // assumed, and with it they are among its proven properties.
  pmd_select_t                  select_q;
  logic        [CFG.GROUPS-1:0] mask_q;
  logic                         calibrated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q     <= '0;
      mask_q       <= '0;
      calibrated_q <= 1'b0;
    end else if (!busy) begin
      select_q     <= active_select_i;
      mask_q       <= active_mask_i;
      calibrated_q <= calibrated_i;
    end
  end

  if (SEQUENCER) begin : g_sequencer
    pmd_view_seq_formal #(
        .CFG            (CFG),
        .LOADER_CONTRACT(1'b0)
    ) u_sequencer (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .load_request_i      (load_request_i),
        .staged_params_i     (staged_params_i),
        .staged_out_shift_i  (staged_out_shift_i),
        .staged_gains_i      (staged_gains_i),
        .busy_i              (busy),
        .done_i              (done),
        .error_i             (error),
        .lost_i              (lost),
        .tables_i            (tables),
        .map_mask_i          (map_mask),
        .hold_request_i      (hold_request),
        .write_valid_i       (write_valid),
        .write_table_i       (write.table_id),
        .write_copy_i        (write.copy),
        .write_group_i       (write.addr[group_width(CFG)-1:0]),
        .header_wanted_i     (header_wanted_i),
        .pixel_in_wanted_i   (pixel_in_wanted_i),
        .pixel_last_i        (pixel_last_i),
        .pixel_out_wanted_i  (pixel_out_wanted_i),
        .pixel_out_epoch_i   (pixel_out_epoch_i),
        .pixel_merge_wanted_i(pixel_merge_wanted_i),
        .pixel_merge_epoch_i (pixel_merge_epoch_i),
        .pixel_merge_delta_i (pixel_merge_delta_i),
        .start_o             (start),
        .active_select_o     (select),
        .active_mask_o       (mask),
        .calibrated_o        (calibrated),
        .hold_granted_o      (hold_granted)
    );
  end else begin : g_free
    assign start        = start_wanted_i && !busy;
    assign select       = busy ? select_q : active_select_i;
    assign mask         = busy ? mask_q : active_mask_i;
    assign calibrated   = busy ? calibrated_q : calibrated_i;
    assign hold_granted = hold_granted_wanted_i && hold_request;
  end

  if (SEQUENCER) begin : g_active_binning
    assign active_binning =
        g_sequencer.u_sequencer.params[g_sequencer.u_sequencer.active_epoch].modes[MODE_BINNING];
  end else begin : g_free_binning
    assign active_binning = active_binning_i;
  end

  // RUN BOOKKEEPING
  // A run is one fetch of the loader: a descriptor, or the image that it names.
  logic [3:0] state;
  logic       run_start;
  logic       beat_valid;  // beat register of the loader
  logic       beat_last;

  assign state      = 4'(u_loader.state_q);
  assign run_start  = u_loader.fetch_start;
  assign beat_valid = u_loader.beat_valid_q;
  assign beat_last  = u_loader.beat_last_q;

  logic              run_table_q;
  logic [ RUN_W-1:0] requested_q;
  logic [ RUN_W-1:0] issued_q;
  logic [ RUN_W-1:0] received_q;
  logic [       3:0] state_q;
  logic              arvalid_q;
  logic              ar_take_q;
  logic [ADDR_W-1:0] araddr_q;
  logic [       7:0] arlen_q;
  logic [       1:0] drain_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_table_q  <= 1'b0;
      requested_q  <= '0;
      issued_q     <= '0;
      received_q   <= '0;
      state_q      <= S_IDLE;
      arvalid_q    <= 1'b0;
      ar_take_q    <= 1'b0;
      araddr_q     <= '0;
      arlen_q      <= '0;
      drain_wait_q <= '0;
    end else begin
      if (run_start) begin
        run_table_q <= state == S_DATA;
        requested_q <= RUN_W'(u_loader.fetch_beats);
        issued_q    <= '0;
        received_q  <= '0;
      end else begin
        if (ar_take) begin
          issued_q <= issued_q + RUN_W'(arlen) + 1'b1;
        end
        if (rvalid) begin
          received_q <= received_q + 1'b1;
        end
      end
      state_q   <= state;
      arvalid_q <= arvalid;
      ar_take_q <= ar_take;
      araddr_q  <= araddr;
      arlen_q   <= arlen;
      if (state == S_DRAIN && bursts == '0 && !arvalid) begin
        drain_wait_q <= drain_wait_q + 1'b1;
      end else begin
        drain_wait_q <= '0;
      end
    end
  end

  // PROPERTIES
  logic        pileup_copy;  // the PILEUP copy that the new epoch selects
  logic        pileup_ready;
  logic        verify_pass;

  assign verify_pass  = u_loader.quiesce_q && !u_loader.write_pass_q;
  assign pileup_copy  = select.pileup ^ tables.pileup;
  assign pileup_ready = loaded[pileup_copy].pileup || (tables.pileup && verify_pass);

  // a list that changes the binning enable must load AIR and MAP, verified or written
  logic binning_refused;
  logic mode_refused;

  assign binning_refused = (u_loader.binning_q != u_loader.active_binning_q) &&
      !(tables.air && tables.map);
  assign mode_refused = (u_loader.pileup_q && !pileup_ready) || binning_refused;

  logic        quiet;
  logic        idle;
  logic        in_run;
  logic [31:0] presented;  // beats of the AR on the bus

  assign quiet     = (bursts == '0) && (owed == '0) && !arvalid;
  assign idle      = quiet && u_loader.fetch_idle;
  assign in_run    = (state == S_DESC_WAIT) || (state == S_DATA) || (state == S_DRAIN);
  assign presented = arvalid ? 32'(arlen) + 32'd1 : 32'd0;

  always_comb begin
    if (rst_ni && started_q) begin
      // bursts outstanding, counted from ARVALID
      assert (32'(bursts) + 32'(arvalid) <= OUTSTANDING);
      assert (!overflow);

      // address channel
      assert (rready);
      if (arvalid) begin
        assert (arid == '0 && arsize == 3'd3 && arburst == 2'b01);
        assert (arcache == 4'b0011 && arprot == 3'b000);
        assert (araddr[2:0] == 3'b000);
        assert (arlen <= 8'd15);
        assert ({1'b0, araddr[11:3]} + 10'(arlen) + 10'd1 <= 10'd512);
      end
      if (arvalid_q && !ar_take_q) begin
        assert (arvalid && araddr == araddr_q && arlen == arlen_q);
      end

      // beats arrive and are taken only during a run or its drain
      if (rvalid || beat_valid) begin
        assert (in_run);
      end

      // a run asks for exactly its beats, and every AR is answered in full
      assert (32'(issued_q) + presented + 32'(u_loader.u_fetch.remaining_q) <= 32'(requested_q));
      assert (32'(received_q) + 32'(owed) == 32'(issued_q));

      // a descriptor is one four-beat burst
      if (state == S_CHECK) begin
        assert (idle && !beat_valid && !run_table_q);
        assert (requested_q == RUN_W'(4) && issued_q == RUN_W'(4) && received_q == RUN_W'(4));
      end

      // an image ends with all its beats in and nothing outstanding
      if (state == S_CRC) begin
        assert (idle && !beat_valid && run_table_q);
        assert (issued_q == requested_q && received_q == requested_q);
      end

      // nothing is outstanding outside a run
      if (!in_run) begin
        assert (idle);
      end

      // the drain issues nothing and ends once the owed beats are in
      if (state_q == S_DRAIN) begin
        assert (!(arvalid && (!arvalid_q || ar_take_q)));
      end
      if (state_q == S_DRAIN && state != S_DRAIN) begin
        assert (state == S_REPORT && quiet);
      end
      assert (drain_wait_q <= 2'd2);

      // a list with pile-up on ends well exactly when the PILEUP copy of the new epoch is
      // loaded, or in the verify pass has matched its CRC
      if (done) begin
        assert (!mode_refused);
      end
      if (error && error_code == LOAD_ERR_MODE_TABLE) begin
        assert (mode_refused);
      end
    end
  end

  // HELPER INVARIANTS
  // They make the properties above inductive.
  logic [RUN_W-1:0] index_span;  // one above the largest beat index of the loader

  assign index_span = RUN_W'({1'b1, u_loader.last_index_q ^ u_loader.last_index_q});

  // The last index wraps to all ones for a zero length, which the LENGTH check refuses.
  function automatic logic last_index_matches(logic [RUN_W-1:0] last_index, logic [RUN_W-1:0] beats,
                                              logic [RUN_W-1:0] span);
    return 32'(last_index) + 32'd1 == ((beats == '0) ? 32'(span) : 32'(beats));
  endfunction

  logic [1:0] head;
  logic [3:0] head_length;

  assign head        = u_slave.head_q;
  assign head_length = u_slave.length_q[head];

  always_comb begin
    if (rst_ni && started_q) begin
      // slave queue
      assert (u_slave.tail_q == 2'(head + 2'(bursts)));
      assert (bursts != '0 || u_slave.beat_q == '0);
      assert (bursts == '0 || u_slave.beat_q <= head_length);

      // fetch engine against the slave
      assert (32'(u_loader.u_fetch.outstanding_q) == 32'(bursts) + 32'(arvalid));
      if (arvalid) begin
        assert (u_loader.u_fetch.beats_q != '0 && u_loader.u_fetch.beats_q <= 5'd16);
      end
      if (u_loader.u_fetch.remaining_q != '0 || u_loader.u_fetch.outstanding_q != '0) begin
        assert (in_run);
      end
      if (run_start) begin
        assert (state == S_DESC_WAIT || state == S_DATA);
        assert (u_loader.fetch_table_q == (state == S_DATA));
        assert (u_loader.fetch_idle && !arvalid && !beat_valid && !u_loader.u_fetch.fresh_q);
      end
      if (u_loader.u_fetch.fresh_q) begin
        assert (state == S_DESC_WAIT || state == S_DATA);
        assert (u_loader.u_fetch.outstanding_q == '0 && !arvalid);
        assert (32'(u_loader.u_fetch.remaining_q) == 32'(requested_q));
        assert (issued_q == '0 && received_q == '0);
      end
      if (state == S_DRAIN && state_q == S_DRAIN) begin
        assert (u_loader.u_fetch.remaining_q == '0);
      end
      if (drain_wait_q != '0) begin
        assert (state_q == S_DRAIN);
      end
      if (drain_wait_q == 2'd2) begin
        assert (state != S_DRAIN);
      end
      if (state == S_DRAIN) begin
        assert (u_loader.fault_q == LOAD_ERR_AXI || u_loader.fault_q == LOAD_ERR_MAP_ENTRY);
      end

      // MODE_TABLE
      if (state == S_REPORT && u_loader.fault_q == LOAD_ERR_MODE_TABLE) begin
        assert (mode_refused);
      end

      // descriptor run
      if (state == S_DESC_WAIT && !run_start) begin
        assert (!run_table_q && requested_q == RUN_W'(4));
        assert (issued_q == '0 || issued_q == RUN_W'(4));
        assert (!arvalid || arlen == 8'd3);
        assert (u_loader.u_fetch.offset_q[1:0] == 2'b00);
        if (issued_q == '0) begin
          assert (bursts == '0 && received_q == '0 && !beat_valid);
          assert ((arvalid && u_loader.u_fetch.remaining_q == '0)
              || (!arvalid && 32'(u_loader.u_fetch.remaining_q) == 32'd4));
        end else begin
          assert (u_loader.u_fetch.remaining_q == '0 && !arvalid);
          assert ((bursts == 3'd1 && head_length == 4'd3 && 32'(u_slave.beat_q) == 32'(received_q)
              && received_q < RUN_W'(4)) || (bursts == '0 && received_q == RUN_W'(4)));
        end
        if (beat_valid) begin
          assert (received_q != '0 && beat_last == (received_q == RUN_W'(4)));
        end
        if (received_q == RUN_W'(4)) begin
          assert (beat_valid && beat_last);
        end
      end

      // image run
      if (state == S_DATA && run_start) begin
        assert (u_loader.beat_index_q == '0);
        assert (last_index_matches(
            u_loader.last_index_q, RUN_W'(u_loader.fetch_beats), index_span
        ));
      end
      if (state == S_DATA && !run_start) begin
        assert (run_table_q);
        assert (last_index_matches(u_loader.last_index_q, requested_q, index_span));
        assert (32'(issued_q) + presented + 32'(u_loader.u_fetch.remaining_q) == 32'(requested_q));
        assert (RUN_W'(u_loader.beat_index_q) == received_q - RUN_W'(beat_valid));
        assert (received_q <= requested_q);
        if (beat_valid) begin
          assert (received_q != '0);
        end
        if (requested_q != '0 && received_q == requested_q) begin
          assert (beat_valid);
        end
      end
    end
  end

  // CONTRACT WITH THE SEQUENCER
  // The view sequencer proof assumes exactly these rules of the loader's outputs.
  localparam bit CONTRACT_ON = 1'b1;
  localparam bit CONTRACT_ASSUMED = 1'b0;

  `include "pmd_loader_contract.svh"

  assign contract_start        = start;
  assign contract_busy         = busy;
  assign contract_done         = done;
  assign contract_error        = error;
  assign contract_lost         = lost;
  assign contract_tables       = tables;
  assign contract_hold_request = hold_request;
  assign contract_hold_granted = hold_granted;
  assign contract_write_valid  = write_valid;
  assign contract_write_table  = write.table_id;
  assign contract_write_copy   = write.copy;
  assign contract_write_index  = write.addr[group_width(CFG)-1:0];
  assign contract_select       = select;
  assign contract_mask         = mask;
  assign contract_calibrated   = calibrated;

  // both harnesses keep the same grant history
  if (SEQUENCER) begin : g_same_grant
    always_comb begin
      if (rst_ni && started_q) begin
        assert (g_sequencer.u_sequencer.granted_q == granted_q);
      end
    end
  end

  // PILE-UP TABLE OF AN EPOCH
  // With the sequencer, the loader captures the staged DEGREE and MODES.PILEUP that the
  // sequencer captures for the new epoch.
  if (SEQUENCER) begin : g_pileup
    logic              epoch;
    logic              pending;
    logic [1:0]        live;
    pmd_select_t [1:0] records_select;
    pmd_params_t [1:0] records_params;
    logic              next_copy;  // PILEUP copy of the pending commit

    assign epoch          = g_sequencer.u_sequencer.active_epoch;
    assign pending        = g_sequencer.u_sequencer.pending;
    assign live           = g_sequencer.u_sequencer.live;
    assign records_select = g_sequencer.u_sequencer.select;
    assign records_params = g_sequencer.u_sequencer.params;
    assign next_copy      = records_select[epoch].pileup ^ tables.pileup;

    always_comb begin
      assume (staged_params_i.degree == degree_i);
      assume (staged_params_i.modes[MODE_PILEUP] == pileup_i);
      assume (staged_params_i.modes[MODE_BINNING] == binning_i);
    end

    always_comb begin
      if (rst_ni && started_q) begin
        // a commit that enables pile-up installs a loaded PILEUP copy
        if (pending && records_params[!epoch].modes[MODE_PILEUP]) begin
          assert (loaded[next_copy].pileup);
        end

        // a commit that changes the binning enable installs a new AIR and MAP
        if (pending && records_params[!epoch].modes[MODE_BINNING] !=
            records_params[epoch].modes[MODE_BINNING]) begin
          assert (tables.air && tables.map);
        end

        // a list refused for the binning enable leaves both records as they were at its start
        if (g_sequencer.u_sequencer.refused_q && error_code == LOAD_ERR_MODE_TABLE &&
            u_loader.binning_q != u_loader.active_binning_q) begin
          assert (epoch == g_sequencer.u_sequencer.epoch_start_q && !pending &&
              records_select == g_sequencer.u_sequencer.select_start_q &&
              g_sequencer.u_sequencer.group_mask == g_sequencer.u_sequencer.mask_start_q &&
              records_params[epoch] == g_sequencer.u_sequencer.params_start_q);
        end

        // an epoch with pile-up that is active or has pixels in flight reads a loaded copy
        for (int unsigned e = 0; e < 2; e++) begin
          if (live[e] && records_params[e].modes[MODE_PILEUP]) begin
            assert (loaded[records_select[e].pileup].pileup);
          end
        end
      end
    end

    // HELPER INVARIANTS
    always_comb begin
      if (rst_ni && started_q) begin
        if (busy || pending) begin
          assert (u_loader.pileup_q == records_params[!epoch].modes[MODE_PILEUP]);
          assert (u_loader.binning_q == records_params[!epoch].modes[MODE_BINNING]);
          assert (u_loader.active_binning_q == records_params[epoch].modes[MODE_BINNING]);
        end
        if (done) begin
          assert (!verify_pass);
        end
      end
    end
  end

  // CHECK AND SINK INVARIANTS
  // beats of one coefficient group, by degree
  function automatic logic [31:0] group_beats(logic [DEGREE_W-1:0] degree);
    logic [31:0] beats;
    beats = '0;
    for (int unsigned d = 1; d <= CFG.MAX_DEGREE; d++) begin
      if (32'(degree) == d) begin
        beats = 32'((rounds(CFG, d) << $clog2(CFG.LANES)) >> 1);
      end
    end
    return beats;
  endfunction

  logic [CFG.GROUPS-1:0] ones;
  logic [CFG.GROUPS-1:0] range;
  logic [           8:0] range_end;
  logic                  coef_run;
  logic [     RUN_W-1:0] groups_done_q;  // groups finished by the sink in this image

  assign ones      = '1;
  assign range_end = {1'b0, u_loader.desc_first_q} + {1'b0, u_loader.desc_groups_q};
  assign range     = (ones << u_loader.desc_first_q) & ~(ones << range_end);
  assign coef_run  = u_loader.desc_type_q == TABLE_COEF;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      groups_done_q <= '0;
    end else if (state == S_CHECK) begin
      groups_done_q <= '0;
    end else if (u_loader.data_beat && u_loader.u_sink.slot_q == u_loader.slot_last_q) begin
      groups_done_q <= groups_done_q + 1'b1;
    end
  end

  logic checks_settled;  // the check flags follow the descriptor fields
  logic live_settled;

  assign checks_settled = (state == S_CHECK) ||
      (state == S_DESC_WAIT && !run_start && 32'(u_loader.beat_index_q) >= 32'd2);
  assign live_settled = (state == S_CHECK) ||
      (state == S_DESC_WAIT && !run_start && 32'(u_loader.beat_index_q) >= 32'd3);

  always_comb begin
    if (rst_ni && started_q) begin
      assert (state <= S_REPORT);
      if (state != S_IDLE) begin
        assert (u_loader.degree_q >= DEGREE_W'(1) && u_loader.degree_q <= DEGREE_W'(CFG.MAX_DEGREE));
        assert (32'(u_loader.slot_last_q) == (group_beats(u_loader.degree_q) << 1) - 32'd2);
      end
      if (done || error) begin
        assert (state == S_IDLE);
      end
      if (hold_request) begin
        assert (state != S_IDLE || done || error);
      end
      if (state != S_IDLE && u_loader.write_pass_q) begin
        assert (u_loader.quiesce_q && hold_request && granted_q);
      end
      if (state == S_HOLD) begin
        assert (u_loader.quiesce_q && !u_loader.write_pass_q && hold_request);
      end

      // descriptor beats in order
      if (state == S_DESC_WAIT && !run_start) begin
        assert (32'(u_loader.beat_index_q) + 32'(beat_valid) == 32'(received_q));
      end
      if (state == S_DESC_WAIT && run_start) begin
        assert (u_loader.beat_index_q == '0);
      end

      // registered checks
      if (checks_settled) begin
        assert (u_loader.type_error == ((u_loader.desc_type_q > 3'(TABLE_PILEUP)) ||
            u_loader.desc_reserved_q));
        assert (u_loader.group_error == (coef_run && (u_loader.desc_groups_q == '0 ||
            range_end > 9'(CFG.GROUPS))));
        assert (u_loader.length_ok_q == (u_loader.desc_length_q == u_loader.expected_length));
        assert (u_loader.u_groups.range_q == range);
      end
      if (live_settled) begin
        assert (u_loader.live == (coef_run && !u_loader.quiesce_q && (range & mask) != '0));
      end

      // an image that passed its checks
      if (state == S_DATA || state == S_CRC) begin
        assert (u_loader.desc_type_q <= 3'(TABLE_PILEUP));
        assert (u_loader.u_groups.range_q == range);
      end
      if ((state == S_DATA || state == S_CRC) && coef_run) begin
        assert (u_loader.desc_groups_q != '0 && range_end <= 9'(CFG.GROUPS));
        assert (u_loader.desc_length_q == u_loader.coef_length);
        assert (u_loader.quiesce_q || (range & mask) == '0);
      end
      if (state == S_DATA && !run_start && coef_run) begin
        assert (32'(requested_q) == 32'(u_loader.desc_groups_q) * group_beats(u_loader.degree_q));
      end

      // the sink walks the groups of the image in order
      if (state == S_DATA && coef_run) begin
        assert (!u_loader.u_sink.slot_q[0] && u_loader.u_sink.slot_q <= u_loader.slot_last_q);
        assert (32'(u_loader.beat_index_q) == 32'(groups_done_q) * group_beats(
            u_loader.degree_q
        ) + 32'(u_loader.u_sink.slot_q >> 1));
        assert (u_loader.u_sink.group_q == GROUP_W'(32'(u_loader.desc_first_q) + 32'(groups_done_q)));
      end
      if (state == S_DATA && run_start) begin
        assert (groups_done_q == '0 && u_loader.u_sink.slot_q == '0);
      end

      // a write comes from a data beat of the image before it
      if (write_valid) begin
        assert (state == S_DATA || state == S_CRC);
        assert (!u_loader.quiesce_q || u_loader.write_pass_q);
        assert (write.table_id == pmd_table_e'(u_loader.desc_type_q));
        if (write.table_id == TABLE_COEF) begin
          assert ((write_group & range) != '0);
        end
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_ni && started_q) begin
      cover (32'(bursts) == OUTSTANDING);
      cover (state == S_CRC && state_q == S_DATA);
      cover (state == S_DRAIN && bursts == 3'd3);
      cover (state == S_HOLD);
      cover (done);
      cover (write_valid && write.table_id == TABLE_PILEUP);
      cover (error && error_code == LOAD_ERR_MODE_TABLE);
      cover (error && error_code == LOAD_ERR_MODE_TABLE && !u_loader.pileup_q);
    end
  end

endmodule
