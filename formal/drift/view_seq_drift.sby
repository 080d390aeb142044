[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D PMD_GROUPS=4 -D PMD_PIXELS_MAX=256 pmd_pkg.sv pmd_view_seq.sv pmd_view_seq_drift_formal.sv --top pmd_view_seq_drift_formal
prep -top pmd_view_seq_drift_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_view_seq.sv
formal/drift/pmd_view_seq_drift_formal.sv
