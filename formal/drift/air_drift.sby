[tasks]
bins2 prove
bins4 prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
bins2: read_slang -D SYNTHESIS -D PMD_BINS=2 pmd_pkg.sv pmd_air_drift.sv pmd_air_drift_formal.sv --top pmd_air_drift_formal
cover: read_slang -D SYNTHESIS -D PMD_BINS=2 pmd_pkg.sv pmd_air_drift.sv pmd_air_drift_formal.sv --top pmd_air_drift_formal
bins4: read_slang -D SYNTHESIS -D PMD_BINS=4 pmd_pkg.sv pmd_air_drift.sv pmd_air_drift_formal.sv --top pmd_air_drift_formal
prep -top pmd_air_drift_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_air_drift.sv
formal/drift/pmd_air_drift_formal.sv
