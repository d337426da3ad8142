# The committed-share shortfall of jmd_sched with egress read-out held back in
# bursts, replayed at the seed and sizes that showed it (see the known issues)
HARNESS_TESTS += sched-shortfall

test-sched-shortfall: FORCE
	@$(call require,verilator)
	mkdir -p $(BUILD)/sched-shortfall
	verilator --cc --exe --main --timing $(VERILATOR_SIM_FLAGS) \
		-f dv/unit/sched/files.f dv/unit/sched/tb_sched.sv --top-module tb_sched \
		--Mdir $(BUILD)/sched-shortfall -o sim > $(BUILD)/sched-shortfall/build.log 2>&1 \
		|| { tail -n 40 $(BUILD)/sched-shortfall/build.log; exit 1; }
	$(MAKE) -C $(BUILD)/sched-shortfall -f Vtb_sched.mk OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
		>> $(BUILD)/sched-shortfall/build.log 2>&1 || { tail -n 40 $(BUILD)/sched-shortfall/build.log; exit 1; }
	$(BUILD)/sched-shortfall/sim +verilator+rand+reset+2 +verilator+seed+4 +seed=4 +only=commit_shortfall 2>&1 \
		| tee $(BUILD)/sched-shortfall/sim.log
	grep -qx PASS $(BUILD)/sched-shortfall/sim.log && ! grep -q 'FAIL\|Error' $(BUILD)/sched-shortfall/sim.log \
		|| { echo "error: test-sched-shortfall failed" >&2; exit 1; }
