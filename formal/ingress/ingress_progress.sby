[tasks]
bins2 prove
bins4 prove
default prove
cover_bins2 cover
cover_bins4 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
bins2: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_progress_formal.sv -G STALL_MAX=3 --top pmd_ingress_progress_formal
cover_bins2: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_progress_formal.sv -G STALL_MAX=3 --top pmd_ingress_progress_formal
bins4: read_slang -D SYNTHESIS -D PMD_BINS=4 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_progress_formal.sv -G STALL_MAX=3 --top pmd_ingress_progress_formal
cover_bins4: read_slang -D SYNTHESIS -D PMD_BINS=4 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_progress_formal.sv -G STALL_MAX=3 --top pmd_ingress_progress_formal
default: read_slang -D SYNTHESIS pmd_pkg.sv pmd_fifo.sv pmd_ingress.sv pmd_ingress_progress_formal.sv -G STALL_MAX=3 --top pmd_ingress_progress_formal
prep -top pmd_ingress_progress_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_fifo.sv
rtl/pmd_ingress.sv
formal/ingress/pmd_ingress_env.svh
formal/ingress/pmd_ingress_progress_formal.sv
