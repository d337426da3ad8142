# Release tests of jmd_top (dv/tb/tb_tests_release.cpp)
RELEASE_TESTS := rel_desc_err rel_len_err rel_ring_err rel_smp_space rel_regs rel_quiesce rel_axi_limit \
	rel_drain rel_ceiling rel_w1c_race rel_reset_fault rel_statclr_race rel_prod_in_force rel_commit_race \
	rel_llr_credit_max rel_weights rel_committed rel_reset_frees rel_event_timing
TOP_TESTS += $(RELEASE_TESTS)
TOP_TESTS_REDUCED += $(RELEASE_TESTS)

# Long release tests run through measure-release on the reduced build, whose
# harness keeps every block's model state in less memory
RELEASE_LONG := rel_index_wrap

.PHONY: measure-release

$(RELEASE_LONG:%=test-top-reduced-%): test-top-reduced-%: $(BUILD)/tb_reduced/tb FORCE
	$(call top_run,reduced,$*,test-top-reduced-$*)

measure-release: $(RELEASE_LONG:%=test-top-reduced-%)
