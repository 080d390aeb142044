[tasks]
order
cover

[options]
order: mode bmc
order: depth 14
cover: mode cover
cover: depth 24

[engines]
order: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_ram_1r1w.sv pmd_fifo.sv pmd_neighbour.sv pmd_binning.sv pmd_binning_pair_formal.sv -G STALL_MAX=3 --top pmd_binning_pair_formal
prep -top pmd_binning_pair_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1p.sv
rtl/pmd_ram_1r1w.sv
rtl/pmd_fifo.sv
rtl/pmd_neighbour.sv
rtl/pmd_binning.sv
formal/neighbour/pmd_pixel_env.svh
formal/binning/pmd_binning_pair_formal.sv
