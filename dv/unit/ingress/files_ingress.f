+incdir+dv/unit
rtl/pmd_pkg.sv
rtl/pmd_fifo.sv
rtl/pmd_ingress.sv
dv/unit/ingress/tb_ingress.sv
