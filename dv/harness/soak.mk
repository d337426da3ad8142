# Soak test of jmd_top (dv/tb/tb_tests_soak.cpp). `make test` runs its default
# length on both builds; measure-soak runs SOAK_CYCLES of traffic for each seed
# of SOAK_SEEDS on SOAK_BUILD and fails if any seed fails. SOAK_ARGS adds
# plusargs, for example +soak_trace=1 to print every event.
TOP_TESTS += soak
TOP_TESTS_REDUCED += soak

SOAK_BUILD ?= full
SOAK_SEEDS ?= 1 2 3 4
SOAK_CYCLES ?= 1000000
SOAK_ARGS ?=

.PHONY: measure-soak

measure-soak: $(BUILD)/tb_$(SOAK_BUILD)/tb FORCE
	mkdir -p $(BUILD)/tb_$(SOAK_BUILD)/logs
	@status=0; for seed in $(SOAK_SEEDS); do \
		log=$(BUILD)/tb_$(SOAK_BUILD)/logs/soak.s$$seed.log; \
		$(BUILD)/tb_$(SOAK_BUILD)/tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed +test=soak \
			+soak_cycles=$(SOAK_CYCLES) $(SOAK_ARGS) +verilator+coverage+file+$(BUILD)/tb_$(SOAK_BUILD)/logs/soak.s$$seed.dat \
			> $$log 2>&1 || status=1; \
		grep -qx PASS $$log && ! grep -q 'FAIL\|Error' $$log || status=1; \
		echo "seed $$seed, $(SOAK_BUILD) build, +soak_cycles=$(SOAK_CYCLES):"; grep '^soak:\|^FAIL' $$log | grep -v '^soak: cycle' || true; \
	done; exit $$status
