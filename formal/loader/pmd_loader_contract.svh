// Rules of the loader's outputs, proven by the loader harness and assumed by the sequencer harness.

// The including harness declares CONTRACT_ON and CONTRACT_ASSUMED (1 assumes the rules for a free
// loader, 0 asserts them), started_q, and drives the contract_ nets below.

`define PMD_LOADER_RULE(property) \
  if (CONTRACT_ASSUMED) begin \
    assume (property); \
  end else begin \
    assert (property); \
  end

// LOADER INTERFACE
logic contract_start;
logic contract_busy;
logic contract_done;
logic contract_error;
logic contract_lost;
pmd_pkg::pmd_select_t contract_tables;
logic contract_hold_request;
logic contract_hold_granted;
logic contract_write_valid;
pmd_pkg::pmd_table_e contract_write_table;
logic contract_write_copy;
logic [pmd_pkg::group_width(CFG)-1:0] contract_write_index;
pmd_pkg::pmd_select_t contract_select;
logic [2:0] contract_select_bit;  // PILEUP's select sits above MAP's
logic [CFG.GROUPS-1:0] contract_mask;
logic contract_calibrated;

assign contract_select_bit = (contract_write_table == pmd_pkg::TABLE_PILEUP) ? 3'd4 :
    contract_write_table;

// HISTORY
logic busy_q;
logic start_q;
logic done_q;
logic error_q;
logic hold_q;
logic granted_q;  // a grant seen since the hold rose
pmd_pkg::pmd_select_t tables_q;

always_ff @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    busy_q    <= 1'b0;
    start_q   <= 1'b0;
    done_q    <= 1'b0;
    error_q   <= 1'b0;
    hold_q    <= 1'b0;
    granted_q <= 1'b0;
    tables_q  <= '0;
  end else begin
    busy_q    <= contract_busy;
    start_q   <= contract_start;
    done_q    <= contract_done;
    error_q   <= contract_error;
    hold_q    <= contract_hold_request;
    granted_q <= contract_hold_request && (granted_q || contract_hold_granted);
    tables_q  <= contract_tables;
  end
end

logic [CFG.GROUPS-1:0] write_group;

assign write_group = CFG.GROUPS'(1) << contract_write_index;

// RULES
always_comb begin
  if (CONTRACT_ON && rst_ni && started_q) begin
    // a list runs from its start to one result
    if (contract_busy && !busy_q) begin
      `PMD_LOADER_RULE(start_q)
    end
    if (contract_done || contract_error) begin
      `PMD_LOADER_RULE(contract_busy && !(contract_done && contract_error))
    end
    if (done_q || error_q) begin
      `PMD_LOADER_RULE(!contract_busy)
    end
    if (contract_lost) begin
      `PMD_LOADER_RULE(contract_error)
    end

    // the quiesced hold lasts until the result
    if (contract_hold_request) begin
      `PMD_LOADER_RULE(contract_busy)
    end
    if (hold_q && !contract_hold_request) begin
      `PMD_LOADER_RULE(done_q || error_q)
    end

    // the loaded tables change only during a list
    if (contract_tables != tables_q) begin
      `PMD_LOADER_RULE(start_q || (busy_q && !done_q && !error_q))
    end
    if (contract_done && !contract_calibrated) begin
      `PMD_LOADER_RULE(
          contract_tables.rate && contract_tables.air && contract_tables.bad && contract_tables.map)
    end

    // table writes go to the copy that the active epoch does not select
    if (contract_write_valid) begin
      `PMD_LOADER_RULE(contract_busy && !contract_done && !contract_error)
      `PMD_LOADER_RULE(contract_write_table <= pmd_pkg::TABLE_PILEUP)
      if (contract_write_table != pmd_pkg::TABLE_COEF) begin
        `PMD_LOADER_RULE(contract_write_copy != contract_select[contract_select_bit])
      end
    end

    // a group of the active map is written only after the quiesced grant
    if (contract_write_valid && contract_write_table == pmd_pkg::TABLE_COEF &&
        (write_group & contract_mask) != '0) begin
      `PMD_LOADER_RULE(contract_hold_request && granted_q)
    end
  end
end

`undef PMD_LOADER_RULE
