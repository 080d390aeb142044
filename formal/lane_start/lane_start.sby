[tasks]
lanes4
lanes8

[options]
mode prove

[engines]
abc pdr

[script]
lanes4: read_slang -D SYNTHESIS -D PMD_LANES=4 pmd_pkg.sv pmd_horner_lane.sv pmd_horner_array.sv pmd_lane_start_formal.sv --top pmd_lane_start_formal
lanes8: read_slang -D SYNTHESIS -D PMD_LANES=8 pmd_pkg.sv pmd_horner_lane.sv pmd_horner_array.sv pmd_lane_start_formal.sv --top pmd_lane_start_formal
prep -top pmd_lane_start_formal

[files]
rtl/pmd_pkg.sv
rtl/pmd_payload.svh
rtl/pmd_horner_lane.sv
rtl/pmd_horner_array.sv
formal/lane_start/pmd_lane_start_formal.sv
