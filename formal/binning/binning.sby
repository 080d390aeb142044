[tasks]
order prove
members prove
progress prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 -G CHECKS=3'b001 --top pmd_binning_flow_formal
members: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 -G CHECKS=3'b010 --top pmd_binning_flow_formal
progress: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 -G CHECKS=3'b100 --top pmd_binning_flow_formal
cover: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 --top pmd_binning_flow_formal
prep -top pmd_binning_flow_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1p.sv
rtl/pmd_fifo.sv
rtl/pmd_binning.sv
formal/binning/pmd_binning_flow_formal.sv
