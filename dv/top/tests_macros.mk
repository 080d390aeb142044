# MACRO READ TIMING
# Tests of every table again, with the RAMs built from macro models whose read data is unknown
# outside the cycle after a read. The models are not in the build file lists, so they are named
# here.
MACRO_READ_X_OPTIONS := +define+PMD_MACROS +define+PMD_MACRO_READ_X $(sort $(wildcard rtl/macros/*.sv))

MACRO_DEFAULT_TESTS := full_scale_counts bad_pixel_row_ends
$(foreach test,$(MACRO_DEFAULT_TESTS),\
  $(eval $(call top_test,macros.$(test),default,test_top,test_$(test),$(MACRO_READ_X_OPTIONS))))
MACRO_DEFAULT_FULL_TESTS := first_load_back_to_back output_backpressure
$(foreach test,$(MACRO_DEFAULT_FULL_TESTS),\
  $(eval $(call top_test_full,macros.$(test),default,test_top,test_$(test),$(MACRO_READ_X_OPTIONS))))
$(eval $(call top_test_full,macros.rate_limits,default,test_limits,test_rate_limits,$(MACRO_READ_X_OPTIONS)))

$(eval $(call top_test,macros.partner_group_under_traffic,default,test_loader,test_partner_group_under_traffic,$(MACRO_READ_X_OPTIONS)))
MACRO_LOADER_FULL_TESTS := second_full_load_under_traffic air_reload_under_traffic multigroup_degree3
$(foreach test,$(MACRO_LOADER_FULL_TESTS),\
  $(eval $(call top_test_full,macros.$(test),default,test_loader,test_$(test),$(MACRO_READ_X_OPTIONS))))

$(eval $(call top_test,macros.bins2.build_views,bins2,test_builds,test_build_views,$(MACRO_READ_X_OPTIONS)))
$(eval $(call top_test_full,macros.bins6.table_bursts_readback,bins6,test_loader,test_table_bursts_readback,$(MACRO_READ_X_OPTIONS)))
$(eval $(call top_test,macros.lanes4.views,lanes4,test_sweep,test_lanes4_views,$(MACRO_READ_X_OPTIONS)))

# units that read the tables, under the same models
$(eval $(call cocotb_unit,macros.unit.rate_corr,dv/unit/ingress,tb_rate_corr,dv/unit/ingress/files_rate_corr.f,test_rate_corr,$(MACRO_READ_X_OPTIONS)))
# The air references of the default build are register files, which pmd_ram_1p builds through
# pmd_ram_1r1w, a file that the log unit's file list does not name.
$(eval $(call cocotb_unit,macros.unit.log_norm,dv/unit/log,tb_log_norm,dv/unit/log/files_log_norm.f,test_log_norm,rtl/pmd_ram_1r1w.sv $(MACRO_READ_X_OPTIONS)))
$(eval $(call cocotb_unit,macros.unit.log_norm.bins6,dv/unit/log,tb_log_norm,dv/unit/log/files_log_norm.f,test_log_norm,+define+PMD_BINS=6 $(MACRO_READ_X_OPTIONS)))
$(eval $(call cocotb_unit,macros.unit.coef_store,dv/unit/coef_store,tb_coef_store,dv/unit/coef_store/files.f,test_coef_store,$(MACRO_READ_X_OPTIONS)))

# The neighbour unit's line buffers, payload store and bad-pixel map, and the binning unit's row of
# partial block sums behind it, at the default, BINS 2, BINS 6, LANES 4 and LANES 16 builds and at
# ROW_MAX 8, under the same models. Only the default and BINS 2 units stay in CI. Together they
# build every macro kind that the neighbour unit of a swept build takes.
$(eval $(call cocotb_unit,macros.unit.neighbour,dv/unit/neighbour,tb_neighbour,dv/unit/neighbour/files.f,test_neighbour_unit,$(MACRO_READ_X_OPTIONS)))
$(eval $(call cocotb_unit,macros.unit.neighbour.bins2,dv/unit/neighbour,tb_neighbour,dv/unit/neighbour/files.f,test_neighbour_unit,+define+PMD_BINS=2 +define+PMD_LANES=4 $(MACRO_READ_X_OPTIONS)))
$(eval $(call cocotb_unit,macros.unit.neighbour.bins6,dv/unit/neighbour,tb_neighbour,dv/unit/neighbour/files.f,test_neighbour_unit,+define+PMD_BINS=6 +define+PMD_ROW_MAX=128 $(MACRO_READ_X_OPTIONS)))
$(eval $(call cocotb_unit,macros.unit.neighbour.lanes4,dv/unit/neighbour,tb_neighbour,dv/unit/neighbour/files.f,test_neighbour_unit,+define+PMD_LANES=4 +define+PMD_BINS=3 +define+PMD_MAX_DEGREE=2 +define+PMD_PIXELS_MAX=256 $(MACRO_READ_X_OPTIONS)))
$(eval $(call cocotb_unit,macros.unit.neighbour.lanes16,dv/unit/neighbour,tb_neighbour,dv/unit/neighbour/files.f,test_neighbour_unit,+define+PMD_BINS=5 +define+PMD_LANES=16 +define+PMD_ROW_MAX=256 $(MACRO_READ_X_OPTIONS)))
$(eval $(call cocotb_unit,macros.unit.neighbour.row8,dv/unit/neighbour,tb_neighbour,dv/unit/neighbour/files.f,test_neighbour_unit,+define+PMD_ROW_MAX=8 $(MACRO_READ_X_OPTIONS)))
FULL_RUNS += macros.unit.neighbour.bins6 macros.unit.neighbour.lanes4 macros.unit.neighbour.lanes16 \
  macros.unit.neighbour.row8

# charge-sharing compensation at the top level, so that the neighbour unit's RAMs are also read
# in a whole block
$(eval $(call top_test,macros.neighbour.view_shapes,default,test_neighbour,test_view_shapes,$(MACRO_READ_X_OPTIONS)))
$(eval $(call top_test_full,macros.soak.neighbour.bins2,bins2,test_neighbour,test_soak_bins2,$(MACRO_READ_X_OPTIONS)))
