[tasks]
bins2
bins4
bins6

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
bins2: read_slang -D SYNTHESIS -D PMD_BINS=2 pmd_pkg.sv pmd_cal_sink.sv pmd_cal_sink_mutant.sv pmd_cal_sink_miter.sv --top pmd_cal_sink_miter
bins4: read_slang -D SYNTHESIS -D PMD_BINS=4 pmd_pkg.sv pmd_cal_sink.sv pmd_cal_sink_mutant.sv pmd_cal_sink_miter.sv --top pmd_cal_sink_miter
bins6: read_slang -D SYNTHESIS -D PMD_BINS=6 pmd_pkg.sv pmd_cal_sink.sv pmd_cal_sink_mutant.sv pmd_cal_sink_miter.sv --top pmd_cal_sink_miter
prep -top pmd_cal_sink_miter

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_cal_sink.sv
rtl/pmd_cal_sink_mutant.sv
pmd_cal_sink_miter.sv
