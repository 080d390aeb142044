[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_ram_1r1w.sv pmd_rate_corr.sv pmd_stage_progress_formal.sv pmd_rate_corr_progress_formal.sv -G STALL_MAX=3 -G PILEUP=2 --top pmd_rate_corr_progress_formal
prep -top pmd_rate_corr_progress_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1r1w.sv
rtl/pmd_rate_corr.sv
formal/front/pmd_stage_progress_formal.sv
formal/front/pmd_rate_corr_progress_formal.sv
