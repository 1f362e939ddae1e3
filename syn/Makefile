# =============================================================================
# Makefile
# OpenROAD flow runs, outside CI
# =============================================================================

BUILD     ?= $(CURDIR)/../build/pnr
EW_BUILD  ?= small
UNIT      ?= ew_top
PYTHON    ?= python3
SYN_CORES ?= $(shell nproc)
FLOW      := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk \
             WORK_HOME=$(BUILD) EW_BUILD=$(EW_BUILD) NUM_CORES=$(SYN_CORES)

.PHONY: synth pnr flow-home

flow-home:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)

# One unit after another, so only one synthesis holds memory at a time. A
# unit that fails leaves its reports missing, which fails the summary.
synth: flow-home
	@mkdir -p $(BUILD)
	for unit in $(UNIT); do \
	  rm -f $(BUILD)/reports/asap7/englewood/$$unit/ew_timing.rpt; \
	  TMPDIR=/tmp $(FLOW) DESIGN_NAME=$$unit synth > $(BUILD)/$$unit.log 2>&1 && \
	  TMPDIR=/tmp $(FLOW) DESIGN_NAME=$$unit run RUN_SCRIPT=$(CURDIR)/timing.tcl \
	    RUN_LOG_NAME_STEM=ew_timing >> $(BUILD)/$$unit.log 2>&1 || \
	    echo "$$unit: flow failed, see $(BUILD)/$$unit.log"; \
	done
	$(PYTHON) $(CURDIR)/../tools/syn_report.py $(BUILD) $(UNIT)

pnr: flow-home
	TMPDIR=/tmp $(FLOW) DESIGN_NAME=$(UNIT) finish
