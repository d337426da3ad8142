# Synthesis and layout on ASAP7 through the OpenROAD flow

SYN_WORK = $(abspath $(BUILD))/syn
SYN_CORES ?= 2
export SYN_CORES

# Units
# The full build is near three million cells, so each unit is synthesized and
# timed alone with the same config and SDC, and the glue of jmd_top is
# synthesized with every unit as a black box. jmd_level stands for the level
# stages at its last stage, whose row has every other level above it, so it
# has the widest interference sum and the longest path.
SYN_UNITS := jmd_csr jmd_ctx jmd_jobq jmd_sqrd jmd_chst jmd_sched jmd_ingress jmd_rot \
	jmd_level jmd_soft jmd_egress
SYN_PARTS := jmd_rsqrt jmd_sqrd_scalar jmd_sqrd_ctrl jmd_sqrd_lane jmd_sqrd_tree jmd_sqrd_dp \
	jmd_sqrd_wb jmd_lvl jmd_bmrg jmd_cmul jmd_page_pool jmd_egress_pack jmd_egress_out \
	jmd_chst_bank
SYN_PARAMS_full_jmd_level := STAGE 15
SYN_PARAMS_full_jmd_lvl := STAGE 15
SYN_PARAMS_full_jmd_bmrg := STAGE 15
SYN_PARAMS_reduced_jmd_level := STAGE 7
SYN_PARAMS_reduced_jmd_lvl := STAGE 7
SYN_PARAMS_reduced_jmd_bmrg := STAGE 7
SYN_PARAMS_full_jmd_sqrd_tree := N 8 W 42
SYN_PARAMS_reduced_jmd_sqrd_tree := N 4 W 42
SYN_PARAMS_reduced_jmd_page_pool := PAGES 64 OWNERS 4 FREE_PORTS 1
SYN_PARAMS_full_jmd_cmul := A_W 16 B_W 16 CONJ_A 0 PIPE 2
SYN_PARAMS_reduced_jmd_cmul := $(SYN_PARAMS_full_jmd_cmul)

# Units and parts laid out from the reduced build. A unit of more than 40,000
# cells in the reduced build is laid out as its submodules instead: jmd_egress
# (about 47,000 cells), jmd_level (64,000), jmd_rot (73,000) and jmd_sqrd
# (91,000). jmd_sqrd_dp (75,000) is in turn laid out as its lane and adder
# tree. The logic these units and jmd_sqrd_dp hold around their submodules is
# not laid out. jmd_chst (44,000) is laid out whole, because its stores are
# nearly all of it. jmd_page_pool takes the sizes of its instance in
# jmd_egress.
SYN_PNR_UNITS ?= jmd_ctx jmd_csr jmd_sched jmd_soft jmd_jobq jmd_ingress jmd_chst \
	jmd_page_pool jmd_egress_pack jmd_egress_out jmd_cmul jmd_lvl jmd_bmrg jmd_rsqrt \
	jmd_sqrd_scalar jmd_sqrd_ctrl jmd_sqrd_lane jmd_sqrd_tree jmd_sqrd_wb

.PHONY: synth synth-report syn-stage pnr pnr-report gate-reset gate-reset-top

# Full build: every unit, the level stage and the glue, then the table
synth: $(SYN_UNITS:%=synth-%) synth-glue synth-report

synth-report: FORCE
	status=0; \
	syn/report.sh synth $(SYN_UNITS:%=$(SYN_WORK)/full-%) $(SYN_WORK)/full-glue || status=1; \
	syn/ports.py rtl/jmd_top.sv $(SYN_UNITS:%=$(SYN_WORK)/full-%/sta.log) || status=1; \
	exit $$status

syn-stage: synth-jmd_level
	syn/report.sh synth $(SYN_WORK)/full-jmd_level

$(SYN_UNITS:%=synth-%) $(SYN_PARTS:%=synth-%): synth-%: FORCE
	syn/flow.sh synth $(SYN_WORK)/full-$* $* rtl/jmd_full.f "$(SYN_PARAMS_full_$*)"

# Timing again on the netlists already there, after an SDC change
$(SYN_UNITS:%=sta-%): sta-%: FORCE
	syn/flow.sh sta $(SYN_WORK)/full-$* $* rtl/jmd_full.f "$(SYN_PARAMS_full_$*)"

