rtl/pmd_pkg.sv
rtl/pmd_ram_1p.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_2048x39.sv
dv/unit/ram_tiling/tb_ram_tiling.sv
