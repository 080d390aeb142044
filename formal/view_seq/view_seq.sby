[tasks]
prove
cover
loader

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24
loader: mode prove
loader: depth 1

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
loader: smtbmc bitwuzla

[script]
~loader: read_slang -D SYNTHESIS -D PMD_GROUPS=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_view_seq.sv pmd_view_seq_formal.sv --top pmd_view_seq_formal
~loader: prep -top pmd_view_seq_formal
loader: read_slang -D SYNTHESIS -D PMD_GROUPS=4 -D PMD_PIXELS_MAX=256 -G SEQUENCER=1 pmd_pkg.sv pmd_crc32_free.sv pmd_cal_fetch.sv pmd_cal_groups.sv pmd_cal_sink.sv pmd_cal_loader.sv pmd_view_seq.sv pmd_axi_slave_formal.sv pmd_view_seq_formal.sv pmd_cal_loader_formal.sv --top pmd_cal_loader_formal
loader: prep -top pmd_cal_loader_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_view_seq.sv
formal/view_seq/pmd_view_seq_formal.sv
formal/loader/pmd_loader_contract.svh
loader: rtl/pmd_cal_fetch.sv
loader: rtl/pmd_cal_groups.sv
loader: rtl/pmd_cal_sink.sv
loader: rtl/pmd_cal_loader.sv
loader: formal/loader/pmd_crc32_free.sv
loader: formal/loader/pmd_axi_slave_formal.sv
loader: formal/loader/pmd_cal_loader_formal.sv
loader: rtl/pmd_payload.svh
