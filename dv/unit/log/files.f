rtl/pmd_pkg.sv
rtl/pmd_log_table.sv
rtl/pmd_log_unit.sv
dv/unit/log/tb_log_unit.sv
