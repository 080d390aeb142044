[tasks]
bins2
control

[options]
mode prove
control: expect fail

[engines]
bins2: abc &get -n; &fraig -x; &put; strash; pdr
control: smtbmc bitwuzla

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -f units.f -G CLEAR_COPY=0 --top pmd_table_copy_units
script cut.ys
rename pmd_table_copy_units kept
design -stash kept
bins2: read_slang --no-implicit-memories -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -f units.f -G CLEAR_COPY=1 --top pmd_table_copy_units
control: read_slang --no-implicit-memories -D SYNTHESIS -D PMD_BINS=2 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -f units.f -G CLEAR_COPY=2 --top pmd_table_copy_units
script miter.ys

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_ram_1p.sv
rtl/pmd_ram_1r1w.sv
rtl/pmd_rotator.sv
rtl/pmd_rate_corr.sv
rtl/pmd_neighbour.sv
rtl/pmd_log_table.sv
rtl/pmd_log_unit.sv
rtl/pmd_air_drift.sv
rtl/pmd_log_norm.sv
rtl/pmd_coef_store.sv
formal/table_copy/pmd_table_copy_units.sv
formal/table_copy/units.f
formal/table_copy/cut.ys
formal/table_copy/miter.ys
