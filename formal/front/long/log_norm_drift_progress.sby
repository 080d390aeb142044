[tasks]
prove_off prove
prove_on prove
prove_change prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
prove_off: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_log_table.sv pmd_log_unit.sv pmd_ram_1p.sv pmd_air_drift.sv pmd_log_norm.sv pmd_stage_progress_formal.sv pmd_log_norm_progress_formal.sv -G STALL_MAX=3 -G CORRECT=0 -G DRIFT=1 --top pmd_log_norm_progress_formal
prove_on: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_log_table.sv pmd_log_unit.sv pmd_ram_1p.sv pmd_air_drift.sv pmd_log_norm.sv pmd_stage_progress_formal.sv pmd_log_norm_progress_formal.sv -G STALL_MAX=3 -G CORRECT=1 -G DRIFT=1 --top pmd_log_norm_progress_formal
prove_change: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_log_table.sv pmd_log_unit.sv pmd_ram_1p.sv pmd_air_drift.sv pmd_log_norm.sv pmd_stage_progress_formal.sv pmd_log_norm_progress_formal.sv -G STALL_MAX=3 -G CORRECT=2 -G CHECKS=1 -G DRIFT=1 --top pmd_log_norm_progress_formal
prep -top pmd_log_norm_progress_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1p.sv
rtl/pmd_air_drift.sv
rtl/pmd_log_norm.sv
rtl/pmd_log_table.sv
rtl/pmd_log_unit.sv
formal/front/pmd_stage_progress_formal.sv
formal/front/pmd_log_norm_progress_formal.sv
