# =============================================================================
# config.mk
# OpenROAD flow configuration for ASAP7
# =============================================================================

export PLATFORM           = asap7
export DESIGN_NICKNAME    = englewood
export DESIGN_NAME        ?= ew_top
export FLOW_VARIANT       = $(DESIGN_NAME)
export EW_BUILD           ?= small

REPO                      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
include $(REPO)/syn/units.mk

# Sources and constraints
export VERILOG_FILES      = $(shell sed -n 's#^rtl/#$(REPO)/rtl/#p' $(REPO)/rtl/ew_default.f)
export VERILOG_DEFINES    = -DSYNTHESIS $(shell sed -n 's/^+define+/-D/p' $(REPO)/rtl/ew_$(EW_BUILD).f)
export SDC_FILE           = $(REPO)/syn/constraint.sdc

# The timing wrapper places a unit between the registers that drive and take
# its ports in the parent, which is too large to synthesize here
WRAPPER_UNITS             := ew_score_convert_syn
ifneq ($(filter $(DESIGN_NAME),$(WRAPPER_UNITS)),)
export VERILOG_FILES      += $(REPO)/syn/$(DESIGN_NAME).sv
endif

# Cells with a model lose their source, so slang takes them from the model's
# Liberty cell and ignores the parameters of the instance, which must match
# the defaults the cell was synthesized with. Layout runs of the small build
# keep every source.
EW_MODELS                 ?= $(if $(filter default,$(EW_BUILD)),1,0)
export EW_MODEL_CELLS     := $(if $(filter 1,$(EW_MODELS)),$(MODELS_$(DESIGN_NAME)))
MODEL_CELLS               := $(EW_MODEL_CELLS)
MODEL_FILES               := $(foreach cell,$(MODEL_CELLS),$(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)/$(cell)/$(cell))
export VERILOG_FILES      := $(filter-out $(patsubst %,$(REPO)/rtl/%.sv,$(MODEL_CELLS)),$(VERILOG_FILES))

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE     :=

# The exp2, reciprocal and log2 tables are inferred as ROMs, which map to
# logic, so their units are allowed memories above the RAM limit
ROM_UNITS                 := ew_softmax_exp2 ew_softmax ew_merge_prep ew_merge_fin ew_top
ifneq ($(filter $(DESIGN_NAME),$(ROM_UNITS)),)
export SYNTH_MEMORY_MAX_BITS = 65536
endif

# The score array's output FIFO (12 entries of 884 bits) is read and written
# in one cycle, which the one-port macro cannot do, so it stays in flops.
FLOP_ARRAY_UNITS          := ew_score_array
ifneq ($(filter $(DESIGN_NAME),$(FLOP_ARRAY_UNITS)),)
export SYNTH_MEMORY_MAX_BITS = 16384
endif

# Macros and corners
MACROS                    := fakeram7_64x256 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS    = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef) $(addsuffix .lef,$(MODEL_FILES))
export ADDITIONAL_LIBS    = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib) $(addsuffix .lib,$(MODEL_FILES))
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# The fast corner reads the fast timing models of the cells
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(filter-out $(addsuffix .lib,$(MODEL_FILES)),$(ADDITIONAL_LIBS)) \
                            $(addsuffix _bc.lib,$(MODEL_FILES))
export GDS_ALLOW_EMPTY    = fake.*
export MACRO_PLACE_HALO   = 2 2

# Routing adds a few ps of skew after the last hold repair, so hold is
# repaired with a margin. The routed clock tree can reach the flops earlier
# than the global route's estimate (by 36 ps at BC in ew_bt_walker), which an
# output path carries whole, so a unit can be laid out with its outputs
# repaired against a minimum output delay made earlier by OUT_HOLD_MARGIN. The
# sign-off report (corners.tcl) times the constraint without it.
export HOLD_SLACK_MARGIN  = 30
export OUT_HOLD_MARGIN    ?= 0

# Floorplan and placement
export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.45
