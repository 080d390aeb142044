+incdir+rtl
rtl/pmd_pkg.sv
rtl/pmd_log_table.sv
rtl/pmd_reset_sync.sv
rtl/pmd_ram_1p.sv
rtl/pmd_ram_1r1w.sv
rtl/pmd_fifo.sv
rtl/pmd_progress_check.sv
rtl/pmd_ingress.sv
rtl/pmd_rate_corr.sv
rtl/pmd_neighbour.sv
rtl/pmd_binning.sv
rtl/pmd_log_unit.sv
rtl/pmd_air_drift.sv
rtl/pmd_log_norm.sv
rtl/pmd_badpix.sv
rtl/pmd_distrib.sv
rtl/pmd_rotator.sv
rtl/pmd_coef_store.sv
rtl/pmd_horner_lane.sv
rtl/pmd_horner_array.sv
rtl/pmd_out_pack.sv
rtl/pmd_compress.sv
rtl/pmd_crc32.sv
rtl/pmd_cal_fetch.sv
rtl/pmd_cal_groups.sv
rtl/pmd_cal_sink.sv
rtl/pmd_cal_loader.sv
rtl/pmd_view_seq.sv
rtl/pmd_stats.sv
rtl/pmd_regs.sv
rtl/pmd_top.sv
