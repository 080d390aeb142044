[tasks]
wait
wait_row8
wait_r5
wait_row8_r5
wait_r11
cover

[options]
wait: mode prove
wait_row8: mode prove
wait_r5: mode prove
wait_row8_r5: mode prove
wait_r11: mode prove
cover: mode cover
cover: depth 30

[engines]
wait: abc pdr
wait_row8: abc pdr
wait_r5: abc pdr
wait_row8_r5: abc pdr
wait_r11: abc pdr
cover: smtbmc yices

[script]
wait: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0100 --top pmd_binning_flow_formal
wait_row8: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=8 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0100 --top pmd_binning_flow_formal
wait_r5: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=5 -G CHECKS=4'b0100 --top pmd_binning_flow_formal
wait_row8_r5: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=8 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=5 -G CHECKS=4'b0100 --top pmd_binning_flow_formal
wait_r11: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=11 -G CHECKS=4'b0100 --top pmd_binning_flow_formal
cover: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=3 --top pmd_binning_flow_formal
prep -top pmd_binning_flow_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1p.sv
rtl/pmd_fifo.sv
rtl/pmd_binning.sv
formal/neighbour/pmd_pixel_env.svh
formal/binning/pmd_binning_env.svh
formal/binning/pmd_binning_flow_formal.sv
