# Line, branch and cover-point coverage of jmd_top from the harness tests

# The full build of the harness carries the coverage points (dv/harness/tb.mk),
# so every test of TOP_TESTS is read from its run at COV_SEED, the same run
# that `make test` checks when SEED is COV_SEED.
COV_DIR := $(BUILD)/coverage
COV_SEED := 1
COV_RUNS := $(TOP_TESTS:%=$(BUILD)/tb_full/runs/%.s$(COV_SEED).rc)

.PHONY: coverage

coverage: $(COV_RUNS)
	@$(call require,verilator_coverage)
	@$(call require,python3)
	@test -n "$(TOP_TESTS)" || { echo "error: TOP_TESTS is empty, the harness fragment is missing" >&2; exit 1; }
	mkdir -p $(COV_DIR)
	python3 dv/coverage/coverage.py --build $(COV_DIR) --model $(BUILD)/tb_full/model \
		--runs $(BUILD)/tb_full/runs --seed $(COV_SEED) --tests "$(TOP_TESTS)" \
		--known-fail "$(patsubst top-%,%,$(filter $(TOP_TESTS:%=top-%),$(KNOWN_FAIL)))" \
		--exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.sv
