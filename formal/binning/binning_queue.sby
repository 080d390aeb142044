[tasks]
order
members
flight
latency
order_row8
members_row8
flight_row8
latency_row8
latency_r5
latency_row8_r5
latency_r11
latency_row8_r11
order_free
members_free
cover

[options]
~cover: mode prove
~cover: depth 2
cover: mode cover
cover: depth 30

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0001 --top pmd_binning_queue_formal
order_row8: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=8 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0001 --top pmd_binning_queue_formal
cover: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 --top pmd_binning_queue_formal
members: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0010 --top pmd_binning_queue_formal
order_free: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0001 -G FREE_DATA=1 --top pmd_binning_queue_formal
members_free: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0010 -G FREE_DATA=1 --top pmd_binning_queue_formal
members_row8: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=8 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0010 --top pmd_binning_queue_formal
flight: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=4'b1000 --top pmd_binning_queue_formal
flight_row8: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=8 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=4'b1000 --top pmd_binning_queue_formal
latency: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0100 --top pmd_binning_queue_formal
latency_row8: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=8 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=3 -G CHECKS=4'b0100 --top pmd_binning_queue_formal
latency_r5: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=5 -G CHECKS=4'b0100 --top pmd_binning_queue_formal
latency_row8_r5: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=8 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=5 -G CHECKS=4'b0100 --top pmd_binning_queue_formal
latency_r11: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=8 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=11 -G CHECKS=4'b0100 --top pmd_binning_queue_formal
latency_row8_r11: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=16 -D PMD_ROW_MAX=8 pmd_pkg.sv pmd_ram_1p.sv pmd_fifo.sv pmd_binning.sv pmd_binning_queue_formal.sv -G STALL_MAX=11 -G CHECKS=4'b0100 --top pmd_binning_queue_formal
prep -top pmd_binning_queue_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1p.sv
rtl/pmd_fifo.sv
rtl/pmd_binning.sv
formal/neighbour/pmd_pixel_env.svh
formal/binning/pmd_binning_env.svh
formal/binning/pmd_binning_queue_formal.sv
