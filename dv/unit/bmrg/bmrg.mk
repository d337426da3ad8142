# jmd_bmrg C++ testbench, per build and stage. Include from the top Makefile,
# or run alone: make -f dv/unit/bmrg/bmrg.mk test-bmrg

BUILD ?= build
SEED ?= 1
JOBS ?= 2
WAIVERS ?= rtl/lint_waivers.vlt
HARNESS_TESTS ?=

BMRG_STAGES_full := 0 1 15
BMRG_STAGES_reduced := 0 7
BMRG_TESTS := $(foreach b,full reduced,$(foreach s,$(BMRG_STAGES_$(b)),bmrg-$(b)-s$(s)))
BMRG_DEFINE_full :=
BMRG_DEFINE_reduced := JMD_REDUCED

HARNESS_TESTS += $(BMRG_TESTS)

.PHONY: test-bmrg
test-bmrg: $(BMRG_TESTS:%=test-%)

# test-bmrg-<build>-s<stage>
test-bmrg-%: FORCE
	$(eval bmrg_build := $(word 1,$(subst -s, ,$*)))
	$(eval bmrg_stage := $(word 2,$(subst -s, ,$*)))
	$(eval bmrg_dir := $(BUILD)/bmrg-$*)
	$(eval bmrg_def := $(BMRG_DEFINE_$(bmrg_build)))
	mkdir -p $(bmrg_dir)
	verilator --cc --exe --build --assert -Wall -Wno-fatal $(WAIVERS) \
		--x-assign unique --x-initial unique -j $(JOBS) \
		$(if $(bmrg_def),+define+$(bmrg_def)) -GSTAGE=$(bmrg_stage) \
		-CFLAGS "-O1 -DSTAGE=$(bmrg_stage) $(if $(bmrg_def),-D$(bmrg_def)) -I$(CURDIR)/dv/unit/bmrg" \
		-f dv/unit/bmrg/files.f dv/unit/bmrg/tb_bmrg.cpp --top-module jmd_bmrg \
		--Mdir $(bmrg_dir) -o sim > $(bmrg_dir)/build.log 2>&1 \
		|| { tail -n 40 $(bmrg_dir)/build.log; exit 1; }
	$(bmrg_dir)/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) 2>&1 | tee $(bmrg_dir)/sim.log
	grep -qx PASS $(bmrg_dir)/sim.log && ! grep -q 'FAIL\|Error' $(bmrg_dir)/sim.log \
		|| { echo "error: test-bmrg-$* failed" >&2; exit 1; }

FORCE:
