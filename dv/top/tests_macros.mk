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
$(eval $(call cocotb_unit,macros.unit.log_norm,dv/unit/log,tb_log_norm,dv/unit/log/files_log_norm.f,test_log_norm,$(MACRO_READ_X_OPTIONS)))
$(eval $(call cocotb_unit,macros.unit.log_norm.bins6,dv/unit/log,tb_log_norm,dv/unit/log/files_log_norm.f,test_log_norm,+define+PMD_BINS=6 $(MACRO_READ_X_OPTIONS)))
$(eval $(call cocotb_unit,macros.unit.coef_store,dv/unit/coef_store,tb_coef_store,dv/unit/coef_store/files.f,test_coef_store,$(MACRO_READ_X_OPTIONS)))
