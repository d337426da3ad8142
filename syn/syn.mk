# Synthesis and layout on ASAP7 through the OpenROAD flow

SYN_WORK = $(abspath $(BUILD))/syn
SYN_CORES ?= 2
export SYN_CORES

# Units
# The full build is near three million cells, so each unit is synthesized and
# timed alone with the same config and SDC, and the glue of jmd_top is
# synthesized with every unit as a black box. jmd_level stands for the level
# stages at its last stage, whose row has every other level above it, so it
# has the widest interference sum and the longest path. Of the parts of
# jmd_lvl only jmd_lvl_cancel depends on the stage, so the other two take no
# parameters.
SYN_UNITS := jmd_csr jmd_ctx jmd_jobq jmd_sqrd jmd_chst jmd_sched jmd_ingress jmd_apri jmd_rot \
	jmd_level jmd_soft jmd_egress
SYN_PARTS := jmd_rsqrt jmd_sqrd_scalar jmd_sqrd_ctrl jmd_sqrd_lane jmd_sqrd_tree jmd_sqrd_dp \
	jmd_sqrd_wb jmd_sqrd_load jmd_sqrd_job jmd_sqrd_tag jmd_sqrd_matrix jmd_sqrd_operand \
	jmd_sqrd_accum jmd_sqrd_result jmd_lvl jmd_lvl_cancel jmd_lvl_enumerate jmd_lvl_metric \
	jmd_bmrg jmd_cmul jmd_page_pool jmd_egress_pack jmd_egress_out jmd_egress_rsv jmd_egress_chain \
	jmd_egress_store jmd_chst_bank jmd_chst_control \
	jmd_chst_qh_store jmd_chst_row_store jmd_chst_soft_store jmd_rot_operand jmd_rot_sum
SYN_PARAMS_full_jmd_level := STAGE 15
SYN_PARAMS_full_jmd_lvl := STAGE 15
SYN_PARAMS_full_jmd_lvl_cancel := STAGE 15
SYN_PARAMS_full_jmd_bmrg := STAGE 15
SYN_PARAMS_reduced_jmd_level := STAGE 7
SYN_PARAMS_reduced_jmd_lvl := STAGE 7
SYN_PARAMS_reduced_jmd_lvl_cancel := STAGE 7
SYN_PARAMS_reduced_jmd_bmrg := STAGE 7
SYN_PARAMS_full_jmd_sqrd_tree := N 8 W 42
SYN_PARAMS_reduced_jmd_sqrd_tree := N 4 W 42
SYN_PARAMS_reduced_jmd_page_pool := PAGES 64 OWNERS 4 FREE_PORTS 1
SYN_PARAMS_full_jmd_cmul := A_W 16 B_W 16 CONJ_A 0 PIPE 2
SYN_PARAMS_reduced_jmd_cmul := $(SYN_PARAMS_full_jmd_cmul)

# Parts laid out by instance, each named after its instance and built from
# its module with that instance's parameters. jmd_chst holds its row stores
# as two jmd_chst_row_store instances, the lower and the upper half of the
# level stages.
SYN_INSTANCES := jmd_chst_row_lower jmd_chst_row_upper
SYN_MODULE_jmd_chst_row_lower := jmd_chst_row_store
SYN_MODULE_jmd_chst_row_upper := jmd_chst_row_store
SYN_PARAMS_reduced_jmd_chst_row_lower := FIRST_STAGE 0 STAGES 4
SYN_PARAMS_reduced_jmd_chst_row_upper := FIRST_STAGE 4 STAGES 4

# jmd_lvl_cancel and jmd_bmrg change their ports with STAGE, so level stages
# 0 to 6 get a layout of their own (jmd_bmrg_stage3 for example). Stage 7
# uses pnr-jmd_lvl_cancel and pnr-jmd_bmrg.
SYN_LOWER_STAGES := 0 1 2 3 4 5 6
SYN_STAGE_INSTANCES := $(foreach stage,$(SYN_LOWER_STAGES),jmd_lvl_cancel_stage$(stage) jmd_bmrg_stage$(stage))
SYN_INSTANCES += $(SYN_STAGE_INSTANCES)
$(foreach stage,$(SYN_LOWER_STAGES),$(foreach module,jmd_lvl_cancel jmd_bmrg, \
	$(eval SYN_MODULE_$(module)_stage$(stage) := $(module)) \
	$(eval SYN_PARAMS_reduced_$(module)_stage$(stage) := STAGE $(stage))))

