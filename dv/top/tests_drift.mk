# One line a top-level test of air-drift tracking: run name, build, python module, test function,
# simulator options. The binning soaks of dv/top/tests_binning.mk draw drift tracking as well.
DRIFT_TESTS := alone with_charge_sharing with_pileup with_binning all_modes back_to_back \
  air_reload_under_traffic mode_toggle_backpressure columns reference_pixels slow_drift \
  register_reads reset_under_traffic two_commits_between_headers clear_rules \
  refused_writes_and_orphans first_pixel_wait
$(foreach test,$(DRIFT_TESTS),$(eval $(call top_test,drift.$(test),default,test_drift,test_$(test),)))

# Headers ended without their flux beat, which only a build below BINS 4 has
$(eval $(call top_test,drift.bins2.ended_headers,bins2,test_drift,test_ended_headers,))

# Full views at the default build, views of 1,024 pixels at BINS 2 and BINS 6
$(eval $(call top_test,throughput.drift,default,test_drift,test_throughput,))
$(eval $(call top_test,throughput.drift.all_modes,default,test_drift,test_throughput_all_modes,))
$(eval $(call top_test,throughput.drift.sharing_pileup,default,test_drift,test_throughput_sharing_pileup,))
$(eval $(call top_test,throughput.drift.bins2,bins2,test_drift,test_throughput_builds,))
$(eval $(call top_test,throughput.drift.bins6,bins6,test_drift,test_throughput_builds,))
