rtl/pmd_pkg.sv
rtl/pmd_ram_1p.sv
rtl/pmd_ram_1r1w.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
dv/unit/ingress/tb_ram_wrappers.sv
