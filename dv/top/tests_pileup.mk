# One line a top-level test of pile-up correction: run name, build, python module, test function,
# simulator options.
PILEUP_TESTS := alone with_charge_sharing spill_clamps mode_toggle_backpressure reload_under_traffic \
  refused_list loaded_copies accuracy
$(foreach test,$(PILEUP_TESTS),$(eval $(call top_test,pileup.$(test),default,test_pileup,test_$(test),)))

# Below four bins a pixel that turns pile-up off also waits for the pixel before it.
$(eval $(call top_test,pileup.bins2.mode_toggle_backpressure,bins2,test_pileup,test_mode_toggle_backpressure,))

# Both modes on. At BINS 6 the runs take degree 2, where the front end and not the lanes sets the rate.
$(eval $(call top_test,throughput.pileup,default,test_pileup,test_throughput,))
$(eval $(call top_test,throughput.pileup.bins2,bins2,test_pileup,test_throughput,))
$(eval $(call top_test,throughput.pileup.bins6,bins6,test_pileup,test_throughput,))

# Soaks with both modes on, at the default build and at BINS 2 and BINS 6.
$(eval $(call top_test,soak.pileup,default,test_pileup,test_soak_default,))
$(eval $(call top_test,soak.pileup.bins2,bins2,test_pileup,test_soak_bins2,))
$(eval $(call top_test,soak.pileup.bins6,bins6,test_pileup,test_soak_bins6,))

# The clamp views at BINS 2 and BINS 6, in the full list
$(eval $(call top_test_full,pileup.bins2.spill_clamps,bins2,test_pileup,test_spill_clamps,))
$(eval $(call top_test_full,pileup.bins6.spill_clamps,bins6,test_pileup,test_spill_clamps,))
