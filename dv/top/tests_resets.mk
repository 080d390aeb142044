# One line a top-level test: run name, build, python module, test function, simulator options.
$(eval $(call top_test,reset.all_ports_mid_traffic,default,test_resets,test_all_ports_mid_traffic,))
$(eval $(call top_test,reset.apb_after_release,default,test_resets,test_apb_after_release,))
$(eval $(call top_test,reset.stream_after_release,default,test_resets,test_stream_after_release,))
$(eval $(call top_test_full,reset.pulses,default,test_resets,test_reset_pulses,))
$(eval $(call top_test,reset.bins2.all_ports_mid_traffic,bins2,test_resets,test_all_ports_mid_traffic,))
$(eval $(call top_test,reset.lanes4.pulses,lanes4,test_resets,test_reset_pulses,))

# View sizes: no power of two and no multiple of the row length on every build, and a full view
# at PIXELS_MAX 16,384
$(eval $(call top_test,sizes.default.odd_view,default,test_resets,test_odd_view_size,))
$(eval $(call top_test,sizes.bins2.odd_view,bins2,test_resets,test_odd_view_size,))
$(eval $(call top_test,sizes.bins6.odd_view,bins6,test_resets,test_odd_view_size,))
$(eval $(call top_test,sizes.lanes4.odd_view,lanes4,test_resets,test_odd_view_size,))
$(eval $(call top_test_full,sizes.lanes16.odd_view,lanes16,test_resets,test_odd_view_size,))
$(eval $(call top_test_full,sizes.lanes16.full_view,lanes16,test_resets,test_full_view,))
