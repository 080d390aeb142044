# Loader errors at the top level, each after a good first load and some before it
ERROR_TESTS := type_errors align_errors crc_errors group_errors invalid_errors map_entry_errors \
  axi_descriptor_errors lost_at_second_pass lost_during_hold quiesced_empty_list
$(foreach test,$(ERROR_TESTS),$(eval $(call top_test,errors.$(test),default,test_errors,test_$(test),)))

# Datapath limits: Horner and rate saturation, and every exponent of the flux log
LIMIT_TESTS := horner_saturation rate_limits log_exponents
$(foreach test,$(LIMIT_TESTS),$(eval $(call top_test,limits.$(test),default,test_limits,test_$(test),)))
