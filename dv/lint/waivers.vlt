`verilator_config

// The synchronized reset drives the asynchronous resets of the flops and also s_apb_pready, and
// assertions read it in disable iff, which Verilator counts as a synchronous use of the same net.
lint_off -rule SYNCASYNCNET -file "*rtl/pmd_top.sv" -match "*s_apb_pready*"

// The synchronized reset also holds m_axi_rready low in reset, for the same reason as above.
lint_off -rule SYNCASYNCNET -file "*rtl/pmd_top.sv" -match "*m_axi_rready*"
