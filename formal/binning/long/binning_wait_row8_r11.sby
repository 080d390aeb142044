[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=8 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_flow_formal.sv -G STALL_MAX=11 -G CHECKS=4'b0100 --top pmd_binning_flow_formal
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
