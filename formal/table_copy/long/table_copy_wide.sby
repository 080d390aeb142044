[tasks]
bins4

[options]
mode prove

[engines]
abc &get -n; &fraig -x; &put; strash; pdr

[script]
bins4: read_slang --no-implicit-memories -D SYNTHESIS -D PMD_BINS=4 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -f units.f -G CLEAR_COPY=0 --top pmd_table_copy_units
script cut.ys
rename pmd_table_copy_units kept
design -stash kept
bins4: read_slang --no-implicit-memories -D SYNTHESIS -D PMD_BINS=4 -D PMD_LANES=4 -D PMD_PIXELS_MAX=256 -f units.f -G CLEAR_COPY=1 --top pmd_table_copy_units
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
