rtl/pmd_pkg.sv
rtl/pmd_air_drift.sv
dv/unit/air_drift/tb_air_drift.sv
