# One line a top-level test of 2x2 binning: run name, build, python module, test function,
# simulator options.
BINNING_TESTS := alone with_charge_sharing with_pileup all_modes view_4000 view_ends view_shapes \
  bad_blocks mode_toggle_backpressure row_wide refused_list reload_under_traffic reset_under_traffic \
  accuracy
$(foreach test,$(BINNING_TESTS),$(eval $(call top_test,binning.$(test),default,test_binning,test_$(test),)))

# Full views at the default build, views of 1,024 pixels at BINS 2 and BINS 6
$(eval $(call top_test,throughput.binning,default,test_binning,test_throughput,))
$(eval $(call top_test,throughput.binning.all_modes,default,test_binning,test_throughput_all_modes,))
$(eval $(call top_test,throughput.binning.bins2,bins2,test_binning,test_throughput,))
$(eval $(call top_test,throughput.binning.bins6,bins6,test_binning,test_throughput,))

# Soaks with binning drawn among the modes, every one in the CI list
$(eval $(call top_test,soak.binning,default,test_binning,test_soak_default,))
$(eval $(call top_test,soak.binning.bins2,bins2,test_binning,test_soak_bins2,))
$(eval $(call top_test,soak.binning.bins6,bins6,test_binning,test_soak_bins6,))
$(eval $(call top_test,soak.binning.lanes16,lanes16,test_binning,test_soak_lanes16,))

# A list held while a view with blocks past its end drains, alone and with the next header behind
$(foreach test,owed_drain owed_drain_header,$(eval $(call top_test,binning.$(test),default,test_binning,test_$(test),)))

# A view whose last block row holds one pixel and owes the rest of a row of ROW_MAX / 2 blocks,
# with charge sharing, TVALID high throughout and the idle timeout closing it
$(eval $(call top_test,binning.owed_full_row,default,test_binning,test_owed_full_row,))
$(foreach build,bins2 lanes16,$(eval $(call top_test_full,binning.owed_full_row.$(build),$(build),test_binning,test_owed_full_row,)))
