# Palmira-FEC build targets

TOP       := plm_fec_top
FILELIST  := rtl/plm_fec.f
PYTHON    ?= python3
BUILD     := build

# Units not yet instantiated in the top, linted on their own
LINT_UNITS :=

.PHONY: all setup lint elab test test-long ci model synth clean

all: ci

setup:
	$(PYTHON) -m pip install --quiet numpy galois

lint:
	@echo "lint: verilator -Wall on $(TOP)"
	verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(FILELIST) --top-module $(TOP)
	@echo "lint: slang on $(TOP)"
	slang -q -f $(FILELIST) --top $(TOP)
	@for unit in $(LINT_UNITS); do \
	  echo "lint: verilator -Wall and slang on $$unit"; \
	  verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(FILELIST) --top-module $$unit || exit 1; \
	  slang -q -f $(FILELIST) --top $$unit || exit 1; \
	done

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	$(PYTHON) syn/check_undriven.py $(BUILD)/elab/buffers.il

test:
	$(PYTHON) dv/run_tests.py --no-checks

test-long:
	$(PYTHON) dv/run_tests.py --lists dv/lists/long

ci:
	$(PYTHON) dv/run_tests.py

# Synthesize the units on ASAP7, UNIT=<name> for one
synth:
	$(MAKE) --no-print-directory -C syn synth UNIT="$(UNIT)"

model:
	bash model/run.sh

clean:
	rm -rf $(BUILD)
