[tasks]
bins2 prove
bins3 prove
bins4 prove
default prove
cover_bins2 cover
cover_bins4 cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
bins2: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_formal.sv --top pmd_ingress_formal
bins3: read_slang -D SYNTHESIS -D PMD_BINS=3 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_formal.sv --top pmd_ingress_formal
bins4: read_slang -D SYNTHESIS -D PMD_BINS=4 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_formal.sv --top pmd_ingress_formal
default: read_slang -D SYNTHESIS pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_formal.sv --top pmd_ingress_formal
cover_bins2: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_formal.sv --top pmd_ingress_formal
cover_bins4: read_slang -D SYNTHESIS -D PMD_BINS=4 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_formal.sv --top pmd_ingress_formal
prep -top pmd_ingress_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_fifo.sv
rtl/pmd_ingress.sv
formal/ingress/pmd_ingress_env.svh
formal/ingress/pmd_ingress_formal.sv
