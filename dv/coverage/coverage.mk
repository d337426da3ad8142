# Line, branch and cover-point coverage of jmd_top from the harness tests

COV_DIR := $(BUILD)/coverage
COV_SEED := 1
COV_TEST_TIMEOUT := 300
COV_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(COV_SEED) +seed=$(COV_SEED)

# Harness sources are used in place, as tb.mk builds them
COV_TB_SOURCES := $(filter-out dv/tb/tb_standin.cpp dv/tb/tb_selftest.cpp,$(wildcard dv/tb/*.cpp)) \
	dv/model/jmd_model.cpp
COV_TB_HEADERS := $(wildcard dv/tb/*.h) dv/model/jmd_model.h
COV_RTL := $(wildcard rtl/*.sv rtl/*.f rtl/common/*.sv rtl/common/*.f) $(WAIVERS)
COV_FILES := dv/coverage/cover_points.sv dv/coverage/coverage.vlt

# Line coverage in this Verilator also gives the branch points. The model's
# initialization code is compiled at -O0 and its evaluation at -O1, because the
# default -Os takes longer to compile than all the tests take to run.
COV_VERILATOR_FLAGS := $(VERILATOR_SIM_FLAGS) dv/coverage/coverage.vlt --coverage-line --coverage-user \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
COV_VROOT := $(shell verilator --getenv VERILATOR_ROOT 2> /dev/null)
COV_CXXFLAGS := -std=gnu++17 -O1 -faligned-new -Idv/tb -Idv/model -I$(COV_DIR)/model \
	-I$(COV_VROOT)/include -I$(COV_VROOT)/include/vltstd \
	-DVM_COVERAGE=1 -DVM_SC=0 -DVM_TRACE=0 -DVM_TRACE_FST=0 -DVM_TRACE_VCD=0

.PHONY: coverage

$(COV_DIR)/model/libVjmd_top.a: $(COV_RTL) $(COV_FILES)
	@$(call require,verilator)
	@$(call require_file,$(FILELIST_full))
	mkdir -p $(@D)
	@# The report reads the sources again, so it checks that they are still the ones verilated
	sha256sum $(COV_RTL) $(COV_FILES) > $(@D)/sources.sha256
	verilator --cc --build $(COV_VERILATOR_FLAGS) -f $(FILELIST_full) dv/coverage/cover_points.sv \
		--top-module $(TOP) --Mdir $(@D) > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_DIR)/tb: $(COV_DIR)/model/libVjmd_top.a dv/coverage/coverage_write.cpp $(COV_TB_SOURCES) $(COV_TB_HEADERS)
	$(CXX) $(COV_CXXFLAGS) -o $@ $(COV_TB_SOURCES) dv/coverage/coverage_write.cpp \
		$(COV_DIR)/model/libVjmd_top.a $(COV_DIR)/model/libverilated.a -pthread -latomic

# One run per test. A failing run does not stop the others. Its exit status
# goes into the .rc file, and coverage.py fails on it.
$(COV_DIR)/runs/%.rc: $(COV_DIR)/tb
	@mkdir -p $(@D)
	rm -f $(@D)/$*.dat
	status=0; timeout $(COV_TEST_TIMEOUT) $(COV_DIR)/tb $(COV_RUN_FLAGS) +test=$* \
		+verilator+coverage+file+$(@D)/$*.dat > $(@D)/$*.log 2>&1 || status=$$?; \
		echo $$status > $@; echo "coverage run $*: exit status $$status"

coverage: FORCE
	@$(call require,verilator_coverage)
	@$(call require,python3)
	@test -n "$(TOP_TESTS)" || { echo "error: TOP_TESTS is empty, the harness fragment is missing" >&2; exit 1; }
	@# A source edited while it was being verilated leaves an older model behind
	@sha256sum --check --status $(COV_DIR)/model/sources.sha256 2> /dev/null \
		|| rm -f $(COV_DIR)/model/libVjmd_top.a
	@# The runs go through a sub-make so that they take JOBS slots even without -j
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j$(JOBS) \
		$(addprefix $(COV_DIR)/runs/,$(addsuffix .rc,$(TOP_TESTS)))
	python3 dv/coverage/coverage.py --build $(COV_DIR) --tests "$(TOP_TESTS)" \
		--exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.sv
