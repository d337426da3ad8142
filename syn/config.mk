# OpenROAD flow settings on ASAP7 for every unit and build. syn/flow.sh sets
# JMD_DESIGN, JMD_FILES, JMD_DEFINES, JMD_PARAMS and JMD_SYN_DIR.

# Design
export PLATFORM = asap7
export DESIGN_NAME = $(JMD_DESIGN)
export DESIGN_NICKNAME = $(JMD_DESIGN)
export VERILOG_FILES = $(JMD_FILES)
export VERILOG_TOP_PARAMS = $(JMD_PARAMS)
export SDC_FILE = $(JMD_SYN_DIR)/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -D JMD_ASAP7 $(JMD_DEFINES)
export ADDER_MAP_FILE =
export SYNTH_CANONICALIZE_TCL = $(JMD_SYN_DIR)/canonicalize.tcl
export SYNTH_BLACKBOXES = $(JMD_BLACKBOXES)

# RAM macros
# Every macro the RAM wrappers in rtl/common can pick. A macro missing here
# is an unknown module to synthesis, so the run fails rather than guessing.
JMD_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
             fakeram7_256x32 fakeram7_256x34 fakeram7_64x25 fakeram7_64x28 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(JMD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(JMD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
# The macro libraries have a single corner, which both corners share.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# jmd_sqrd_wb has about 2,450 ports on under 5,000 cells, so its die is
# sized for the pins rather than the cells. The other QR parts with many
# ports for their cells get a die of about the same pin density, from their
# synthesized area: jmd_sqrd_operand (3,724 ports, 671 um2), jmd_sqrd_result
# (2,552 ports, 1,387 um2), jmd_sqrd_matrix (2,181 ports, 1,486 um2) and
# jmd_sqrd_job (1,177 ports, 371 um2).
JMD_UTILIZATION_jmd_sqrd_wb = 10
JMD_UTILIZATION_jmd_sqrd_operand = 4
JMD_UTILIZATION_jmd_sqrd_result = 15
JMD_UTILIZATION_jmd_sqrd_matrix = 25
JMD_UTILIZATION_jmd_sqrd_job = 20
# jmd_egress_store routes 256-bit write and read buses to four macros and
# its output pick across them. At 40% its detailed routing was left with
# thousands of violations, so it gets a larger die and a fixed macro
# placement in one row with a channel in front of each macro's pin edge
# (syn/macros_egress_store.tcl).
JMD_UTILIZATION_jmd_egress_store = 30
export CORE_UTILIZATION ?= $(or $(JMD_UTILIZATION_$(JMD_DESIGN)),40)
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(if $(filter jmd_egress_store,$(JMD_DESIGN)),$(JMD_SYN_DIR)/macros_egress_store.tcl)

# Timing repair
# In jmd_jobq the channel buffer's read address register drives a
# fakeregfile_64x64 whose read clock pin sits about 18 ps late in the tree,
# and with the stock margin detailed routing left these paths 5.8 ps short of
# the macro's hold at BC. The part repairs hold to 20 ps instead.
JMD_HOLD_MARGIN_jmd_jobq = 20
export HOLD_SLACK_MARGIN ?= $(or $(JMD_HOLD_MARGIN_$(JMD_DESIGN)),0)
