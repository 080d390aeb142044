[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D PMD_LANES=4 -D PMD_BINS=2 -D PMD_MATERIALS=1 -D PMD_MAX_DEGREE=2 -D PMD_PIXELS_MAX=256 -D PMD_GROUPS=4 pmd_pkg.sv pmd_distrib.sv pmd_horner_lane.sv pmd_horner_array.sv pmd_out_pack.sv pmd_credits_formal.sv --top pmd_credits_formal
prep -flatten -top pmd_credits_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_distrib.sv
rtl/pmd_horner_lane.sv
rtl/pmd_horner_array.sv
rtl/pmd_out_pack.sv
formal/credits/pmd_credits_formal.sv