# Units and parts laid out from the reduced build. A unit of more than 40,000
# cells in the reduced build is laid out as its parts instead: jmd_chst
# (about 45,000 cells), jmd_egress (46,000), jmd_level (64,000), jmd_rot
# (72,000) and jmd_sqrd (90,000), with jmd_sqrd_dp in turn laid out as its
# parts. These units only connect their parts, so every cell of the reduced
# build is in a part. jmd_page_pool takes the sizes of its instance in
# jmd_egress.
SYN_PNR_UNITS ?= jmd_ctx jmd_csr jmd_sched jmd_soft jmd_jobq jmd_ingress jmd_apri \
	jmd_chst_control jmd_chst_qh_store jmd_chst_row_lower jmd_chst_row_upper jmd_chst_soft_store \
	jmd_egress_rsv jmd_egress_chain jmd_egress_store jmd_page_pool jmd_egress_pack jmd_egress_out \
	jmd_rot_operand jmd_cmul jmd_rot_sum \
	jmd_lvl_cancel jmd_lvl_enumerate jmd_lvl_metric jmd_bmrg $(SYN_STAGE_INSTANCES) \
	jmd_rsqrt jmd_sqrd_scalar jmd_sqrd_ctrl jmd_sqrd_lane jmd_sqrd_tree jmd_sqrd_wb jmd_sqrd_load \
	jmd_sqrd_job jmd_sqrd_tag jmd_sqrd_matrix jmd_sqrd_operand jmd_sqrd_accum jmd_sqrd_result

.PHONY: synth synth-report syn-stage pnr pnr-report synth-reduced stitch-reduced synth-connect \
	stitch-routed sta-reduced gate-reset gate-reset-top gate-smoke

# Full build: every unit, the level stage and the glue, then the table
# The report waits for every unit, so it runs after them rather than beside them
synth: $(SYN_UNITS:%=synth-%) synth-glue
	$(MAKE) --no-print-directory synth-report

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

$(SYN_INSTANCES:%=pnr-%): pnr-%: FORCE
	syn/flow.sh layout $(SYN_WORK)/pnr-$* $(SYN_MODULE_$*) rtl/jmd_reduced.f "$(SYN_PARAMS_reduced_$*)"

$(SYN_INSTANCES:%=synth-reduced-%): synth-reduced-%: FORCE
	syn/flow.sh synth $(SYN_WORK)/reduced-$* $(SYN_MODULE_$*) rtl/jmd_reduced.f "$(SYN_PARAMS_reduced_$*)"

