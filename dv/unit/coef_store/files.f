rtl/pmd_pkg.sv
rtl/pmd_ram_1p.sv
rtl/pmd_ram_1r1w.sv
rtl/pmd_rotator.sv
rtl/pmd_coef_store.sv
dv/unit/coef_store/tb_coef_store.sv
