[tasks]
order
members
latency

[options]
mode prove
order: depth 2
members: depth 2
latency: depth 26

[engines]
smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=3'b001 --top pmd_binning_queue_formal
members: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=3'b010 --top pmd_binning_queue_formal
latency: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=3'b100 --top pmd_binning_queue_formal
prep -top pmd_binning_queue_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1p.sv
rtl/pmd_fifo.sv
rtl/pmd_binning.sv
formal/binning/pmd_binning_queue_formal.sv
