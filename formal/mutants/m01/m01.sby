[tasks]
bins2
bins3
bins4

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
bins2: read_slang -D SYNTHESIS -D PMD_BINS=2 pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_mutant.sv pmd_ingress_miter.sv --top pmd_ingress_miter
bins3: read_slang -D SYNTHESIS -D PMD_BINS=3 pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_mutant.sv pmd_ingress_miter.sv --top pmd_ingress_miter
bins4: read_slang -D SYNTHESIS -D PMD_BINS=4 pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_mutant.sv pmd_ingress_miter.sv --top pmd_ingress_miter
prep -top pmd_ingress_miter

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_fifo.sv
rtl/pmd_ingress.sv
rtl/pmd_ingress_mutant.sv
pmd_ingress_env.svh
pmd_ingress_miter.sv
