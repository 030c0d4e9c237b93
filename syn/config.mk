# Palmira-FEC unit flow on ASAP7

# Select the unit
UNIT ?= plm_tx_framer
export UNIT

# Locate the repository from this file
PLM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
PLM_FILELIST := $(shell grep -v -e '^\s*$$' -e '^\s*//' $(PLM_ROOT)/rtl/plm_fec.f)

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Read the design file list with slang
export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(PLM_ROOT)/,$(filter-out +%,$(PLM_FILELIST)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(PLM_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(PLM_FILELIST))))
export VERILOG_DEFINES = -D PLM_RAM_MACROS
export SYNTH_SLANG_ARGS = --unroll-limit=100000
export SDC_FILE = $(PLM_ROOT)/syn/constraint.sdc

# Skip the early ABC pass and leave adders to the generic carry-lookahead map
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Add the macros the RAM wrappers can pick
PLM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PLM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PLM_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Map at the slow corner and check hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Time the clear and preset arcs in every flow stage
# The platform sets this hook as well, so it is overridden, and the project script sources the
# platform's own.
override export PLATFORM_TCL = $(PLM_ROOT)/syn/flow_settings.tcl

# Set the floorplan for the layout runs
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Repair hold with a margin
# The repair after the clock tree and after global routing times estimated wires, and the
# extracted wires of the routed register file left a register to output path 5.9 ps short.
export HOLD_SLACK_MARGIN ?= 20

# Add the settings of one unit, such as the modules it keeps whole
-include $(PLM_ROOT)/syn/units/$(UNIT).mk
