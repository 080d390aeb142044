[tasks]
prove_off prove
prove_on prove
prove_change prove
cover_off cover
cover_on cover
cover_change cover

[options]
prove: mode prove
cover: mode cover
cover_off: depth 30
cover_on: depth 40
cover_change: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove_off: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_ram_1r1w.sv pmd_rate_corr.sv pmd_stage_progress_formal.sv pmd_rate_corr_progress_formal.sv -G STALL_MAX=3 -G PILEUP=0 --top pmd_rate_corr_progress_formal
cover_off: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_ram_1r1w.sv pmd_rate_corr.sv pmd_stage_progress_formal.sv pmd_rate_corr_progress_formal.sv -G STALL_MAX=3 -G PILEUP=0 --top pmd_rate_corr_progress_formal
prove_on: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_ram_1r1w.sv pmd_rate_corr.sv pmd_stage_progress_formal.sv pmd_rate_corr_progress_formal.sv -G STALL_MAX=3 -G PILEUP=1 --top pmd_rate_corr_progress_formal
prove_change: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_ram_1r1w.sv pmd_rate_corr.sv pmd_stage_progress_formal.sv pmd_rate_corr_progress_formal.sv -G STALL_MAX=3 -G PILEUP=2 -G CHECKS=5 --top pmd_rate_corr_progress_formal
cover_on: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_ram_1r1w.sv pmd_rate_corr.sv pmd_stage_progress_formal.sv pmd_rate_corr_progress_formal.sv -G STALL_MAX=3 -G PILEUP=1 --top pmd_rate_corr_progress_formal
cover_change: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_ram_1r1w.sv pmd_rate_corr.sv pmd_stage_progress_formal.sv pmd_rate_corr_progress_formal.sv -G STALL_MAX=3 -G PILEUP=2 --top pmd_rate_corr_progress_formal
prep -top pmd_rate_corr_progress_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1r1w.sv
rtl/pmd_rate_corr.sv
formal/front/pmd_stage_progress_formal.sv
formal/front/pmd_rate_corr_progress_formal.sv
