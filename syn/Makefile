# =============================================================================
# Makefile
# OpenROAD flow runs, outside CI
# =============================================================================

BUILD    ?= $(CURDIR)/../build/pnr
EW_BUILD ?= small
FLOW     := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk \
            WORK_HOME=$(BUILD) EW_BUILD=$(EW_BUILD) NUM_CORES=$(shell nproc)

.PHONY: synth pnr

synth:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	TMPDIR=/tmp $(FLOW) synth

pnr:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)
	TMPDIR=/tmp $(FLOW) finish
