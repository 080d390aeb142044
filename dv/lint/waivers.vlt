`verilator_config

// The synchronized reset drives the asynchronous resets of the flops and also s_apb_pready, and
// assertions read it in disable iff, which Verilator counts as a synchronous use of the same net.
lint_off -rule SYNCASYNCNET -file "*rtl/pmd_top.sv" -match "*s_apb_pready*"

// The synchronized reset also holds m_axi_rready low in reset, for the same reason as above.
lint_off -rule SYNCASYNCNET -file "*rtl/pmd_top.sv" -match "*m_axi_rready*"


// The rate corrector's and the Horner lane's own SUM_W and GAIN_SHIFT size their sums and the
// rate gain. The package constants of the same names belong to charge sharing and are not meant
// there.
lint_off -rule VARHIDDEN -file "*rtl/pmd_rate_corr.sv" -match "*'SUM_W'*"
lint_off -rule VARHIDDEN -file "*rtl/pmd_rate_corr.sv" -match "*'GAIN_SHIFT'*"
lint_off -rule VARHIDDEN -file "*rtl/pmd_horner_lane.sv" -match "*'SUM_W'*"
