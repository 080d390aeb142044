[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D PMD_LANES=4 -D PMD_BINS=2 -D PMD_MATERIALS=1 -D PMD_MAX_DEGREE=2 -D PMD_PIXELS_MAX=256 -D PMD_GROUPS=4 pmd_pkg.sv pmd_out_pack.sv pmd_out_pack_formal.sv --top pmd_out_pack_formal
prep -top pmd_out_pack_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_out_pack.sv
formal/out_pack/pmd_out_pack_formal.sv
