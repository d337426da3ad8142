# jmd_top C++ harness: one binary per build, one make target per test.
# test-top-<name> runs on the full build, test-top-reduced-<name> on the
# reduced one, and test-top-selftest checks the harness models against a
# behavioural stand-in without the RTL.

TB_DIR := dv/tb
TB_SELF_SOURCES := $(TB_DIR)/tb_standin.cpp $(TB_DIR)/tb_selftest.cpp
TB_COMMON_SOURCES := $(filter-out $(TB_SELF_SOURCES) $(TB_DIR)/tb_main.cpp,$(wildcard $(TB_DIR)/*.cpp)) \
	dv/model/jmd_model.cpp
TB_HEADERS := $(wildcard $(TB_DIR)/*.h) dv/model/jmd_model.h
TB_RTL := $(wildcard rtl/*.sv rtl/*.f rtl/common/*.sv rtl/common/*.f rtl/asap7/*.sv rtl/asap7/*.f) $(WAIVERS)
TB_CDEFINE_full :=
TB_CDEFINE_reduced := -DJMD_REDUCED

# Other fragments in dv/harness/ (read before this one) add their own tests
# to TOP_TESTS and TOP_TESTS_REDUCED.
TOP_TESTS += smoke modes exhaustive noiseless_qam bank_reuse rate_one_ctx latency global_reset burst \
	multi withhold axi_error ctx_reset drain reconfig protocol regs llr_window
TOP_TESTS_REDUCED += smoke modes noiseless_qam burst multi withhold axi_error global_reset ctx_reset \
	drain reconfig protocol regs llr_window

HARNESS_TESTS += top-selftest $(TOP_TESTS:%=top-%) $(TOP_TESTS_REDUCED:%=top-reduced-%)

.PHONY: test-top test-top-reduced measure-latency measure-rate
test-top: test-top-selftest $(TOP_TESTS:%=test-top-%)
test-top-reduced: $(TOP_TESTS_REDUCED:%=test-top-reduced-%)

# The RTL is verilated into one library per build, which every test of that
# build links, so a harness change does not rebuild the RTL. The full build
# also carries line coverage and the cover points of dv/coverage, so that
# `make coverage` reads the very runs of `make test` instead of compiling the
# design a second time. Its runs write their coverage data beside their logs.
TB_COVER_FILES := dv/coverage/cover_points.sv dv/coverage/coverage.vlt
TB_VFLAGS_full := --coverage-line --coverage-user $(TB_COVER_FILES)
TB_VFLAGS_reduced :=

# RAM configuration
# Both builds are verilated with the RAM wrappers tiled from the macro models,
# as they are synthesized and laid out, so that make test, coverage and mutants
# check the design that is taped out. The flop arrays of the same wrappers
# above 4,096 bits are left to the unit testbench test-common, and the units'
# own testbenches run flops throughout. The gate build takes the models from
# its own file list.
TB_RAM_full := $(MACRO_FLAGS)
TB_RAM_reduced := $(MACRO_FLAGS)
TB_RAM_gate :=

# Both builds carry the latency monitor, which reports every group's issue to
# last LLR beat latency to the harness (dv/tb/tb_latency.cpp)
TB_MONITOR_FILES := $(TB_DIR)/tb_latency_monitor.sv
TB_MONITOR_full := $(TB_MONITOR_FILES)
TB_MONITOR_reduced := $(TB_MONITOR_FILES)

TB_EXTRA_full := dv/coverage/coverage_write.cpp
TB_EXTRA_reduced :=
TB_COVERAGE_full := 1
TB_COVERAGE_reduced := 0

TB_VROOT := $(shell verilator --getenv VERILATOR_ROOT 2> /dev/null)
TB_CXXFLAGS := -std=gnu++17 -O1 -faligned-new -I$(TB_DIR) -Idv/model \
	-I$(TB_VROOT)/include -I$(TB_VROOT)/include/vltstd \
	-DVM_SC=0 -DVM_TRACE=0 -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0

# The model is compiled at -O1 and its initialization code at -O0, because the
# default -Os takes longer to compile than all the tests take to run. Long
# functions are split, which makes -O1 about 40% faster here, and the files
# are grouped into a fixed number of units whatever JOBS is. The C++ build is
# a sub-make, so it takes its jobs from the top-level make. A source edited
# during the build leaves a library that no longer matches it, so the library
# is removed and the build fails.
TB_SPLIT_FLAGS := --output-split-cfuncs 2000 --output-groups 8

# The gate-level build of syn/syn.mk links the same harness to a netlist.
TB_BUILDS := $(BUILDS) gate

$(TB_BUILDS:%=$(BUILD)/tb_%/model/libVjmd_top.a): $(BUILD)/tb_%/model/libVjmd_top.a: $(TB_RTL) $(TB_COVER_FILES) \
		$(TB_MONITOR_FILES)
	@$(call require,verilator)
	@$(call require_file,$(FILELIST_$*))
	mkdir -p $(@D)
	sha256sum $(TB_RTL) $(TB_COVER_FILES) $(TB_MONITOR_FILES) > $(@D)/sources.sha256
	verilator --cc $(VERILATOR_SIM_FLAGS) $(TB_SPLIT_FLAGS) $(TB_RAM_$*) -f $(FILELIST_$*) $(TB_VFLAGS_$*) \
		$(TB_MONITOR_$*) \
		--top-module $(TOP) \
		--Mdir $(@D) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }
	$(MAKE) -C $(@D) -f V$(TOP).mk OPT_FAST=-O1 OPT_SLOW=-O0 >> $(@D)/build.log 2>&1 \
		|| { tail -n 40 $(@D)/build.log; exit 1; }
	sha256sum --check --status $(@D)/sources.sha256 \
		|| { rm -f $@; echo "error: a source changed during the build of $@" >&2; exit 1; }

$(TB_BUILDS:%=$(BUILD)/tb_%/tb): $(BUILD)/tb_%/tb: $(BUILD)/tb_%/model/libVjmd_top.a \
		$(TB_DIR)/tb_main.cpp $(TB_COMMON_SOURCES) $(TB_HEADERS) dv/coverage/coverage_write.cpp
	$(CXX) $(TB_CXXFLAGS) -I$(BUILD)/tb_$*/model $(TB_CDEFINE_$*) -DVM_COVERAGE=$(TB_COVERAGE_$*) -o $@ \
		$(TB_DIR)/tb_main.cpp $(TB_COMMON_SOURCES) $(TB_EXTRA_$*) \
		$(BUILD)/tb_$*/model/libVjmd_top.a $(BUILD)/tb_$*/model/libverilated.a -pthread -latomic

$(BUILD)/tb_self/tb_selftest: $(TB_SELF_SOURCES) $(TB_COMMON_SOURCES) $(TB_HEADERS)
	mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -I$(TB_DIR) -Idv/model -o $@ $(TB_SELF_SOURCES) $(TB_COMMON_SOURCES)

test-top-selftest: $(BUILD)/tb_self/tb_selftest FORCE
	$(BUILD)/tb_self/tb_selftest +seed=$(SEED) 2>&1 | tee $(BUILD)/tb_self/selftest.log
	grep -qx PASS $(BUILD)/tb_self/selftest.log || { echo "error: test-top-selftest failed" >&2; exit 1; }

# Runs. $(BUILD)/tb_<build>/runs/<test>.s<seed>.rc holds the exit status of
# one run, next to its .log and, on the full build, its .dat. Each run is made
# once per make invocation and then read by every target that needs it, for
# example by test-top-smoke and by coverage at the default seed. A hung run
# is stopped after TOP_TIMEOUT seconds and fails.
TOP_TIMEOUT := 1800

define top_run_file
	@mkdir -p $(@D)
	rm -f $(@:.rc=.dat)
	status=0; timeout $(TOP_TIMEOUT) $(BUILD)/tb_$(1)/tb +verilator+rand+reset+2 \
		+verilator+seed+$(subst .s,,$(suffix $*)) +seed=$(subst .s,,$(suffix $*)) +test=$(basename $*) \
		+verilator+coverage+file+$(@:.rc=.dat) > $(@:.rc=.log) 2>&1 || status=$$?; \
		echo $$status > $@
endef

$(BUILD)/tb_full/runs/%.rc: $(BUILD)/tb_full/tb FORCE
	$(call top_run_file,full)

$(BUILD)/tb_reduced/runs/%.rc: $(BUILD)/tb_reduced/tb FORCE
	$(call top_run_file,reduced)

# Test $(2) on build $(1), judged as $(3), for fragments that keep their own
# targets outside TOP_TESTS, such as long measurements
define top_run
	mkdir -p $(BUILD)/tb_$(1)/logs
	$(BUILD)/tb_$(1)/tb $(SIM_RUN_FLAGS) +test=$(2) +verilator+coverage+file+$(BUILD)/tb_$(1)/logs/$(2).dat \
		2>&1 | tee $(BUILD)/tb_$(1)/logs/$(2).log
	grep -qx PASS $(BUILD)/tb_$(1)/logs/$(2).log && ! grep -q 'FAIL\|Error' $(BUILD)/tb_$(1)/logs/$(2).log \
		|| { echo "error: $(3) failed" >&2; exit 1; }
endef

# A test passes on exit status 0 with a PASS line and no FAIL or Error line
top_passed = read -r status < $(1) && [ "$$status" = 0 ] && grep -qx PASS $(1:.rc=.log) \
	&& ! grep -q 'FAIL\|Error' $(1:.rc=.log)

define top_verdict
	@cat $(<:.rc=.log)
	@$(call top_passed,$<) || { echo "error: $(1) failed (exit status $$(cat $<))" >&2; exit 1; }
endef

$(TOP_TESTS:%=test-top-%): test-top-%: $(BUILD)/tb_full/runs/%.s$(SEED).rc
	$(call top_verdict,$@)

$(TOP_TESTS_REDUCED:%=test-top-reduced-%): test-top-reduced-%: $(BUILD)/tb_reduced/runs/%.s$(SEED).rc
	$(call top_verdict,$@)

# Known failures of top-level tests report the run and never stop the build
define known_verdict
	@if $(call top_passed,$<); then \
		echo "known issue $(1) now passes: take it off KNOWN_FAIL"; \
	else \
		echo "known issue: $(1) fails as listed (exit status $$(cat $<)), log in $(<:.rc=.log)"; \
	fi
endef

$(filter $(TOP_TESTS:%=known-top-%),$(KNOWN_FAIL:%=known-%)): known-top-%: $(BUILD)/tb_full/runs/%.s$(SEED).rc
	$(call known_verdict,test-top-$*)

$(filter $(TOP_TESTS_REDUCED:%=known-top-reduced-%),$(KNOWN_FAIL:%=known-%)): \
		known-top-reduced-%: $(BUILD)/tb_reduced/runs/%.s$(SEED).rc
	$(call known_verdict,test-top-reduced-$*)

# A known failure among the fragments' own top-level targets runs in a
# sub-make (the known-% rule of the Makefile), after its harness is built here
KNOWN_OWN := $(filter-out $(TOP_TESTS:%=top-%) $(TOP_TESTS_REDUCED:%=top-reduced-%),$(filter top-%,$(KNOWN_FAIL)))
$(patsubst %,known-%,$(filter top-reduced-%,$(KNOWN_OWN))): $(BUILD)/tb_reduced/tb
$(patsubst %,known-%,$(filter-out top-reduced-%,$(KNOWN_OWN))): $(BUILD)/tb_full/tb

# Figures: the latency and rate tests print them, and fail when a target is missed
measure-latency: $(BUILD)/tb_full/runs/latency.s$(SEED).rc
	grep '^latency:\|^FAIL' $(<:.rc=.log) || true
	@$(call top_passed,$<)

measure-rate: $(BUILD)/tb_full/runs/rate_one_ctx.s$(SEED).rc $(BUILD)/tb_full/runs/withhold.s$(SEED).rc
	grep '^rate:\|^FAIL' $(<:.rc=.log) || true
	grep '^withhold:\|^FAIL' $(word 2,$(^:.rc=.log)) || true
	@$(call top_passed,$<)
	@$(call top_passed,$(word 2,$^))
