[tasks]
bmc_off bmc
bmc_change bmc
cover

[options]
bmc: mode bmc
bmc: depth 17
cover: mode cover
cover: depth 30

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
bmc_off: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_log_table.sv pmd_log_unit.sv pmd_ram_1p.sv pmd_air_drift.sv pmd_log_norm.sv pmd_stage_progress_formal.sv pmd_log_norm_drift_formal.sv -G STALL_MAX=3 -G CORRECT=0 --top pmd_log_norm_drift_formal
~bmc_off: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_log_table.sv pmd_log_unit.sv pmd_ram_1p.sv pmd_air_drift.sv pmd_log_norm.sv pmd_stage_progress_formal.sv pmd_log_norm_drift_formal.sv -G STALL_MAX=3 -G CORRECT=2 --top pmd_log_norm_drift_formal
prep -top pmd_log_norm_drift_formal
cover: chformal -cover -remove a:src=*pmd_stage_progress_formal.sv*

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1p.sv
rtl/pmd_air_drift.sv
rtl/pmd_log_norm.sv
rtl/pmd_log_table.sv
rtl/pmd_log_unit.sv
formal/front/pmd_stage_progress_formal.sv
formal/front/pmd_log_norm_drift_formal.sv
