# jmd_top C++ harness: one binary per build, one make target per test.
# test-top-<name> runs on the full build, test-top-reduced-<name> on the
# reduced one, and test-top-selftest checks the harness models against a
# behavioural stand-in without the RTL.

TB_DIR := dv/tb
TB_SELF_SOURCES := $(TB_DIR)/tb_standin.cpp $(TB_DIR)/tb_selftest.cpp
TB_COMMON_SOURCES := $(filter-out $(TB_SELF_SOURCES) $(TB_DIR)/tb_main.cpp,$(wildcard $(TB_DIR)/*.cpp)) \
	dv/model/jmd_model.cpp
TB_HEADERS := $(wildcard $(TB_DIR)/*.h) dv/model/jmd_model.h
TB_RTL := $(wildcard rtl/*.sv rtl/*.f rtl/common/*.sv rtl/common/*.f) $(WAIVERS)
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

# The RTL is verilated into a library once per build, and the harness is
# compiled and linked against it, so a harness change does not rebuild the RTL.
TB_VROOT := $(shell verilator --getenv VERILATOR_ROOT 2> /dev/null)
TB_CXXFLAGS := -std=gnu++17 -O1 -faligned-new -I$(TB_DIR) -Idv/model \
	-I$(TB_VROOT)/include -I$(TB_VROOT)/include/vltstd \
	-DVM_COVERAGE=0 -DVM_SC=0 -DVM_TRACE=0 -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0

$(BUILDS:%=$(BUILD)/tb_%/model/libVjmd_top.a): $(BUILD)/tb_%/model/libVjmd_top.a: $(TB_RTL)
	@$(call require,verilator)
	@$(call require_file,$(FILELIST_$*))
	mkdir -p $(@D)
	verilator --cc --build $(VERILATOR_SIM_FLAGS) -f $(FILELIST_$*) --top-module $(TOP) \
		-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
		--Mdir $(@D) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(BUILDS:%=$(BUILD)/tb_%/tb): $(BUILD)/tb_%/tb: $(BUILD)/tb_%/model/libVjmd_top.a \
		$(TB_DIR)/tb_main.cpp $(TB_COMMON_SOURCES) $(TB_HEADERS)
	$(CXX) $(TB_CXXFLAGS) -I$(BUILD)/tb_$*/model $(TB_CDEFINE_$*) -o $@ \
		$(TB_DIR)/tb_main.cpp $(TB_COMMON_SOURCES) \
		$(BUILD)/tb_$*/model/libVjmd_top.a $(BUILD)/tb_$*/model/libverilated.a -pthread -latomic

$(BUILD)/tb_self/tb_selftest: $(TB_SELF_SOURCES) $(TB_COMMON_SOURCES) $(TB_HEADERS)
	mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -I$(TB_DIR) -Idv/model -o $@ $(TB_SELF_SOURCES) $(TB_COMMON_SOURCES)

# A test passes on exit status 0 with a PASS line and no FAIL or Error line
define top_run
	mkdir -p $(BUILD)/tb_$(1)/logs
	$(BUILD)/tb_$(1)/tb $(SIM_RUN_FLAGS) +test=$(2) 2>&1 | tee $(BUILD)/tb_$(1)/logs/$(2).log
	grep -qx PASS $(BUILD)/tb_$(1)/logs/$(2).log && ! grep -q 'FAIL\|Error' $(BUILD)/tb_$(1)/logs/$(2).log \
		|| { echo "error: $(3) failed" >&2; exit 1; }
endef

test-top-selftest: $(BUILD)/tb_self/tb_selftest FORCE
	$(BUILD)/tb_self/tb_selftest +seed=$(SEED) 2>&1 | tee $(BUILD)/tb_self/selftest.log
	grep -qx PASS $(BUILD)/tb_self/selftest.log || { echo "error: test-top-selftest failed" >&2; exit 1; }

$(TOP_TESTS_REDUCED:%=test-top-reduced-%): test-top-reduced-%: $(BUILD)/tb_reduced/tb FORCE
	$(call top_run,reduced,$*,test-top-reduced-$*)

$(TOP_TESTS:%=test-top-%): test-top-%: $(BUILD)/tb_full/tb FORCE
	$(call top_run,full,$*,test-top-$*)

# Figures: the latency and rate tests print them, and fail when a target is missed
measure-latency: $(BUILD)/tb_full/tb FORCE
	mkdir -p $(BUILD)/tb_full/logs
	$(BUILD)/tb_full/tb $(SIM_RUN_FLAGS) +test=latency > $(BUILD)/tb_full/logs/measure-latency.log 2>&1 \
		|| status=$$?; grep '^latency:\|^FAIL' $(BUILD)/tb_full/logs/measure-latency.log; exit $${status:-0}

measure-rate: $(BUILD)/tb_full/tb FORCE
	mkdir -p $(BUILD)/tb_full/logs
	$(BUILD)/tb_full/tb $(SIM_RUN_FLAGS) +test=rate_one_ctx > $(BUILD)/tb_full/logs/measure-rate.log 2>&1 \
		|| status=$$?; grep '^rate:\|^FAIL' $(BUILD)/tb_full/logs/measure-rate.log; exit $${status:-0}
	$(BUILD)/tb_full/tb $(SIM_RUN_FLAGS) +test=withhold > $(BUILD)/tb_full/logs/measure-withhold.log 2>&1 \
		|| status=$$?; grep '^withhold:\|^FAIL' $(BUILD)/tb_full/logs/measure-withhold.log; exit $${status:-0}
