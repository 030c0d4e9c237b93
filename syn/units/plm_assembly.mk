# Assembly from part netlists

# A unit that names its PLM_PARTS is built in two steps. The glue variant
# synthesizes the unit with every part as a black box. The base variant then
# takes the glue netlist and the base netlist of each part as they are, so each
# part is mapped once, in its own run, and the flow only links and times the
# whole. The parts must have been run in the base variant first.
PLM_GLUE_NETLIST = $(WORK_HOME)/results/$(PLATFORM)/$(UNIT)/glue/1_2_yosys.v
PLM_PART_NETLISTS = $(foreach part,$(PLM_PARTS),$(WORK_HOME)/results/$(PLATFORM)/$(part)/base/1_2_yosys.v)

ifeq ($(FLOW_VARIANT),glue)
export SYNTH_BLACKBOXES = $(PLM_PARTS)
export SYNTH_CANONICALIZE_TCL = $(PLM_ROOT)/syn/units/plm_glue_parts.tcl
else
export SYNTH_NETLIST_FILES = $(PLM_GLUE_NETLIST) $(PLM_PART_NETLISTS)
endif
