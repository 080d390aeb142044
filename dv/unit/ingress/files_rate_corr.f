+incdir+dv/unit
rtl/pmd_pkg.sv
rtl/pmd_ram_1r1w.sv
rtl/pmd_progress_check.sv
rtl/pmd_rate_corr.sv
dv/unit/ingress/tb_rate_corr.sv
