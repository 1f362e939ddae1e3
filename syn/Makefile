# =============================================================================
# Makefile
# OpenROAD flow runs, outside CI
# =============================================================================

include units.mk

BUILD      ?= $(CURDIR)/../build/synth
EW_BUILD   ?= small
UNIT       ?=
PYTHON     ?= python3
SYN_CORES  ?= 1
PNR_CORES  ?= $(shell nproc)
OUT_HOLD_MARGIN ?= 0
SYN_LIMIT  ?= 4h
# The flow makes 1_2_yosys.v and 1_2_yosys.sdc in one rule that is not
# grouped, so it runs without the job server to avoid synthesizing twice
FLOW       := $(MAKE) -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk \
              WORK_HOME=$(BUILD) EW_BUILD=$(EW_BUILD)
NETLIST    := $(BUILD)/netlist
DONE       := $(BUILD)/done
RESULTS    := $(BUILD)/results/asap7/englewood
LOGS       := $(BUILD)/logs/asap7/englewood
TIME       := /usr/bin/time -f 'Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.'
SOURCES    := $(wildcard ../rtl/*.sv) ../rtl/ew_default.f $(wildcard *.sv) \
              units.mk config.mk constraint.sdc
SCRIPTS    := timing.tcl model.tcl model_lef.py

ALL_UNITS  := $(LEAF_UNITS) $(TIMED_UNITS) $(PARENT_UNITS) $(TOP_UNITS)
# Longest runs start first
FIRST      := ew_query_load ew_kv_stage ew_append
ORDER      := $(FIRST) $(filter-out $(FIRST),$(ALL_UNITS))
MODEL_UNITS := $(LEAF_UNITS) $(PARENT_UNITS)
REPORT     := $(PYTHON) $(CURDIR)/../tools/syn_report.py $(BUILD)

.PHONY: synth pnr flow-home
.SECONDARY: $(addprefix $(NETLIST)/,$(ALL_UNITS))

# Yosys's abc hangs under a long TMPDIR or a dumb terminal
export TMPDIR := /tmp
ifeq ($(filter-out dumb,$(TERM)),)
export TERM := xterm
endif

flow-home:
	@test -n "$(FLOW_HOME)" || (echo "FLOW_HOME is not set"; exit 1)

# Without UNIT every level runs, leaves first, then the parents on the leaf
# models and the top on the unit models. A unit that fails leaves its reports
# missing, which fails the summary.
ifeq ($(strip $(UNIT)),)
synth: flow-home
	-$(MAKE) -k $(addprefix $(DONE)/,$(ORDER))
	$(REPORT) --level leaf $(LEAF_UNITS) $(TIMED_UNITS) \
	  --level parent $(PARENT_UNITS) --level top $(TOP_UNITS)
else
synth: flow-home
	-$(MAKE) -k $(addprefix $(DONE)/,$(UNIT))
	$(REPORT) --level unit $(UNIT)
endif

# Synthesis, run again on any source change. The flow's own results are
# cleared first, because the flow does not see a changed model.
$(NETLIST)/%: $(SOURCES) | flow-home
	@mkdir -p $(NETLIST)
	@rm -f $@ $(DONE)/$*
	$(FLOW) NUM_CORES=$(SYN_CORES) DESIGN_NAME=$* clean_synth > $(BUILD)/$*.log 2>&1
	timeout $(SYN_LIMIT) $(FLOW) NUM_CORES=$(SYN_CORES) DESIGN_NAME=$* synth \
	  >> $(BUILD)/$*.log 2>&1 || (echo "$*: synthesis failed, see $(BUILD)/$*.log"; exit 1)
	@touch $@

# Timing and, for a unit used as a cell above, its timing models, run again
# when the netlist, a script or a cell model changes
$(DONE)/%: $(NETLIST)/% $(SCRIPTS) | flow-home
	@mkdir -p $(DONE)
	@rm -f $@
	( $(TIME) -o $(LOGS)/$*/ew_timing_time.log $(FLOW) NUM_CORES=$(SYN_CORES) DESIGN_NAME=$* \
	    run RUN_LOG_NAME_STEM=ew_timing \
	    RUN_SCRIPT=$(CURDIR)/$(if $(filter $*,$(MODEL_UNITS)),model.tcl,timing.tcl) && \
	  $(if $(filter $*,$(MODEL_UNITS)),$(PYTHON) model_lef.py $(RESULTS)/$*/$*.lib $(RESULTS)/$*/$*.lef,true) ) \
	  >> $(BUILD)/$*.log 2>&1 || (echo "$*: timing failed, see $(BUILD)/$*.log"; exit 1)
	@touch $@

# A parent is synthesized after the models of its cells exist and timed again
# when one of them changes. Synthesis reads only the cells' ports.
$(foreach unit,$(PARENT_UNITS) $(TOP_UNITS),$(eval $(NETLIST)/$(unit): | $(addprefix $(DONE)/,$(MODELS_$(unit)))))
$(foreach unit,$(PARENT_UNITS) $(TOP_UNITS),$(eval $(DONE)/$(unit): $(addprefix $(DONE)/,$(MODELS_$(unit)))))

# The flow's reports give the worst slack over both corners, so the slack of
# each corner is reported from the routed layout before the check
pnr: flow-home
	$(FLOW) NUM_CORES=$(PNR_CORES) DESIGN_NAME=$(or $(UNIT),ew_top) OUT_HOLD_MARGIN=$(OUT_HOLD_MARGIN) finish
	rm -f $(BUILD)/reports/asap7/englewood/$(or $(UNIT),ew_top)/ew_corners.rpt
	$(FLOW) DESIGN_NAME=$(or $(UNIT),ew_top) run RUN_SCRIPT=$(CURDIR)/corners.tcl \
	  RUN_LOG_NAME_STEM=ew_corners > /dev/null
	$(PYTHON) $(CURDIR)/../tools/pnr_check.py $(BUILD) $(or $(UNIT),ew_top) $(OUT_HOLD_MARGIN)
