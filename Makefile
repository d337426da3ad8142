# Juvisy-MUD lint, tests, elaboration, coverage and proofs

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DELETE_ON_ERROR:

BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc 2> /dev/null || echo 2)

# Independent targets run JOBS at a time and print their output in one piece
# each. Verilator's C++ builds run as sub-makes, so they share the same slots.
MAKEFLAGS += -j$(JOBS) --output-sync=target

TOP := jmd_top
WAIVERS := rtl/lint_waivers.vlt

# Shipped builds
BUILDS := full reduced
FILELIST_full := rtl/jmd_full.f
FILELIST_reduced := rtl/jmd_reduced.f

# Configuration that synthesis and layout use (syn/config.mk): the large RAM
# wrappers are tiled from the ASAP7 macros, here their simulation models
MACRO_FLAGS := +define+JMD_ASAP7 -f rtl/asap7/asap7_models.f

# Simulation flags, also used by the C++ harness builds
VERILATOR_SIM_FLAGS := --assert -Wall -Wno-fatal $(WAIVERS) \
	--x-assign unique --x-initial unique --timescale 1ns/1ps -j $(JOBS)
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

# Tests run by `make test`, each through its own test-<name> target
UNIT_TESTS := common common-macro chst rot soft pool axi csr sched ctx

# A test listed in KNOWN_FAIL fails today and stands in the README's known
# issues. It still runs on every `make test` and reports its result, but does
# not stop the run.
KNOWN_FAIL := sched-shortfall

# C++ testbenches: a fragment dv/harness/*.mk or dv/unit/*/*.mk adds names to
# HARNESS_TESTS and a test-<name> rule for each. The other harness fragments
# add top-level tests to TOP_TESTS, so they are read before tb.mk.
HARNESS_TESTS :=
include $(filter-out dv/harness/tb.mk,$(sort $(wildcard dv/harness/*.mk))) dv/harness/tb.mk
include $(wildcard dv/unit/*/*.mk syn/syn.mk dv/coverage/coverage.mk dv/formal/formal.mk)
TESTS := model $(UNIT_TESTS) $(HARNESS_TESTS)

require = command -v $(1) > /dev/null || { echo "error: $(1) not found on PATH" >&2; exit 1; }
require_file = test -f $(1) || { echo "error: $(1) missing" >&2; exit 1; }

.PHONY: all lint elab test accuracy accuracy-apriori mutants clean FORCE

all: lint test elab

# Lint
lint: $(BUILDS:%=lint-%) lint-format

# Every RTL file must already be in Verible's format
lint-format: FORCE
	@$(call require,verible-verilog-format)
	status=0; for file in $(wildcard rtl/*.sv rtl/common/*.sv rtl/asap7/*.sv); do \
		verible-verilog-format --verify $$file > /dev/null 2>&1 \
			|| { echo "error: $$file is not in Verible's format" >&2; status=1; }; \
	done; exit $$status

# Each build with flop arrays and with the macro models
lint-%: FORCE
	@$(call require_file,$(FILELIST_$*))
	@$(call require,verilator)
	@$(call require,slang)
	verilator --lint-only -Wall $(WAIVERS) -f $(FILELIST_$*) --top-module $(TOP)
	verilator --lint-only -Wall $(WAIVERS) $(MACRO_FLAGS) -f $(FILELIST_$*) --top-module $(TOP)
	slang -q -Werror -f $(FILELIST_$*) --top $(TOP)
	slang -q -Werror $(MACRO_FLAGS) -f $(FILELIST_$*) --top $(TOP)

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

# Top-level tests come first, so that the long harness library builds start early
test: $(patsubst %,test-%,$(filter-out $(KNOWN_FAIL),$(filter top-%,$(TESTS)) $(filter-out top-%,$(TESTS)))) \
	$(KNOWN_FAIL:%=known-%)

# A known failure reports its result and never stops the build. Top-level
# tests read their run as test-top-<name> does (dv/harness/tb.mk), and any
# other test runs in a sub-make.
known-%: FORCE
	@mkdir -p $(BUILD)
	@if $(MAKE) --no-print-directory test-$* > $(BUILD)/known-$*.log 2>&1; then \
		echo "known issue test-$* now passes: take it off KNOWN_FAIL"; \
	else \
		echo "known issue: test-$* fails as listed, log in $(BUILD)/known-$*.log"; \
	fi

# Unit testbench $(2) built into $(BUILD)/$(1) with extra flags $(3). It passes
# on exit status 0 with a PASS line and no line containing FAIL or Error. The
# runs take well under a second, so the C++ is compiled without optimization.
define unit_test
	@$(call require,verilator)
	@$(call require_file,dv/unit/$(2)/tb_$(2).sv)
	mkdir -p $(BUILD)/$(1)
	verilator --cc --exe --main --timing $(VERILATOR_SIM_FLAGS) $(3) \
		-f dv/unit/$(2)/files.f dv/unit/$(2)/tb_$(2).sv --top-module tb_$(2) \
		--Mdir $(BUILD)/$(1) -o sim > $(BUILD)/$(1)/build.log 2>&1 \
		|| { tail -n 40 $(BUILD)/$(1)/build.log; exit 1; }
	$(MAKE) -C $(BUILD)/$(1) -f Vtb_$(2).mk OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
		>> $(BUILD)/$(1)/build.log 2>&1 || { tail -n 40 $(BUILD)/$(1)/build.log; exit 1; }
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

# Extrinsic mutual information with a priori LLRs, at the reset LLR_SCALE and at 64
accuracy-apriori: $(BUILD)/model/accuracy FORCE
	status=0; \
	$(BUILD)/model/accuracy --apriori --llr-scale 16 || status=1; \
	$(BUILD)/model/accuracy --apriori --llr-scale 64 || status=1; \
	exit $$status

# Deliberate one-line test bugs, each applied to a copy of the tree
mutants: FORCE
	@$(call require,python3)
	python3 dv/mutants/mutants.py run --build $(abspath $(BUILD)) $(if $(filter-out default file,$(origin JOBS)),--jobs $(JOBS))

# Same testbench with the RAM wrappers mapped onto the macro models
test-common-macro: FORCE
	$(call unit_test,common-macro,common,$(MACRO_FLAGS))

clean:
	rm -rf $(BUILD)

FORCE:
