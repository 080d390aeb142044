rtl/pmd_pkg.sv
rtl/pmd_compress.sv
dv/unit/compress/tb_compress.sv
