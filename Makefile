# Juvisy-MUD lint, test and elaboration

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DELETE_ON_ERROR:

BUILD ?= build
SEED ?= 1
JOBS ?= 2

TOP := jmd_top
WAIVERS := rtl/lint_waivers.vlt

# Shipped builds
BUILDS := full reduced
FILELIST_full := rtl/jmd_full.f
FILELIST_reduced := rtl/jmd_reduced.f

# Simulation flags, also meant for the C++ harness builds
VERILATOR_SIM_FLAGS := --assert -Wall -Wno-fatal $(WAIVERS) \
	--x-assign unique --x-initial unique --timescale 1ns/1ps -j $(JOBS)
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

# Tests run by `make test`, each through its own test-<name> target
UNIT_TESTS := common common-macro chst rot soft pool axi csr sched ctx
# C++ testbenches: a fragment dv/harness/*.mk or dv/unit/*/*.mk adds names to HARNESS_TESTS and a test-<name> rule for each
HARNESS_TESTS :=
include $(wildcard dv/harness/*.mk dv/unit/*/*.mk syn/syn.mk dv/coverage/coverage.mk dv/formal/formal.mk)
TESTS := model $(UNIT_TESTS) $(HARNESS_TESTS)

require = command -v $(1) > /dev/null || { echo "error: $(1) not found on PATH" >&2; exit 1; }
require_file = test -f $(1) || { echo "error: $(1) missing" >&2; exit 1; }

.PHONY: all lint elab test accuracy mutants clean FORCE

all: lint test elab

# Lint
lint: $(BUILDS:%=lint-%)

lint-%: FORCE
	@$(call require_file,$(FILELIST_$*))
	@$(call require,verilator)
	@$(call require,slang)
	verilator --lint-only -Wall $(WAIVERS) -f $(FILELIST_$*) --top-module $(TOP)
	slang -q -Werror -f $(FILELIST_$*) --top $(TOP)

# Elaboration
elab: $(BUILDS:%=elab-%)

# yosys-slang drives a variable that is never assigned with X, which check
# cannot see, so slang's own analysis covers those and inferred latches first.
elab-%: FORCE
	@$(call require_file,$(FILELIST_$*))
	@$(call require,slang)
	@$(call require,yosys)
	slang -q -D SYNTHESIS -Werror -Winferred-latch -Wunassigned-variable -Wundriven-net \
		-f $(FILELIST_$*) --top $(TOP)
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$*.log \
		-p 'read_slang -D SYNTHESIS --top $(TOP) -f $(FILELIST_$*); hierarchy -check -top $(TOP); script syn/elab.ys'

# Tests. A test listed in KNOWN_FAIL fails today and stands in the README's
# known issues: it still runs on every `make test` and reports its result, but
# does not stop the run.
KNOWN_FAIL :=
# Under load the bound from the last sample beat includes the wait for another context's group
KNOWN_FAIL += top-iso_latency_loaded
# Wrong LLRs beside a context of one-vector blocks on the full build
KNOWN_FAIL += top-iso_qr_share

test: $(patsubst %,test-%,$(filter-out $(KNOWN_FAIL),$(TESTS))) known-fail

known-fail: FORCE
	@mkdir -p $(BUILD)
	@for name in $(KNOWN_FAIL); do \
		if $(MAKE) --no-print-directory test-$$name > $(BUILD)/known-$$name.log 2>&1; then \
			echo "known issue test-$$name now passes: take it off KNOWN_FAIL"; \
		else \
			echo "known issue: test-$$name fails as listed, log in $(BUILD)/known-$$name.log"; \
		fi; \
	done

# Unit testbench $(2) built into $(BUILD)/$(1) with extra flags $(3). It passes
# on exit status 0 with a PASS line and no line containing FAIL or Error.
define unit_test
	@$(call require,verilator)
	@$(call require_file,dv/unit/$(2)/tb_$(2).sv)
	mkdir -p $(BUILD)/$(1)
	verilator --binary --timing $(VERILATOR_SIM_FLAGS) $(3) \
		-f dv/unit/$(2)/files.f dv/unit/$(2)/tb_$(2).sv --top-module tb_$(2) \
		--Mdir $(BUILD)/$(1) -o sim > $(BUILD)/$(1)/build.log 2>&1 \
		|| { tail -n 40 $(BUILD)/$(1)/build.log; exit 1; }
	$(BUILD)/$(1)/sim $(SIM_RUN_FLAGS) 2>&1 | tee $(BUILD)/$(1)/sim.log
	grep -qx PASS $(BUILD)/$(1)/sim.log && ! grep -q 'FAIL\|Error' $(BUILD)/$(1)/sim.log \
		|| { echo "error: test-$(1) failed" >&2; exit 1; }
endef

test-%: FORCE
	$(call unit_test,$*,$*,)

# Reference models: self tests, NumPy cross-check of the sorted QR, accuracy
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror
MODEL_HEADERS := $(wildcard dv/model/*.h)

$(BUILD)/model/%: dv/model/%.cpp dv/model/jmd_model.cpp dv/model/jmd_double.cpp $(MODEL_HEADERS)
	@$(call require,g++)
	mkdir -p $(@D)
	g++ $(MODEL_CXXFLAGS) -pthread -o $@ $(filter %.cpp,$^)

test-model: $(BUILD)/model/test_model $(BUILD)/model/jmd_modeltool FORCE
	@$(call require,python3)
	$(BUILD)/model/test_model
	python3 dv/model/qr_check.py --tool $(BUILD)/model/jmd_modeltool

accuracy: $(BUILD)/model/accuracy FORCE
	$(BUILD)/model/accuracy

# Deliberate one-line test bugs, each applied to a copy of the tree
mutants: FORCE
	@$(call require,python3)
	python3 dv/mutants/mutants.py run --build $(abspath $(BUILD)) $(if $(filter-out default file,$(origin JOBS)),--jobs $(JOBS))

# Same testbench with the RAM wrappers mapped onto the macro models
test-common-macro: FORCE
	$(call unit_test,common-macro,common,+define+JMD_ASAP7 -f rtl/asap7/asap7_models.f)

clean:
	rm -rf $(BUILD)

FORCE:
