# Formal proofs (SymbiYosys) and their concurrent SVA in Verilator

FORMAL_DIR := dv/formal
FORMAL_OUT = $(BUILD)/formal

# Proofs as <sby file>-<task>
FORMAL_PROOFS := \
	fifo-flops fifo-ram \
	arb-n4 arb-n3 \
	pool-pages8 pool-pages4_ports2 \
	bank-stores3 \
	merge-n2_keep4 merge-n4_keep4 merge-n4_keep8 merge-n8_keep8 merge-n8_keep16 merge-n16_keep16 \
	axi-ctx4 \
	ingress-rules egress-rules ingress-chain egress-chain \
	apri-pages claim-ctx2

# Every sby file sets its own timeout, and this one catches a hung tool
FORMAL_TIMEOUT := 660
FORMAL_TOOLS := sby yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla

.PHONY: formal formal-sva formal-chain

# The summary gives, per proof, its engine and its depth. Every proof here is
# run in prove mode, so it holds for all time: by k-induction of that depth
# (smtbmc) or by property-directed reachability (abc pdr).
formal: $(FORMAL_PROOFS:%=formal-%) formal-sva
	@printf '%-20s %-7s %-16s %-30s %s\n' proof status engine depth seconds | tee $(FORMAL_OUT)/summary.txt
	@for proof in $(FORMAL_PROOFS); do \
		dir=$(FORMAL_OUT)/$${proof/-/_}; \
		read -r status rest < $$dir/status; \
		engine=$$(sed -n '/^\[engines\]/{n;p}' $$dir/config.sby); \
		mode=$$(sed -n 's/^mode //p' $$dir/config.sby); \
		depth=$$(sed -n 's/^depth //p' $$dir/config.sby); \
		case "$$mode $$engine" in \
			"prove abc pdr") bound="unbounded (pdr)" ;; \
			"prove smtbmc"*) bound="unbounded (induction, $${depth:-20})" ;; \
			*) echo "error: $$proof runs in mode $$mode with $$engine" >&2; exit 1 ;; \
		esac; \
		seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$dir/logfile.txt | tail -n 1); \
		printf '%-20s %-7s %-16s %-30s %s\n' $$proof $$status "$$engine" "$$bound" $$seconds; \
	done | tee -a $(FORMAL_OUT)/summary.txt

# The ownership proofs of the page users take minutes of solver time, and
# much longer on a busy machine, so their sby limit is 1,200 s
FORMAL_CHAIN_PROOFS := ingress-chain egress-chain
$(FORMAL_CHAIN_PROOFS:%=formal-%): FORMAL_TIMEOUT := 1260

formal-chain: $(FORMAL_CHAIN_PROOFS:%=formal-%)

# One sby task in a folder of its own, because two tasks of one sby file that
# share a prefix also share a status database and can collide when make runs
# them together. It passes only on return code 0 with PASS in the status file,
# so FAIL, ERROR, UNKNOWN, TIMEOUT and a missing status all stop the build.
formal-%: FORCE
	@for tool in $(FORMAL_TOOLS); do $(call require,$$tool); done
	@$(call require_file,$(FORMAL_DIR)/$(firstword $(subst -, ,$*)).sby)
	mkdir -p $(FORMAL_OUT)
	rc=0; TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -j 1 \
		-d $(FORMAL_OUT)/$(subst -,_,$*) \
		$(FORMAL_DIR)/$(firstword $(subst -, ,$*)).sby $(word 2,$(subst -, ,$*)) \
		> $(FORMAL_OUT)/$*.log 2>&1 || rc=$$?; \
	status=$(FORMAL_OUT)/$(subst -,_,$*)/status; \
	grep -h 'DONE\|failed assertion\|counterexample' $(FORMAL_OUT)/$*.log || true; \
	if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$status 2> /dev/null; then \
		echo "error: formal-$* did not pass (sby return code $$rc)" >&2; exit 1; \
	fi

# Concurrent SVA of the same properties under random stimulus. The second
# bench also frees pages that nobody holds. The pool's own assertions forbid
# that, so it is built with them left out (SYNTHESIS). A run takes seconds,
# so the C++ is compiled without optimization.
FORMAL_SVA_FLAGS_legal :=
FORMAL_SVA_FLAGS_stray := +define+SYNTHESIS -GSTRAY=1

formal-sva: formal-sva-legal formal-sva-stray

formal-sva-%: FORCE
	@$(call require,verilator)
	mkdir -p $(FORMAL_OUT)/sva-$*
	verilator --cc --exe --main --timing $(VERILATOR_SIM_FLAGS) $(FORMAL_SVA_FLAGS_$*) \
		-f $(FORMAL_DIR)/files.f $(FORMAL_DIR)/tb_formal_sva.sv --top-module tb_formal_sva \
		--Mdir $(FORMAL_OUT)/sva-$* -o sim > $(FORMAL_OUT)/sva-$*/build.log 2>&1 \
		|| { tail -n 40 $(FORMAL_OUT)/sva-$*/build.log; exit 1; }
	$(MAKE) -C $(FORMAL_OUT)/sva-$* -f Vtb_formal_sva.mk OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
		>> $(FORMAL_OUT)/sva-$*/build.log 2>&1 \
		|| { tail -n 40 $(FORMAL_OUT)/sva-$*/build.log; exit 1; }
	$(FORMAL_OUT)/sva-$*/sim $(SIM_RUN_FLAGS) 2>&1 | tee $(FORMAL_OUT)/sva-$*/sim.log
	grep -qx PASS $(FORMAL_OUT)/sva-$*/sim.log && ! grep -q 'FAIL\|Error' $(FORMAL_OUT)/sva-$*/sim.log \
		|| { echo "error: formal-sva-$* failed" >&2; exit 1; }
