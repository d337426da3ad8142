# ORFS synthesis of one level stage, full build, at the last stage (row 0, the
# most levels above). JMD_ROOT is the repository root, set by run.sh.
export PLATFORM = asap7
export DESIGN_NAME = jmd_level
export DESIGN_NICKNAME = jmd_stage

export VERILOG_FILES = $(JMD_ROOT)/rtl/jmd_pkg.sv \
                       $(JMD_ROOT)/rtl/jmd_merge_cell.sv \
                       $(JMD_ROOT)/rtl/jmd_bitonic_merge.sv \
                       $(JMD_ROOT)/rtl/jmd_lvl.sv \
                       $(JMD_ROOT)/rtl/jmd_bmrg.sv \
                       $(JMD_ROOT)/rtl/jmd_level.sv
export SDC_FILE = $(JMD_ROOT)/syn/stage/stage.sdc
export VERILOG_TOP_PARAMS = STAGE 15

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export CORNER = WC
