# Layout of the units in the stock ASAP7 flow, with laypnr as its OpenROAD

UNITS     ?= $(shell awk '$$1 == "unit" {print $$2}' syn/synth.cfg)
NUM_CORES ?= 2
PNR_MINUTES ?= 40
LAYPNR    ?= $(shell command -v laypnr)

PNR_INPUTS := syn/pnr/config.mk syn/pnr/unit.sdc syn/pnr/final_checks.tcl syn/pnr/macro_columns.tcl \
              syn/pnr/pin_sides.tcl
PNR_FLOW    = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
              OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(NUM_CORES)

.PHONY: pnr pnr-report pnr-estimate
.SECONDARY:

# Run every unit, then the table; a unit that fails does not stop the others
pnr:
	@failed=; \
	for unit in $(UNITS); do \
	  $(MAKE) --no-print-directory -f tools/pnr.mk build/pnr/$$unit/flow.done || failed="$$failed $$unit"; \
	done; \
	python3 tools/pnr_report.py --build build/pnr $(UNITS) || failed="$$failed table"; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi

pnr-report:
	python3 tools/pnr_report.py --build build/pnr $(UNITS)

# Time an unfinished layout on parasitics estimated from its placement
pnr-estimate:
	@for unit in $(UNITS); do \
	  $(PNR_FLOW) UNIT=$$unit WORK_HOME=$(CURDIR)/build/pnr/$$unit RUN_SCRIPT=$(CURDIR)/syn/pnr/estimate.tcl \
	    RUN_LOG_NAME_STEM=estimate run > build/pnr/$$unit/estimate.log 2>&1 \
	    || { echo "pnr: $$unit: no estimate, see build/pnr/$$unit/estimate.log"; exit 1; }; \
	  echo "== $$unit"; cat build/pnr/$$unit/reports/asap7/$$unit/base/estimate.rpt; \
	done

# Synthesize a unit whose netlist is missing or older than the RTL, the
# synthesis settings or the unit's constraints
SYNTH_INPUTS := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f rtl/*/*.f) syn/synth.cfg syn/pre_place.sdc

build/synth/%/netlist.v: $(SYNTH_INPUTS) syn/aoh_%.sdc
	python3 tools/synth.py --units $* --jobs 1 --threads 2

# Lay out one unit in its own flow folder. The netlist and SDC are put in
# place of the flow's synthesis results, and make is told with -o that they
# are current, so that synthesis is not run again. A run that takes longer
# than PNR_MINUTES is stopped with its process group and fails.
build/pnr/%/flow.done: build/synth/%/netlist.v $(PNR_INPUTS)
	@rm -rf build/pnr/$*
	@mkdir -p build/pnr/$*/results/asap7/$*/base
	@cp build/synth/$*/netlist.v build/pnr/$*/results/asap7/$*/base/1_2_yosys.v
	@cp syn/pnr/unit.sdc build/pnr/$*/results/asap7/$*/base/1_2_yosys.sdc
	@echo "pnr: $* started at $$(date +%T), log build/pnr/$*/flow.log"
	@start=$$(date +%s); \
	timeout $$(( $(PNR_MINUTES) * 60 )) $(PNR_FLOW) UNIT=$* WORK_HOME=$(CURDIR)/build/pnr/$* \
	  -o $(CURDIR)/build/pnr/$*/results/asap7/$*/base/1_2_yosys.v \
	  -o $(CURDIR)/build/pnr/$*/results/asap7/$*/base/1_2_yosys.sdc \
	  finish > build/pnr/$*/flow.log 2>&1; status=$$?; \
	echo $$(( $$(date +%s) - start )) > build/pnr/$*/seconds; \
	echo "pnr: $* ended ($$status) after $$(cat build/pnr/$*/seconds) s"; \
	if [ $$status -eq 124 ]; then echo "pnr: $* stopped after $(PNR_MINUTES) minutes"; exit 1; fi; \
	if [ $$status -ne 0 ]; then tail -20 build/pnr/$*/flow.log; exit 1; fi
	@touch $@

# Prove each routed unit netlist equal to its RTL. EQUIV_ARGS takes the
# options of tools/eqcheck.py, for example --budget 7200 or --chain.
EQUIV_ARGS ?=

.PHONY: eqcheck
eqcheck:
	python3 tools/eqcheck.py $(EQUIV_ARGS) $(UNITS)
