# jmd_sqrd C++ testbench against the bit-exact model, per build

SQRD_TESTS := sqrd-full sqrd-reduced
SQRD_DEFINE_full :=
SQRD_DEFINE_reduced := JMD_REDUCED

HARNESS_TESTS += $(SQRD_TESTS)

.PHONY: test-sqrd
test-sqrd: $(SQRD_TESTS:%=test-%)

$(SQRD_TESTS:%=test-%): test-sqrd-%: FORCE
	$(eval sqrd_dir := $(BUILD)/sqrd-$*)
	$(eval sqrd_def := $(SQRD_DEFINE_$*))
	mkdir -p $(sqrd_dir)
	verilator --cc --exe --build --assert -Wall -Wno-fatal $(WAIVERS) dv/unit/sqrd/lint.vlt \
		--x-assign unique --x-initial unique -j $(JOBS) $(if $(sqrd_def),+define+$(sqrd_def)) \
		-CFLAGS "-O2 $(if $(sqrd_def),-D$(sqrd_def)) -I$(CURDIR)/dv/model" \
		-f dv/unit/sqrd/files.f dv/unit/sqrd/tb_sqrd.cpp dv/model/jmd_model.cpp \
		--top-module jmd_sqrd --Mdir $(sqrd_dir) -o sim > $(sqrd_dir)/build.log 2>&1 \
		|| { tail -n 40 $(sqrd_dir)/build.log; exit 1; }
	$(sqrd_dir)/sim +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) 2>&1 | tee $(sqrd_dir)/sim.log
	grep -qx PASS $(sqrd_dir)/sim.log && ! grep -q 'FAIL\|Error' $(sqrd_dir)/sim.log \
		|| { echo "error: test-sqrd-$* failed" >&2; exit 1; }
