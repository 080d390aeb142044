rtl/pmd_pkg.sv
rtl/pmd_crc32.sv
rtl/pmd_cal_fetch.sv
rtl/pmd_cal_groups.sv
rtl/pmd_cal_sink.sv
rtl/pmd_cal_loader.sv
dv/unit/cal_loader/tb_cal_loader.sv
