# Level stage pair C++ testbench against the bit-exact model, per build and
# stage. Include from the top Makefile, or run alone:
# make -f dv/unit/lvl/lvl.mk test-lvl

BUILD ?= build
SEED ?= 1
JOBS ?= 2
WAIVERS ?= rtl/lint_waivers.vlt
HARNESS_TESTS ?=

LVL_STAGES_full := 0 5 10 15
LVL_STAGES_reduced := 0 3 7
LVL_TESTS := $(foreach b,full reduced,$(foreach s,$(LVL_STAGES_$(b)),lvl-$(b)-s$(s)))
LVL_DEFINE_full :=
LVL_DEFINE_reduced := JMD_REDUCED

HARNESS_TESTS += $(LVL_TESTS)

.PHONY: test-lvl
test-lvl: $(LVL_TESTS:%=test-%)

# test-lvl-<build>-s<stage>
test-lvl-%: FORCE
	$(eval lvl_build := $(word 1,$(subst -s, ,$*)))
	$(eval lvl_stage := $(word 2,$(subst -s, ,$*)))
	$(eval lvl_dir := $(BUILD)/lvl-$*)
	$(eval lvl_def := $(LVL_DEFINE_$(lvl_build)))
	mkdir -p $(lvl_dir)
	verilator --cc --exe --build --assert -Wall -Wno-fatal $(WAIVERS) \
		--x-assign unique --x-initial unique -j $(JOBS) \
		$(if $(lvl_def),+define+$(lvl_def)) -GSTAGE=$(lvl_stage) \
		-CFLAGS "-O1 -DSTAGE=$(lvl_stage) $(if $(lvl_def),-D$(lvl_def)) \
		-I$(CURDIR)/dv/unit/bmrg -I$(CURDIR)/dv/model" \
		-f dv/unit/lvl/files.f dv/unit/lvl/tb_lvl.cpp dv/model/jmd_model.cpp \
		--top-module tb_lvl_top --Mdir $(lvl_dir) -o sim > $(lvl_dir)/build.log 2>&1 \
		|| { tail -n 40 $(lvl_dir)/build.log; exit 1; }
	$(lvl_dir)/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) 2>&1 | tee $(lvl_dir)/sim.log
	grep -qx PASS $(lvl_dir)/sim.log && ! grep -q 'FAIL\|Error' $(lvl_dir)/sim.log \
		|| { echo "error: test-lvl-$* failed" >&2; exit 1; }

FORCE:
