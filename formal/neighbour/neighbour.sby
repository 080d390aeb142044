[tasks]
reads prove
order prove
output prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
reads: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_ram_1r1w.sv pmd_neighbour.sv pmd_neighbour_flow_formal.sv -G STALL_MAX=3 -G CHECK_ORDER=0 -G CHECK_PROGRESS=0 --top pmd_neighbour_flow_formal
order: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_ram_1r1w.sv pmd_neighbour.sv pmd_neighbour_flow_formal.sv -G STALL_MAX=3 -G CHECK_READS=0 -G CHECK_PROGRESS=0 --top pmd_neighbour_flow_formal
output: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_ram_1r1w.sv pmd_neighbour.sv pmd_neighbour_flow_formal.sv -G STALL_MAX=16 -G CHECK_READS=0 -G CHECK_PROGRESS=0 -G CHECK_OUTPUT=1 --top pmd_neighbour_flow_formal
cover: read_slang -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -D PMD_ROW_MAX=4 pmd_pkg.sv pmd_ram_1p.sv pmd_ram_1r1w.sv pmd_neighbour.sv pmd_neighbour_flow_formal.sv -G STALL_MAX=3 --top pmd_neighbour_flow_formal
prep -top pmd_neighbour_flow_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1p.sv
rtl/pmd_ram_1r1w.sv
rtl/pmd_neighbour.sv
formal/neighbour/pmd_pixel_env.svh
formal/neighbour/pmd_neighbour_flow_formal.sv