synth-glue: FORCE
	syn/flow.sh synth $(SYN_WORK)/full-glue jmd_top rtl/jmd_full.f "" "$(SYN_UNITS)"

# Reduced build to a routed layout, one unit at a time
pnr: $(SYN_PNR_UNITS:%=pnr-%)
	syn/report.sh layout $(SYN_PNR_UNITS:%=$(SYN_WORK)/pnr-%)

pnr-report: FORCE
	syn/report.sh layout $(SYN_PNR_UNITS:%=$(SYN_WORK)/pnr-%)

$(SYN_UNITS:%=pnr-%) $(SYN_PARTS:%=pnr-%): pnr-%: FORCE
	syn/flow.sh layout $(SYN_WORK)/pnr-$* $* rtl/jmd_reduced.f "$(SYN_PARAMS_reduced_$*)"

$(SYN_UNITS:%=synth-reduced-%) $(SYN_PARTS:%=synth-reduced-%): synth-reduced-%: FORCE
	syn/flow.sh synth $(SYN_WORK)/reduced-$* $* rtl/jmd_reduced.f "$(SYN_PARAMS_reduced_$*)"

synth-reduced: FORCE
	syn/flow.sh synth $(SYN_WORK)/reduced-top jmd_top rtl/jmd_reduced.f

# Gate-level reset
# A netlist started from X in Icarus with the platform's cell models must
# leave reset with every control output known. The whole reduced top is past
# what synthesizes here in reasonable time, so gate-reset checks the units
# that drive the top's control outputs from their own reduced netlists, and
# gate-reset-top checks the reduced top once synth-reduced has been run.
SYN_GATE_UNITS := jmd_csr jmd_jobq jmd_ingress jmd_egress
SYN_GATE_OUTPUTS_jmd_csr := o_s_awready o_s_wready o_s_bvalid o_s_arready o_s_rvalid o_irq
SYN_GATE_OUTPUTS_jmd_jobq := o_m_arvalid o_m_rready
SYN_GATE_OUTPUTS_jmd_ingress := o_smp_tready o_scr_valid
SYN_GATE_OUTPUTS_jmd_egress := o_llr_tvalid o_lab_valid
SYN_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
syn_netlist = $(SYN_WORK)/reduced-$(1)/results/asap7/$(1)/base/1_2_yosys.v

# Simulation $(1) of testbench $(4) from $(2) with netlist $(3), passing on a PASS line
define syn_gate_run
	@test -n "$$FLOW_HOME" || { echo "error: FLOW_HOME must name the OpenROAD flow" >&2; exit 1; }
	@$(call require,iverilog)
	@$(call require_file,$(3))
	mkdir -p $(SYN_WORK)/gate
	iverilog -g2012 -DJMD_REDUCED -s $(4) -o $(SYN_WORK)/gate/$(1) $(3) $(SYN_CELL_MODELS) \
		-c rtl/asap7/asap7_models.f $(2)
	vvp -n $(SYN_WORK)/gate/$(1) | tee $(SYN_WORK)/gate/$(1).log
	grep -qx PASS $(SYN_WORK)/gate/$(1).log && ! grep -q FAIL $(SYN_WORK)/gate/$(1).log \
		|| { echo "error: $(1) failed" >&2; exit 1; }
endef

gate-reset: $(SYN_GATE_UNITS:%=gate-reset-%)

$(SYN_GATE_UNITS:%=gate-reset-%): gate-reset-%: FORCE
	@$(call require_file,$(call syn_netlist,$*))
	mkdir -p $(SYN_WORK)/gate
	syn/gate/unit_reset_tb.py $(call syn_netlist,$*) $* "$(SYN_GATE_OUTPUTS_$*)" \
		> $(SYN_WORK)/gate/tb_$*.sv
	$(call syn_gate_run,$*,$(SYN_WORK)/gate/tb_$*.sv,$(call syn_netlist,$*),tb_unit_reset)

gate-reset-top: FORCE
	$(call syn_gate_run,jmd_top,rtl/jmd_pkg.sv syn/gate/tb_gate_reset.sv,$(SYN_WORK)/reduced-top/results/asap7/jmd_top/base/1_2_yosys.v,tb_gate_reset)
