# One line a top-level test of sinogram compression: run name, build, python module, test function,
# simulator options. Every run is in the CI list.
COMPRESS_TESTS := alone with_charge_sharing with_pileup with_binning with_drift all_modes \
  binning_odd_rows row_pixels_rewrite short_views free_bits mode_toggle_backpressure \
  long_backpressure reset_under_traffic register_reads one_pixel_rows
$(foreach test,$(COMPRESS_TESTS),$(eval $(call top_test,compress.$(test),default,test_compress,test_$(test),)))

# Full views at the default build, views of 1,024 pixels at BINS 2 and BINS 6
$(eval $(call top_test,throughput.compress,default,test_compress,test_throughput,))
$(eval $(call top_test,throughput.compress.all_modes,default,test_compress,test_throughput_all_modes,))
$(eval $(call top_test,throughput.compress.bins2,bins2,test_compress,test_throughput_builds,))
$(eval $(call top_test,throughput.compress.bins6,bins6,test_compress,test_throughput_builds,))

# Soaks with compression drawn among every other mode
$(eval $(call top_test,soak.compress.default,default,test_compress,test_soak_default,))
$(eval $(call top_test,soak.compress.bins2,bins2,test_compress,test_soak_bins2,))
$(eval $(call top_test,soak.compress.bins6,bins6,test_compress,test_soak_bins6,))
$(eval $(call top_test,soak.compress.lanes16,lanes16,test_compress,test_soak_lanes16,))
