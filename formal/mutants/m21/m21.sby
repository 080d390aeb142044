[tasks]
bins4
bins6

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
bins4: read_slang -D SYNTHESIS -D PMD_BINS=4 pmd_pkg.sv pmd_ram_1r1w.sv pmd_rate_corr.sv pmd_rate_corr_mutant.sv pmd_rate_corr_miter.sv --top pmd_rate_corr_miter
bins6: read_slang -D SYNTHESIS -D PMD_BINS=6 pmd_pkg.sv pmd_ram_1r1w.sv pmd_rate_corr.sv pmd_rate_corr_mutant.sv pmd_rate_corr_miter.sv --top pmd_rate_corr_miter
prep -top pmd_rate_corr_miter

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1r1w.sv
rtl/pmd_rate_corr.sv
rtl/pmd_rate_corr_mutant.sv
pmd_rate_corr_miter.sv
