[tasks]
order pdr
stream induction assumed
rice induction waits
progress pdr
stall pdr
cover reached
cover_ready reached

[options]
pdr: mode prove
induction: mode prove
induction: depth 4
reached: mode cover
reached: depth 30

[engines]
pdr: abc pdr
induction: smtbmc bitwuzla
reached: smtbmc yices

[script]
order: read_slang -U SYNTHESIS -D PMD_MATERIALS=3 -D PMD_PIXELS_MAX=64 pmd_pkg.sv pmd_compress.sv pmd_compress_formal.sv -G CHECKS=4'b0001 --top pmd_compress_formal
stream: read_slang -U SYNTHESIS -D PMD_MATERIALS=3 -D PMD_PIXELS_MAX=64 pmd_pkg.sv pmd_compress.sv pmd_compress_formal.sv -G CHECKS=4'b0011 --top pmd_compress_formal
rice: read_slang -U SYNTHESIS -D PMD_MATERIALS=3 -D PMD_PIXELS_MAX=64 pmd_pkg.sv pmd_compress.sv pmd_compress_formal.sv -G CHECKS=4'b0111 --top pmd_compress_formal
progress: read_slang -U SYNTHESIS -D PMD_MATERIALS=3 -D PMD_PIXELS_MAX=64 pmd_pkg.sv pmd_compress.sv pmd_compress_formal.sv -G CHECKS=4'b1000 -G READY_ALWAYS=1 --top pmd_compress_formal
stall: read_slang -U SYNTHESIS -D PMD_MATERIALS=3 -D PMD_PIXELS_MAX=64 pmd_pkg.sv pmd_compress.sv pmd_compress_formal.sv -G CHECKS=4'b1000 --top pmd_compress_formal
cover: read_slang -U SYNTHESIS -D PMD_MATERIALS=3 -D PMD_PIXELS_MAX=64 pmd_pkg.sv pmd_compress.sv pmd_compress_formal.sv -G CHECKS=4'b0000 --top pmd_compress_formal
cover_ready: read_slang -U SYNTHESIS -D PMD_MATERIALS=3 -D PMD_PIXELS_MAX=64 pmd_pkg.sv pmd_compress.sv pmd_compress_formal.sv -G CHECKS=4'b1000 -G READY_ALWAYS=1 --top pmd_compress_formal
prep -top pmd_compress_formal
# The order and rice tasks prove the assertions of pmd_compress at the same size and under the
# same environment, so the stream tasks take them as assumptions.
assumed: chformal -assert2assume pmd_compress_formal/u_compress.a_*
# The wait counter of a_pixel_wait is not bounded by the induction helpers, so the rice task takes
# it as an assumption. The order and stall tasks prove it by pdr at the same size.
waits: chformal -assert2assume pmd_compress_formal/u_compress.a_pixel_wait

[files]
rtl/pmd_pkg.sv
rtl/pmd_compress.sv
formal/compress/pmd_compress_env.svh
formal/compress/pmd_compress_formal.sv
