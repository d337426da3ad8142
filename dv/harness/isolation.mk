# Isolation tests of jmd_top. The short ones run in `make test`; the long
# measurements run through measure-isolation, which prints their figures.

TOP_TESTS += iso_egress_align iso_short_last iso_egr_rsv iso_latency_loaded
TOP_TESTS_REDUCED += iso_egress_align iso_short_last iso_egr_rsv

ISO_MEASURE := iso_mixed16 iso_fairness iso_fairness_odd iso_committed iso_qr_share
# Needs 15 flooding contexts, so the full build only
ISO_MEASURE_FULL := iso_committed_bursty

.PHONY: measure-isolation

$(ISO_MEASURE:%=test-top-%) $(ISO_MEASURE_FULL:%=test-top-%): test-top-%: $(BUILD)/tb_full/tb FORCE
	$(call top_run,full,$*,test-top-$*)

$(ISO_MEASURE:%=test-top-reduced-%): test-top-reduced-%: $(BUILD)/tb_reduced/tb FORCE
	$(call top_run,reduced,$*,test-top-reduced-$*)

# Every measurement runs even when one misses its target, and the target fails at the end
measure-isolation: $(BUILD)/tb_full/tb FORCE
	mkdir -p $(BUILD)/tb_full/logs
	@status=0; for name in $(ISO_MEASURE) $(ISO_MEASURE_FULL) iso_latency_loaded latency withhold; do \
		$(BUILD)/tb_full/tb $(SIM_RUN_FLAGS) +test=$$name > $(BUILD)/tb_full/logs/measure-$$name.log 2>&1 || status=1; \
		grep -v '^info:\|^PASS' $(BUILD)/tb_full/logs/measure-$$name.log || true; \
	done; exit $$status
