[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_ram_1r1w.sv pmd_neighbour.sv pmd_neighbour_flow_formal.sv -G STALL_MAX=3 -G CHECK_RELEASE=1 --top pmd_neighbour_flow_formal
prep -top pmd_neighbour_flow_formal
# Every check but the deadline is assumed, because the reads, order and progress tasks of
# neighbour.sby and neighbour_progress.sby prove each of them at this size. The cover task shows
# that the assumptions still let both release bounds be reached.
chformal -assert2assume pmd_neighbour_flow_formal/t:$check pmd_neighbour_flow_formal/release_deadline_met %d

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1p.sv
rtl/pmd_ram_1r1w.sv
rtl/pmd_neighbour.sv
formal/neighbour/pmd_pixel_env.svh
formal/neighbour/pmd_neighbour_flow_formal.sv
