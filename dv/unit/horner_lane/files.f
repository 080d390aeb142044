+incdir+dv/unit
rtl/pmd_pkg.sv
rtl/pmd_distrib.sv
rtl/pmd_horner_lane.sv
rtl/pmd_horner_array.sv
dv/unit/horner_lane/tb_horner_lane.sv
