# One line a top-level test of charge-sharing compensation: run name, build, python module, test
# function, simulator options.
NEIGHBOUR_TESTS := flat_field object_edge hot_column sharpening frame_edges view_shapes bad_neighbours \
  truncated_tail last_row_flush mode_change_between_views row_wide commit_at_last_pixel \
  reset_rows_held accuracy_charge_sharing
$(foreach test,$(NEIGHBOUR_TESTS),$(eval $(call top_test,neighbour.$(test),default,test_neighbour,test_$(test),)))

$(eval $(call top_test,throughput.charge_sharing,default,test_neighbour,test_throughput_charge_sharing,))
$(eval $(call top_test,throughput.charge_sharing.bins2,bins2,test_neighbour,test_throughput_charge_sharing,))

# Soak runs with the mode on, on the builds of BINS 2 and 6, on the LANES 16 build (ROW_MAX 256)
# and on the default build. The LANES 16 soak is the longest run of all and is in the full list.
$(eval $(call top_test_full,soak.neighbour.lanes16,lanes16,test_neighbour,test_soak_lanes16,))
$(eval $(call top_test,soak.neighbour.default,default,test_neighbour,test_soak_default,))
$(eval $(call top_test,soak.neighbour.bins2,bins2,test_neighbour,test_soak_bins2,))
$(eval $(call top_test,soak.neighbour.bins6,bins6,test_neighbour,test_soak_bins6,))
