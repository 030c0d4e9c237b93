# Palmira-FEC build targets

TOP       := plm_fec_top
FILELIST  := rtl/plm_fec.f
PYTHON    ?= python3
BUILD     := build

# Units not yet instantiated in the top, linted on their own
LINT_UNITS :=

.PHONY: all setup lint elab formal test test-long ci coverage model synth pnr clean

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

# Elaboration runs
# The top is read with the component decoders as black boxes, then each decoder width is read
# and checked on its own and its port list joins the top for the whole-design checks. The
# decoder widths are read side by side, because each read takes minutes.
ELAB      := $(BUILD)/elab
ELAB_READ := read_slang --no-proc --unroll-limit=100000 -D SYNTHESIS -f $(FILELIST)
ELAB_TOP  := syn/elab.ys

elab:
	@mkdir -p $(ELAB)
	@rm -f $(ELAB)/*.il $(ELAB)/*.out
	@echo "elab: reading $(TOP) with the component decoders as black boxes"
	yosys -q -l $(ELAB)/read.log -s $(ELAB_TOP)
	$(PYTHON) syn/check_undriven.py $(ELAB)/buffers.il
	@cells=$$(grep -c '^ *cell \\plm_bch_dec ' $(ELAB)/decoders.il); \
	widths=$$(sed -n 's/^ *parameter \\TAG_W \([0-9][0-9]*\)$$/\1/p' $(ELAB)/decoders.il); \
	if [ "$$cells" -eq 0 ] || [ "$$(echo "$$widths" | wc -w)" -ne "$$cells" ]; then \
	  echo "elab: cannot read the TAG_W of every decoder cell"; exit 1; \
	fi; \
	params=$$(sed -n 's/^ *parameter \\\([^ ]*\) .*/ -unset \1/p' $(ELAB)/decoders.il | sort -u | tr -d '\n'); \
	boxes=""; \
	pids=""; \
	for width in $$(echo "$$widths" | sort -un); do \
	  echo "elab: checking plm_bch_dec with TAG_W=$$width"; \
	  ( yosys -q -l $(ELAB)/bch_dec_$$width.log -p "$(ELAB_READ) --top plm_bch_dec -G TAG_W=$$width; \
	    hierarchy -check -top plm_bch_dec; select t:\$$buf; write_rtlil -selected $(ELAB)/buffers_bch_dec_$$width.il; \
	    select -clear; script syn/elab_unit.ys; blackbox plm_bch_dec; rename plm_bch_dec plm_bch_dec_$$width; \
	    write_rtlil $(ELAB)/bch_dec_$$width.il" && \
	    $(PYTHON) syn/check_undriven.py $(ELAB)/buffers_bch_dec_$$width.il ) > $(ELAB)/bch_dec_$$width.out 2>&1 & \
	  pids="$$pids $$!"; \
	  boxes="$$boxes; read_rtlil $(ELAB)/bch_dec_$$width.il; chtype -set plm_bch_dec_$$width t:plm_bch_dec r:TAG_W=$$width %i"; \
	done; \
	failed=0; \
	for pid in $$pids; do wait $$pid || failed=1; done; \
	cat $(ELAB)/bch_dec_*.out; \
	if [ "$$failed" -ne 0 ]; then echo "elab: a decoder width check failed"; exit 1; fi; \
	echo "elab: checking $(TOP)"; \
	yosys -q -l $(ELAB)/yosys.log -p "read_rtlil $(ELAB)/design.il$$boxes; setparam$$params t:plm_bch_dec_*; \
	  hierarchy -check -top $(TOP); select =plm_bch_dec_* t:plm_bch_dec_* %u; \
	  write_rtlil -selected $(ELAB)/boxes.il; select -clear; script syn/elab_checks.ys" || exit 1; \
	$(PYTHON) syn/check_undriven.py --boxes $(ELAB)/boxes.il

# Proofs of formal/*.sby, FORMAL_JOBS solver processes at once and FORMAL_TIMEOUT s each
formal:
	$(PYTHON) formal/run.py $(if $(FORMAL_JOBS),--jobs $(FORMAL_JOBS)) $(if $(FORMAL_TIMEOUT),--timeout $(FORMAL_TIMEOUT))

test:
	$(PYTHON) dv/run_tests.py --no-checks --coverage

test-long:
	$(PYTHON) dv/run_tests.py --lists dv/lists/long

ci:
	$(PYTHON) dv/run_tests.py --coverage

# Line, branch and cover point figures of the last test run, which must have run with coverage
coverage:
	$(PYTHON) dv/coverage/check.py

# Synthesize the units on ASAP7, UNIT=<name> for one
synth:
	$(MAKE) --no-print-directory -C syn synth UNIT="$(UNIT)"

# Place and route one unit on ASAP7, UNIT=<name>
pnr:
	$(MAKE) --no-print-directory -C syn pnr UNIT="$(UNIT)"

model:
	bash model/run.sh

clean:
	rm -rf $(BUILD)
