# One line a top-level test: run name, build, python module, test function, simulator options.
$(eval $(call top_test_full,soak.lanes16,lanes16,test_soak,test_soak_lanes16,))
$(eval $(call top_test,soak.default_1,default,test_soak,test_soak_1,))
$(eval $(call top_test_full,soak.default_2,default,test_soak,test_soak_2,))
$(eval $(call top_test_full,soak.default_3,default,test_soak,test_soak_3,))
$(eval $(call top_test_full,soak.bins2,bins2,test_soak,test_soak_bins2,))
$(eval $(call top_test_full,soak.bins6,bins6,test_soak,test_soak_bins6,))
$(eval $(call top_test,soak.lanes4,lanes4,test_soak,test_soak_lanes4,))
