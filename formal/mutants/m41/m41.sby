[tasks]
bins2
bins4

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
bins2: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_PIXELS_MAX=64 pmd_pkg.sv pmd_log_table.sv pmd_ram_1p.sv pmd_log_unit.sv pmd_log_unit_mutant.sv pmd_air_drift.sv pmd_log_norm.sv pmd_log_norm_mutant.sv pmd_log_norm_miter.sv --top pmd_log_norm_miter
bins4: read_slang -D SYNTHESIS -D PMD_BINS=4 -D PMD_PIXELS_MAX=64 pmd_pkg.sv pmd_log_table.sv pmd_ram_1p.sv pmd_log_unit.sv pmd_log_unit_mutant.sv pmd_air_drift.sv pmd_log_norm.sv pmd_log_norm_mutant.sv pmd_log_norm_miter.sv --top pmd_log_norm_miter
prep -top pmd_log_norm_miter
# The log table becomes logic, because the words of a ROM would be free state in the induction step.
memory_map -rom-only

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_log_table.sv
rtl/pmd_ram_1p.sv
rtl/pmd_log_unit.sv
rtl/pmd_log_unit_mutant.sv
rtl/pmd_air_drift.sv
rtl/pmd_log_norm.sv
rtl/pmd_log_norm_mutant.sv
pmd_log_norm_miter.sv
