[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DPMD_LANES=8 -DFORMAL pmd_pkg.sv pmd_rotator.sv pmd_rotator_check.sv --top pmd_rotator_check
prep -top pmd_rotator_check

[files]
rtl/pmd_pkg.sv
rtl/pmd_rotator.sv
formal/rotator/pmd_rotator_check.sv
