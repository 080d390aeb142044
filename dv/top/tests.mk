# One line a top-level test: run name, build, python module, test function, simulator options.
# top_test puts a run in the CI list and top_test_full in the full list.
$(eval $(call top_test,lanes16.views,lanes16,test_sweep,test_lanes16_views,))
$(eval $(call top_test_full,lanes16.degree4,lanes16,test_sweep,test_lanes16_degree4,))
TOP_DEFAULT_TESTS := registers apb_access_timing first_load_back_to_back input_gaps \
  output_backpressure malformed_views idle_close_short_view idle_timeout_boundary \
  bad_pixel_ends_truncated_view zero_count_bin full_scale_counts bad_pixel_row_ends reset_mid_view \
  reset_mid_load stall_beyond_timeout flux_normalization accuracy_degree1 accuracy_degree3
$(foreach test,$(TOP_DEFAULT_TESTS),$(eval $(call top_test,top.$(test),default,test_top,test_$(test),)))
$(eval $(call top_test,top.random_start,default,test_top,test_random_start,$(call sim_random_state,7,pmd_top)))

TOP_LOADER_TESTS := second_full_load_under_traffic partner_group_under_traffic air_reload_under_traffic \
  live_group_refused start_while_commit_pending commit_at_last_pixel empty_list table_bursts_readback \
  multigroup_degree3 quiesced_reload
$(foreach test,$(TOP_LOADER_TESTS),$(eval $(call top_test,loader.$(test),default,test_loader,test_$(test),)))

$(eval $(call top_test,bins2.build_views,bins2,test_builds,test_build_views,))
$(eval $(call top_test,bins2.two_beat_headers,bins2,test_builds,test_two_beat_headers,))
$(eval $(call top_test,bins2.build_degree2,bins2,test_builds,test_build_degree2,))
$(eval $(call top_test,bins6.build_views,bins6,test_builds,test_build_views,))
$(eval $(call top_test,bins6.build_degree2,bins6,test_builds,test_build_degree2,))
$(eval $(call top_test,bins6.full_scale_counts,bins6,test_top,test_full_scale_counts,))
$(eval $(call top_test,bins6.table_bursts_readback,bins6,test_loader,test_table_bursts_readback,))
$(eval $(call top_test,throughput,default,test_throughput,test_throughput,))

# Swept builds: LANES 4 at BINS 3, LANES 16 at BINS 5 and degree 4
$(eval $(call top_test,lanes4.views,lanes4,test_sweep,test_lanes4_views,))
$(eval $(call top_test,lanes4.degree2,lanes4,test_sweep,test_lanes4_degree2,))
$(eval $(call top_test,lanes4.table_bursts,lanes4,test_sweep,test_lanes4_table_bursts,))

# Commit protocol cases of the protocol model, each on the default build but one
PROTOCOL_TESTS := reload_air_only first_list_incomplete start_while_pending start_before_drain \
  commit_timeout_pad coef_live_group quiesce_write_after_drain quiesce_header_held \
  quiesce_pads_short_view quiesce_reload_all_groups start_merge_while_held start_merge_at_capture
$(foreach test,$(PROTOCOL_TESTS),$(eval $(call top_test,protocol.$(test),default,test_protocol,test_$(test),)))
$(eval $(call top_test,bins2.commit_between_header_beats,bins2,test_protocol,test_commit_between_header_beats,))

# AXI read responses: four bursts in service, error responses, reset with bursts outstanding
AXI_TESTS := four_bursts_outstanding axi_error_mid_table reset_bursts_outstanding
$(foreach test,$(AXI_TESTS),$(eval $(call top_test,axi.$(test),default,test_axi,test_$(test),)))
