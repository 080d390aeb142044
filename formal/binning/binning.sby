[tasks]
order
members
wait
latency
wait_row8
latency_row8
cover

[options]
wait: mode prove
order: mode bmc
members: mode bmc
latency: mode bmc
order: depth 11
members: depth 9
latency: depth 34
wait_row8: mode prove
latency_row8: mode bmc
latency_row8: depth 40
cover: mode cover
cover: depth 30

[engines]
wait: abc pdr
order: abc bmc3
members: abc bmc3
latency: abc bmc3
wait_row8: abc pdr
latency_row8: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0001 --top pmd_binning_flow_formal
members: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0010 --top pmd_binning_flow_formal
wait: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0100 --top pmd_binning_flow_formal
latency: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 -G CHECKS=4'b1000 --top pmd_binning_flow_formal
wait_row8: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=8 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0100 --top pmd_binning_flow_formal
latency_row8: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=8 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 -G CHECKS=4'b1000 --top pmd_binning_flow_formal
cover: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 --top pmd_binning_flow_formal
prep -top pmd_binning_flow_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1p.sv
rtl/pmd_fifo.sv
rtl/pmd_binning.sv
formal/binning/pmd_binning_flow_formal.sv
