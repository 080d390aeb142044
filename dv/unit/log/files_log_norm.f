+incdir+dv/unit
rtl/pmd_pkg.sv
rtl/pmd_log_table.sv
rtl/pmd_ram_1p.sv
rtl/pmd_progress_check.sv
rtl/pmd_log_unit.sv
rtl/pmd_air_drift.sv
rtl/pmd_log_norm.sv
rtl/pmd_badpix.sv
dv/unit/log/tb_log_norm.sv