# Reduced build by parts
# Every unit, every level stage and the glue of jmd_top are synthesized alone
# with the same config and SDC, and syn/gate/stitch.py joins their netlists.
# The stages differ in their row width, so each gets its own netlist.
SYN_REDUCED_STAGES := 0 1 2 3 4 5 6 7
SYN_REDUCED_UNITS := $(filter-out jmd_level,$(SYN_UNITS))
SYN_REDUCED_PARTS := $(SYN_REDUCED_UNITS) $(SYN_REDUCED_STAGES:%=jmd_level_stage%) glue
SYN_REDUCED_NETLIST = $(SYN_WORK)/reduced-top/jmd_top.v
syn_part_top = $(if $(filter glue,$(1)),jmd_top,$(if $(filter jmd_level_stage%,$(1)),jmd_level,$(1)))
syn_part_netlist = $(SYN_WORK)/reduced-$(1)/results/asap7/$(call syn_part_top,$(1))/base/1_2_yosys.v
SYN_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
SYN_MACRO_MODELS := $(wildcard rtl/asap7/*.sv)

# Netlist $(1) from the part netlists that function $(2) names, with models $(3)
syn_stitch = syn/gate/stitch.py --top rtl/jmd_top.sv --glue $(call $(2),glue) \
	$(foreach unit,$(SYN_REDUCED_UNITS),--unit $(call $(2),$(unit))) \
	$(foreach stage,$(SYN_REDUCED_STAGES),--stage $(stage)=$(call $(2),jmd_level_stage$(stage))) \
	$(foreach model,$(3),--library $(model)) -o $(1)

define syn_gate_require
	@test -n "$$FLOW_HOME" || { echo "error: FLOW_HOME must name the OpenROAD flow" >&2; exit 1; }
	@$(call require_file,$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v)
	@$(call require_file,$(1))
endef

$(SYN_REDUCED_STAGES:%=synth-reduced-jmd_level_stage%): synth-reduced-jmd_level_stage%: FORCE
	syn/flow.sh synth $(SYN_WORK)/reduced-jmd_level_stage$* jmd_level rtl/jmd_reduced.f "STAGE $*"

synth-reduced-glue: FORCE
	syn/flow.sh synth $(SYN_WORK)/reduced-glue jmd_top rtl/jmd_reduced.f "" "$(SYN_UNITS)"

# Parts run SYN_JOBS at a time whatever JOBS is, to leave cores to other runs
SYN_JOBS ?= 2

synth-reduced: FORCE
	$(MAKE) --no-print-directory JOBS=$(SYN_JOBS) $(SYN_REDUCED_PARTS:%=synth-reduced-%)
	$(MAKE) --no-print-directory stitch-reduced

stitch-reduced: FORCE
	$(call syn_gate_require,rtl/jmd_top.sv)
	mkdir -p $(dir $(SYN_REDUCED_NETLIST))
	$(call syn_stitch,$(SYN_REDUCED_NETLIST),syn_part_netlist,$(SYN_CELL_MODELS) $(SYN_MACRO_MODELS))

$(SYN_REDUCED_NETLIST):
	@echo "error: $@ missing, run make synth-reduced" >&2
	@exit 1

# Timing of the reduced build from its routed parts
# The glue of jmd_top and the units that only connect parts (jmd_chst,
# jmd_egress, jmd_rot, jmd_sqrd, jmd_sqrd_dp, and jmd_level and jmd_lvl at
# each stage) keep their hierarchy. Each is synthesized with every part and
# every other connecting unit as a black box, and syn/gate/stitch.py fills
# the black boxes with these netlists and with the final netlist of each
# part's layout, matched by module and parameters. syn/top_sta.tcl reads the
# parasitics of each layout onto every instance of the part.
# SYN_LAYOUT_WORK is the folder that holds the pnr-<part> folders. They are
# only read, so the layouts of another build can be timed from this one.
# SYN_STA_TOP names a smaller top for a trial, such as jmd_level_stage7, and
# then only the parts below it need a layout.
SYN_LAYOUT_WORK ?= $(SYN_WORK)
SYN_STA_TOP ?= glue
SYN_STA_WORK = $(SYN_WORK)/sta-$(SYN_STA_TOP)
SYN_CONNECT_MODULES := jmd_top jmd_chst jmd_egress jmd_rot jmd_sqrd jmd_sqrd_dp jmd_level jmd_lvl
SYN_CONNECT := glue jmd_chst jmd_egress jmd_rot jmd_sqrd jmd_sqrd_dp \
	$(SYN_REDUCED_STAGES:%=jmd_level_stage%) $(SYN_REDUCED_STAGES:%=jmd_lvl_stage%)
SYN_MODULE_glue := jmd_top
$(foreach stage,$(SYN_REDUCED_STAGES),$(foreach module,jmd_level jmd_lvl, \
	$(eval SYN_MODULE_$(module)_stage$(stage) := $(module)) \
	$(eval SYN_PARAMS_reduced_$(module)_stage$(stage) := STAGE $(stage))))

syn_module = $(or $(SYN_MODULE_$(1)),$(1))
SYN_PART_MODULES = $(sort $(foreach part,$(SYN_PNR_UNITS),$(call syn_module,$(part))))
syn_connect_netlist = $(SYN_WORK)/connect-$(1)/results/asap7/$(call syn_module,$(1))/base/1_2_yosys.v
syn_layout_netlist = $(SYN_LAYOUT_WORK)/pnr-$(1)/results/asap7/$(call syn_module,$(1))/base/6_final.v

$(SYN_CONNECT:%=synth-connect-%): synth-connect-%: FORCE
	syn/flow.sh connect $(SYN_WORK)/connect-$* $(call syn_module,$*) rtl/jmd_reduced.f \
		"$(SYN_PARAMS_reduced_$*)" \
		"$(filter-out $(call syn_module,$*) jmd_top,$(SYN_PART_MODULES) $(SYN_CONNECT_MODULES))"

synth-connect: FORCE
	$(MAKE) --no-print-directory JOBS=$(SYN_JOBS) $(SYN_CONNECT:%=synth-connect-%)

# A trial top leaves parts out, so only the full top must use every layout
stitch-routed: FORCE
	mkdir -p $(SYN_STA_WORK)
	syn/gate/stitch.py --root $(SYN_STA_TOP) \
		$(if $(filter glue,$(SYN_STA_TOP)),--top rtl/jmd_top.sv,--partial) \
		--black-boxes "$(SYN_PART_MODULES) $(SYN_CONNECT_MODULES)" \
		$(foreach name,$(SYN_CONNECT),--connect $(name) $(call syn_module,$(name)) \
			$(call syn_connect_netlist,$(name)) "$(SYN_PARAMS_reduced_$(name))") \
		$(foreach part,$(SYN_PNR_UNITS),--part $(part) $(call syn_module,$(part)) \
			$(call syn_layout_netlist,$(part)) "$(SYN_PARAMS_reduced_$(part))") \
		-o $(SYN_STA_WORK)/$(call syn_module,$(SYN_STA_TOP)).v

# Setup at WC and hold at BC on every path, with the SDC's wire budget on
# every net between parts (syn/top_sta.tcl)
sta-reduced: synth-connect
	$(MAKE) --no-print-directory stitch-routed
	syn/flow.sh routed $(SYN_STA_WORK) $(call syn_module,$(SYN_STA_TOP)) rtl/jmd_reduced.f

# Gate-level checks
# The platform's cell models and the macro models of rtl/asap7 stand in for
# the library in Icarus. gate-reset starts each unit that drives a control
# output of jmd_top from X, alone, and gate-reset-top the stitched netlist of
# synth-reduced.
SYN_GATE_UNITS := jmd_csr jmd_jobq jmd_ingress jmd_egress
SYN_GATE_OUTPUTS_jmd_csr := o_s_awready o_s_wready o_s_bvalid o_s_arready o_s_rvalid o_irq
SYN_GATE_OUTPUTS_jmd_jobq := o_m_arvalid o_m_rready
SYN_GATE_OUTPUTS_jmd_ingress := o_smp_tready o_scr_valid
SYN_GATE_OUTPUTS_jmd_egress := o_llr_tvalid o_lab_valid
SYN_GATE_TIMEOUT := 3600

# Simulation $(1) of testbench $(4) from $(2) with netlist $(3), passing on a PASS line
define syn_gate_run
	$(call syn_gate_require,$(3))
	@$(call require,iverilog)
	mkdir -p $(SYN_WORK)/gate
	iverilog -g2012 -DJMD_REDUCED -s $(4) -o $(SYN_WORK)/gate/$(1) $(3) $(SYN_CELL_MODELS) \
		-c rtl/asap7/asap7_models.f $(2)
	timeout $(SYN_GATE_TIMEOUT) vvp -n $(SYN_WORK)/gate/$(1) | tee $(SYN_WORK)/gate/$(1).log
	grep -qx PASS $(SYN_WORK)/gate/$(1).log && ! grep -q FAIL $(SYN_WORK)/gate/$(1).log \
		|| { echo "error: $(1) failed" >&2; exit 1; }
endef

gate-reset: $(SYN_GATE_UNITS:%=gate-reset-%)

$(SYN_GATE_UNITS:%=gate-reset-%): gate-reset-%: FORCE
	@$(call require_file,$(call syn_part_netlist,$*))
	mkdir -p $(SYN_WORK)/gate
	syn/gate/unit_reset_tb.py $(call syn_part_netlist,$*) $* "$(SYN_GATE_OUTPUTS_$*)" \
		> $(SYN_WORK)/gate/tb_$*.sv
	$(call syn_gate_run,$*,$(SYN_WORK)/gate/tb_$*.sv,$(call syn_part_netlist,$*),tb_unit_reset)

gate-reset-top: FORCE
	$(call syn_gate_run,jmd_top,rtl/jmd_pkg.sv syn/gate/tb_gate_reset.sv,$(SYN_REDUCED_NETLIST),tb_gate_reset)

# Gate-level smoke test
# Verilator cannot take the reduced netlist as it is here: with the cell models
# it would need about 19 GB (scaled from jmd_egress), and as generic gates it
# passed 9 GB. So Yosys turns each part netlist into generic logic from the
# functions in the platform's Liberty files, ABC maps that logic exactly onto
# 6-input lookup tables (five times fewer nodes in jmd_csr), and the parts are
# stitched again. The harness of dv/harness/tb.mk is built on it as "gate".
# Lint and style warnings are off because a netlist's unused bits flood them.
SYN_CELL_LIBERTY = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)
SYN_GENERIC_NETLIST = $(SYN_WORK)/gate/jmd_top_generic.v
syn_generic_netlist = $(SYN_WORK)/gate/generic/$(1).v
syn_generic_script = $(foreach lib,$(SYN_CELL_LIBERTY),read_liberty -ignore_miss_func $(lib);) \
	read_verilog -sv -lib $(SYN_MACRO_MODELS); read_verilog $(call syn_part_netlist,$(1)); \
	hierarchy -top $(call syn_part_top,$(1)); flatten; abc -lut 6; opt_clean -purge; write_verilog -noattr $(2)

$(foreach part,$(SYN_REDUCED_PARTS),$(eval $(call syn_generic_netlist,$(part)): $(call syn_part_netlist,$(part))))

$(SYN_REDUCED_PARTS:%=$(SYN_WORK)/gate/generic/%.v): $(SYN_WORK)/gate/generic/%.v: | $(SYN_REDUCED_NETLIST)
	$(call syn_gate_require,$(call syn_part_netlist,$*))
	@$(call require,yosys)
	@test -n "$(SYN_CELL_LIBERTY)" || { echo "error: no Liberty files of the platform" >&2; exit 1; }
	mkdir -p $(@D)
	TMPDIR=/tmp yosys -q -l $(@:.v=.log) -p '$(call syn_generic_script,$*,$@)'

$(SYN_GENERIC_NETLIST): $(SYN_REDUCED_NETLIST) $(SYN_REDUCED_PARTS:%=$(SYN_WORK)/gate/generic/%.v)
	$(call syn_stitch,$@,syn_generic_netlist,$(SYN_MACRO_MODELS))

FILELIST_gate = $(SYN_WORK)/gate/jmd_top.f
TB_CDEFINE_gate := -DJMD_REDUCED
TB_VFLAGS_gate := -Wno-lint -Wno-style
TB_EXTRA_gate :=
TB_COVERAGE_gate := 0
# The latency monitor binds to nets inside jmd_top that a netlist does not keep
TB_MONITOR_gate :=

$(SYN_WORK)/gate/jmd_top.f: $(SYN_GENERIC_NETLIST)
	printf '%s\n' $(SYN_GENERIC_NETLIST) "-f rtl/asap7/asap7_models.f" > $@

$(BUILD)/tb_gate/model/libVjmd_top.a: $(SYN_WORK)/gate/jmd_top.f $(SYN_GENERIC_NETLIST)

$(BUILD)/tb_gate/runs/%.rc: $(BUILD)/tb_gate/tb FORCE
	$(call top_run_file,gate)

gate-smoke: $(BUILD)/tb_gate/runs/smoke.s$(SEED).rc
	$(call top_verdict,$@)
