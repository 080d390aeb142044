[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS pmd_pkg.sv pmd_rate_corr.sv pmd_rate_corr_mutant.sv pmd_rate_corr_miter.sv --top pmd_rate_corr_miter
prep -top pmd_rate_corr_miter

[files]
rtl/pmd_pkg.sv
rtl/pmd_rate_corr.sv
rtl/pmd_rate_corr_mutant.sv
pmd_rate_corr_miter.sv
