rtl/pmd_pkg.sv
rtl/pmd_ram_1p.sv
rtl/pmd_ram_1r1w.sv
rtl/pmd_fifo.sv
rtl/pmd_progress_check.sv
rtl/pmd_neighbour.sv
rtl/pmd_binning.sv
dv/unit/neighbour/tb_neighbour.sv
