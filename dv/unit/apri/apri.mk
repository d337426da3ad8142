# jmd_apri SV testbench in both builds, at about the pipeline's delay and at
# the ends of the delay range. Include from the top Makefile, or run alone:
# make -f dv/unit/apri/apri.mk test-apri

BUILD ?= build
SEED ?= 1
JOBS ?= 2
WAIVERS ?= rtl/lint_waivers.vlt
HARNESS_TESTS ?=

APRI_TESTS := apri-full-d300 apri-reduced-d160 apri-reduced-d40 apri-full-d480
APRI_DEFINE_full :=
APRI_DEFINE_reduced := JMD_REDUCED

HARNESS_TESTS += $(APRI_TESTS)

.PHONY: test-apri
test-apri: $(APRI_TESTS:%=test-%)

# test-apri-<build>-d<delay>
test-apri-%: FORCE
	$(eval apri_build := $(word 1,$(subst -d, ,$*)))
	$(eval apri_delay := $(word 2,$(subst -d, ,$*)))
	$(eval apri_dir := $(BUILD)/apri-$*)
	$(eval apri_def := $(APRI_DEFINE_$(apri_build)))
	mkdir -p $(apri_dir)
	verilator --cc --exe --main --timing --assert -Wall -Wno-fatal $(WAIVERS) \
		--x-assign unique --x-initial unique --timescale 1ns/1ps -j $(JOBS) \
		$(if $(apri_def),+define+$(apri_def)) -GDELAY=$(apri_delay) \
		-f dv/unit/apri/files.f dv/unit/apri/tb_apri.sv --top-module tb_apri \
		--Mdir $(apri_dir) -o sim > $(apri_dir)/build.log 2>&1 \
		|| { tail -n 40 $(apri_dir)/build.log; exit 1; }
	$(MAKE) -C $(apri_dir) -f Vtb_apri.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
		>> $(apri_dir)/build.log 2>&1 || { tail -n 40 $(apri_dir)/build.log; exit 1; }
	$(apri_dir)/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) 2>&1 \
		| tee $(apri_dir)/sim.log
	grep -qx PASS $(apri_dir)/sim.log && ! grep -q 'FAIL\|Error' $(apri_dir)/sim.log \
		|| { echo "error: test-apri-$* failed" >&2; exit 1; }

FORCE:
