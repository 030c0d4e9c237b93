# Palmira-FEC synthesis targets

# An assembled unit (plm_rx_core, plm_fec_top) follows its parts
UNITS := plm_regfile plm_bch_dec plm_tx_framer plm_stair_encoder plm_rx_framer plm_syndrome_engine \
         plm_sched plm_corr_router plm_syn_bank plm_syn_store plm_wm_bank plm_window_mem plm_deframer plm_rx_ctrl \
         plm_rx_decode plm_rx_core plm_fec_top
UNIT ?=
SELECTED := $(if $(UNIT),$(UNIT),$(UNITS))
NUM_CORES ?= 4

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
WORK ?= $(ROOT)/build/syn
VARIANT := $(or $(FLOW_VARIANT),base)
SUMMARY := $(WORK)/summary/$(VARIANT)
REPORTS := $(WORK)/reports/asap7
FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
       WORK_HOME=$(WORK) NUM_CORES=$(NUM_CORES)
STAMP := $(ROOT)/syn/units/plm_rtl_stamp.sh
HEADER := unit                 stage     cells   flops macros   area_um2    WNS_WC    WHS_BC

# Run one flow at a time
.NOTPARALLEL:

.PHONY: synth layout pnr clean check-flow

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: no flow Makefile in $(FLOW_HOME)"; exit 1; }

# Synthesize each unit and time it
synth: check-flow
	@mkdir -p $(SUMMARY)
	@status=0; \
	for unit in $(SELECTED); do \
	  rm -f $(SUMMARY)/$$unit.synth $(WORK)/$$unit.$(VARIANT).synth.log; \
	  results=$(WORK)/results/asap7/$$unit/$(VARIANT); \
	  sources=$(WORK)/$$unit.$(VARIANT).md5; \
	  rm -f $$results/1_2_yosys.md5; \
	  if ! $(STAMP) sources > $$sources; then \
	    echo "synth: $$unit FAILED to read the RTL sources"; \
	    printf "%-20s %-6s FAILED in stamp\n" $$unit synth > $(SUMMARY)/$$unit.synth; \
	    status=1; continue; \
	  fi; \
	  parts=$$(sed -n 's/^PLM_PARTS *= *//p' $(ROOT)/syn/units/$$unit.mk 2>/dev/null); \
	  if [ -n "$$parts" ]; then \
	    echo "synth: $$unit glue around $$parts"; \
	    if ! $(MAKE) --no-print-directory glue UNIT=$$unit PARTS="$$parts" SOURCES=$$sources \
	        > $(WORK)/$$unit.$(VARIANT).synth.log 2>&1; then \
	      echo "synth: $$unit glue FAILED, see build/syn/$$unit.$(VARIANT).synth.log"; \
	      printf "%-20s %-6s FAILED in glue\n" $$unit synth > $(SUMMARY)/$$unit.synth; \
	      status=1; continue; \
	    fi; \
	  fi; \
	  echo "synth: $$unit synthesis"; \
	  if ! $(FLOW) UNIT=$$unit synth >> $(WORK)/$$unit.$(VARIANT).synth.log 2>&1; then \
	    echo "synth: $$unit synthesis FAILED, see build/syn/$$unit.$(VARIANT).synth.log"; \
	    printf "%-20s %-6s FAILED in synthesis\n" $$unit synth > $(SUMMARY)/$$unit.synth; \
	    status=1; continue; \
	  fi; \
	  if ! $(STAMP) modules $(WORK) $$unit $(VARIANT) $$parts > $$results/1_2_yosys.modules; then \
	    echo "synth: $$unit FAILED to list its modules, see build/syn/$$unit.$(VARIANT).synth.log"; \
	    printf "%-20s %-6s FAILED in stamp\n" $$unit synth > $(SUMMARY)/$$unit.synth; \
	    status=1; continue; \
	  fi; \
	  mv $$sources $$results/1_2_yosys.md5; \
	  echo "synth: $$unit timing"; \
	  if ! PLM_STAGE=synth PLM_SUMMARY=$(SUMMARY)/$$unit.synth $(FLOW) UNIT=$$unit run \
	      RUN_SCRIPT=$(ROOT)/syn/report_timing.tcl RUN_LOG_NAME_STEM=plm_timing_synth \
	      >> $(WORK)/$$unit.$(VARIANT).synth.log 2>&1; then \
	    echo "synth: $$unit timing FAILED, see build/syn/$$unit.$(VARIANT).synth.log"; \
	    printf "%-20s %-6s FAILED in timing\n" $$unit synth > $(SUMMARY)/$$unit.synth; \
	    status=1; \
	  fi; \
	done; \
	echo "$(HEADER)"; \
	for unit in $(SELECTED); do cat $(SUMMARY)/$$unit.synth; done; \
	exit $$status

# Check the parts of an assembled unit and synthesize its glue
# A part is refused when a source of its own modules, a package or an include
# file differs from the stamp taken when its netlist was built, because the
# assembled unit would then mix two versions of the design.
# syn/units/plm_glue_parts.tcl then refuses a part instance whose parameters
# differ from the defaults the part was built with.
.PHONY: glue
glue: check-flow
	@test -n "$(UNIT)" || { echo "glue: name one UNIT"; exit 1; }
	@test -n "$(PARTS)" || { echo "glue: $(UNIT) names no PLM_PARTS"; exit 1; }
	@test -n "$(SOURCES)" || { echo "glue: name the stamp of the current RTL in SOURCES"; exit 1; }
	@for part in $(PARTS); do \
	  $(STAMP) check $(WORK) $$part $(SOURCES) || exit 1; \
	  if grep -q '^[^#]*VERILOG_TOP_PARAMS' $(ROOT)/syn/units/$$part.mk 2>/dev/null; then \
	    echo "glue: $$part is built with top parameters, which the glue cannot compare"; exit 1; \
	  fi; \
	done
	@$(FLOW) UNIT=$(UNIT) FLOW_VARIANT=glue clean_synth
	@$(FLOW) UNIT=$(UNIT) FLOW_VARIANT=glue $(WORK)/results/asap7/$(UNIT)/glue/1_2_yosys.v

# Place and build the clock tree of one unit, then time it
layout: check-flow
	@test -n "$(UNIT)" || { echo "layout: name one UNIT"; exit 1; }
	@mkdir -p $(SUMMARY)
	@echo "layout: $(UNIT) placement and clock tree"
	@$(FLOW) UNIT=$(UNIT) cts > $(WORK)/$(UNIT).$(VARIANT).layout.log 2>&1 || \
	  { echo "layout: $(UNIT) FAILED, see build/syn/$(UNIT).$(VARIANT).layout.log"; exit 1; }
	@for stage in place cts; do \
	  echo "layout: $(UNIT) timing after $$stage"; \
	  PLM_STAGE=$$stage PLM_SUMMARY=$(SUMMARY)/$(UNIT).$$stage $(FLOW) UNIT=$(UNIT) run \
	    RUN_SCRIPT=$(ROOT)/syn/report_timing.tcl RUN_LOG_NAME_STEM=plm_timing_$$stage \
	    >> $(WORK)/$(UNIT).$(VARIANT).layout.log 2>&1 || \
	    { echo "layout: $(UNIT) timing FAILED, see build/syn/$(UNIT).$(VARIANT).layout.log"; exit 1; }; \
	done
	@echo "$(HEADER)"
	@cat $(SUMMARY)/$(UNIT).place $(SUMMARY)/$(UNIT).cts

# Place and route the units laid out whole, UNIT=<name> for one
# Each unit is synthesized as by the synth target, so that its netlist keeps
# its RTL stamp, and its layout starts again from the floorplan. GNU time keeps
# the peak memory of the largest flow process.
PNR_UNITS := plm_syn_bank plm_wm_bank plm_regfile plm_rx_ctrl plm_sched plm_deframer
PNR_SELECTED := $(if $(UNIT),$(UNIT),$(PNR_UNITS))

pnr: check-flow
	@test -x /usr/bin/time || { echo "pnr: /usr/bin/time is missing"; exit 1; }
	@mkdir -p $(SUMMARY)
	@status=0; \
	for unit in $(PNR_SELECTED); do \
	  log=$(WORK)/$$unit.$(VARIANT).pnr.log; \
	  rm -f $(WORK)/$$unit.$(VARIANT).pnr.time $(REPORTS)/$$unit/$(VARIANT)/plm_timing_final.txt; \
	  if ! $(MAKE) --no-print-directory synth UNIT=$$unit; then \
	    echo "pnr: $$unit synthesis FAILED"; status=1; continue; \
	  fi; \
	  git -C $(ROOT) describe --always --dirty > $(WORK)/$$unit.$(VARIANT).pnr.commit; \
	  echo "pnr: $$unit floorplan to final report on $$(cat $(WORK)/$$unit.$(VARIANT).pnr.commit)"; \
	  $(FLOW) UNIT=$$unit clean_floorplan clean_place clean_cts clean_route clean_finish > $$log 2>&1; \
	  if ! /usr/bin/time -v -o $(WORK)/$$unit.$(VARIANT).pnr.time $(FLOW) UNIT=$$unit finish \
	      >> $$log 2>&1; then \
	    echo "pnr: $$unit FAILED, see build/syn/$$unit.$(VARIANT).pnr.log"; status=1; continue; \
	  fi; \
	  echo "pnr: $$unit timing of the routed layout at both corners"; \
	  if ! PLM_STAGE=final PLM_SUMMARY=$(SUMMARY)/$$unit.final $(FLOW) UNIT=$$unit run \
	      RUN_SCRIPT=$(ROOT)/syn/report_timing.tcl RUN_LOG_NAME_STEM=plm_timing_final >> $$log 2>&1; then \
	    echo "pnr: $$unit timing FAILED, see build/syn/$$unit.$(VARIANT).pnr.log"; status=1; \
	  fi; \
	done; \
	python3 $(ROOT)/syn/pnr_report.py --work $(WORK) --variant $(VARIANT) $(PNR_SELECTED) || status=1; \
	exit $$status

# Simulate the synthesis netlist of one unit against its reference model
.PHONY: netlist
netlist: check-flow
	@test -n "$(UNIT)" || { echo "netlist: name one UNIT"; exit 1; }
	@python3 $(ROOT)/syn/netlist/run_netlist.py $(UNIT) --work $(WORK) --variant $(VARIANT) $(NETLIST_ARGS)

clean:
	rm -rf $(WORK)
