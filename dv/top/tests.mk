# One line a top-level test: run name, build, python module, test function, simulator options.
TOP_DEFAULT_TESTS := registers first_load_back_to_back input_gaps output_backpressure \
  malformed_views idle_close_short_view bad_pixel_ends_truncated_view zero_count_bin \
  full_scale_counts bad_pixel_row_ends reset_mid_view reset_mid_load stall_beyond_timeout \
  flux_normalization
$(foreach test,$(TOP_DEFAULT_TESTS),$(eval $(call top_test,top.$(test),default,test_top,test_$(test),)))
$(eval $(call top_test,top.random_start,default,test_top,test_random_start,$(call sim_random_state,7,pmd_top)))
