pmd_pkg.sv
pmd_ram_1p.sv
pmd_ram_1r1w.sv
pmd_rotator.sv
pmd_rate_corr.sv
pmd_neighbour.sv
pmd_log_table.sv
pmd_log_unit.sv
pmd_air_drift.sv
pmd_log_norm.sv
pmd_coef_store.sv
pmd_table_copy_units.sv
