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
SYN_PARTS := jmd_rsqrt jmd_sqrd_scalar jmd_sqrd_ctrl jmd_sqrd_lane jmd_sqrd_dp jmd_sqrd_wb \
	jmd_lvl jmd_bmrg jmd_cmul jmd_page_pool
SYN_PARAMS_full_jmd_level := STAGE 15
SYN_PARAMS_full_jmd_lvl := STAGE 15
SYN_PARAMS_full_jmd_bmrg := STAGE 15
SYN_PARAMS_reduced_jmd_level := STAGE 7
SYN_PARAMS_reduced_jmd_lvl := STAGE 7
SYN_PARAMS_reduced_jmd_bmrg := STAGE 7
SYN_PARAMS_full_jmd_cmul := A_W 16 B_W 16 CONJ_A 0 PIPE 2
SYN_PARAMS_reduced_jmd_cmul := $(SYN_PARAMS_full_jmd_cmul)

# Units and parts laid out from the reduced build
SYN_PNR_UNITS ?= jmd_ctx jmd_csr jmd_sched jmd_soft jmd_chst jmd_jobq jmd_ingress jmd_egress

.PHONY: synth syn-stage pnr pnr-report gate-reset

# Full build: every unit, the level stage and the glue, then the table
synth: $(SYN_UNITS:%=synth-%) synth-glue
	syn/report.sh synth $(SYN_UNITS:%=$(SYN_WORK)/full-%) $(SYN_WORK)/full-glue

syn-stage: synth-jmd_level
	syn/report.sh synth $(SYN_WORK)/full-jmd_level

$(SYN_UNITS:%=synth-%) $(SYN_PARTS:%=synth-%): synth-%: FORCE
	syn/flow.sh synth $(SYN_WORK)/full-$* $* rtl/jmd_full.f "$(SYN_PARAMS_full_$*)"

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

# Reduced netlist from synth-reduced, started from X in Icarus with the
# platform's cell models, must leave reset with every control output known
SYN_GATE_NETLIST = $(SYN_WORK)/reduced-top/results/asap7/jmd_top/base/1_2_yosys.v
SYN_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gate-reset: FORCE
	@test -n "$$FLOW_HOME" || { echo "error: FLOW_HOME must name the OpenROAD flow" >&2; exit 1; }
	@$(call require,iverilog)
	@$(call require_file,$(SYN_GATE_NETLIST))
	mkdir -p $(SYN_WORK)/gate
	iverilog -g2012 -DJMD_REDUCED -s tb_gate_reset -o $(SYN_WORK)/gate/sim \
		rtl/jmd_pkg.sv $(SYN_GATE_NETLIST) $(SYN_CELL_MODELS) -c rtl/asap7/asap7_models.f \
		syn/gate/tb_gate_reset.sv
	vvp -n $(SYN_WORK)/gate/sim | tee $(SYN_WORK)/gate/sim.log
	grep -qx PASS $(SYN_WORK)/gate/sim.log && ! grep -q FAIL $(SYN_WORK)/gate/sim.log
