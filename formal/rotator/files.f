rtl/pmd_pkg.sv
rtl/pmd_rotator.sv
formal/rotator/pmd_rotator_check.sv
formal/rotator/tb_rotator_check.sv
