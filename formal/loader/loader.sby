[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D PMD_GROUPS=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_crc32_free.sv pmd_cal_fetch.sv pmd_cal_groups.sv pmd_cal_sink.sv pmd_cal_loader.sv pmd_axi_slave_formal.sv pmd_cal_loader_formal.sv --top pmd_cal_loader_formal
prep -top pmd_cal_loader_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_cal_fetch.sv
rtl/pmd_cal_groups.sv
rtl/pmd_cal_sink.sv
rtl/pmd_cal_loader.sv
formal/loader/pmd_crc32_free.sv
formal/loader/pmd_axi_slave_formal.sv
formal/loader/pmd_cal_loader_formal.sv
formal/loader/pmd_loader_contract.svh
