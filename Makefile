# =============================================================================
# Makefile
# Lint, test, elaboration, model checking and implementation
# =============================================================================

SHELL      := /bin/bash
BUILD      := build
JOBS       ?= $(shell nproc)
VJOBS      ?= 2
SEED       ?= 1

VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3
CXX        ?= g++

RTL_F      := rtl/ew_default.f
BUILDS     := default minimal small
SIM_MODELS := dv/sim/fakeram7_64x256.sv dv/sim/fakeregfile_32x46.sv dv/sim/fakeregfile_64x64.sv
MACRO_BB   := syn/fakeram7_64x256_bb.sv syn/fakeregfile_32x46_bb.sv syn/fakeregfile_64x64_bb.sv
MODEL_SRC  := dv/model/ew_numerics.cpp dv/model/ew_model.cpp
VLT_WAIVE  := lint/waivers.vlt

# Every generated C++ file is compiled alone (no output groups), so a changed
# module recompiles only its own files. The code that runs once (constructors,
# initial blocks) is compiled at -O0 and the rest at -O1.
VCOMMON    := --timing --assert -Wno-fatal --x-assign unique \
              --x-initial unique -O2 --threads 1 -j $(VJOBS) --output-groups 0 \
              -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model" $(VLT_WAIVE)
VOPT       := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
VFLAGS     := --binary $(VCOMMON) $(VOPT)

# Unit testbenches whose suite lines each run for a second or less are
# compiled wholly at -O0. That halves their build from an empty cache and
# costs a few seconds over all their lines. The runtime library keeps -O1, so
# every build shares its cached objects.
UNIT_QUICK := cmd_write query_load sched_walker
VQUICK     := --binary $(VCOMMON) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

# Compiler cache for the Verilator C++. Paths are hashed relative to the
# repository and without the working folder, so that the mutant copies under
# the build folder hit the entries of the main builds. Verilator writes its
# headers just before the compile, and ccache distrusts a header that new, so
# without the include_file sloppiness it compiles the precompiled header again.
# A new precompiled header never matches the cached one byte for byte, so every
# object of that build would then be compiled again as well.
CCACHE     ?= $(shell command -v ccache)
ifneq ($(CCACHE),)
export OBJCACHE          := $(CCACHE)
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR    ?= $(CURDIR)
export CCACHE_NOHASHDIR  := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE    ?= 20G
endif

# ccache hashes the locale variables. Python started in the C locale sets
# LC_CTYPE for its children (PEP 538), so without a fixed locale the mutant
# builds that tools/mutants.py starts under an empty CI environment missed
# every entry of the main builds.
export LC_ALL := C

UNITS      := score_array query_load softmax out_array kv_fetch kv_stage sched_walker cmd_write append \
              susp_store

.PHONY: all ci lint test elab formal formal-lint formal-covers formal-open coverage coverage-check model accuracy mutants \
        synth pnr clean

all: lint test elab

# The steps run one after another, each with every make job slot, and each
# prints its CPU time. The suite and the mutants start one process per job
# slot, so they run alone to keep every test inside its time-out. The coverage
# check reads the data that the suite's top-level runs leave.
STEP        = TIMEFORMAT="ci: $(1), %3U s user, %3S s system, %0R s wall"; time

ci:
	@$(call STEP,lint) $(MAKE) lint
	@$(call STEP,elaboration) $(MAKE) elab
	@$(call STEP,formal) $(MAKE) formal
	@$(call STEP,testbench builds) $(MAKE) $(TEST_BINS)
	@$(call STEP,test) $(MAKE) test
	@$(call STEP,coverage check) $(MAKE) coverage-check
	@$(call STEP,mutants) $(MAKE) mutants

# =============================================================================
# Lint
# =============================================================================

lint: $(addprefix lint-,$(BUILDS)) lint-tb lint-syn

# The timing wrapper of the score conversion, which only the synthesis flow
# reads
SYN_CONV_F  := rtl/ew_pkg.sv rtl/ew_score_convert.sv syn/ew_score_convert_syn.sv
lint-syn:
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVE) $(SYN_CONV_F) --top-module ew_score_convert_syn
	$(SLANG) -q -Werror $(SYN_CONV_F) --top ew_score_convert_syn
	@echo "lint syn wrapper: clean"

# The top-level testbench, against the default build
lint-tb:
	$(VERILATOR) --lint-only -Wall --timing --assert $(VLT_WAIVE) -f $(RTL_F) $(SIM_MODELS) -f dv/tb/ew_tb.f --top-module tb_top
	@echo "lint tb: clean"

lint-%:
	$(VERILATOR) --lint-only -Wall $(VLT_WAIVE) -f rtl/ew_$*.f $(MACRO_BB) --top-module ew_top
	$(SLANG) -q -Werror -f rtl/ew_$*.f $(MACRO_BB) --top ew_top
	@echo "lint $*: clean"

# =============================================================================
# Reference model
# =============================================================================

$(BUILD)/model/libewmodel.so: $(MODEL_SRC) dv/model/ew_model.h
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -fPIC -shared -Idv/model $(MODEL_SRC) -o $@

$(BUILD)/model/test_model: dv/model/test_model.cpp $(MODEL_SRC) dv/model/ew_model.h
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Idv/model dv/model/test_model.cpp $(MODEL_SRC) -o $@

# =============================================================================
# Unit testbenches
# =============================================================================

# $(1) binary name, $(2) testbench folder under dv/unit, $(3) extra options
define UNIT_RULE
$(BUILD)/unit/$(1)/Vtb_$(2): $(wildcard rtl/*.sv) $(wildcard dv/unit/$(2)/*) $(MODEL_SRC)
	@mkdir -p $$(@D)
	$(VERILATOR) $(if $(filter $(1),$(UNIT_QUICK)),$(VQUICK),$(VFLAGS)) $(3) -Mdir $$(@D) -o Vtb_$(2) \
	  --top-module tb_$(2) \
	  -f $(RTL_F) $(SIM_MODELS) $$(sort $$(wildcard dv/unit/$(2)/*_pkg.sv)) \
	  $$(filter-out %_pkg.sv,$$(wildcard dv/unit/$(2)/*.sv)) \
	  $$(addprefix $(CURDIR)/,$$(wildcard dv/unit/$(2)/*.cpp) $(MODEL_SRC)) > $$(@D)/build.txt 2>&1 \
	  || (tail -40 $$(@D)/build.txt; exit 1)
endef
$(foreach u,$(UNITS),$(eval $(call UNIT_RULE,$(u),$(u),)))
$(eval $(call UNIT_RULE,kv_fetch_small,kv_fetch,+define+TB_CFG=EW_CFG_SMALL))

# =============================================================================
# Top-level testbench
# =============================================================================

# One build serves the suite and the coverage check. Line coverage counts
# every branch arm as its own point, and user coverage counts the cover
# properties. The testbench's own lines carry no points, since only the
# RTL is measured. The main in tools writes one data file per run into
# EW_COVERAGE_DIR, because runs side by side would share Verilator's default
# file.
TB_COV     := --coverage-line --coverage-user tools/tb_coverage.vlt

$(BUILD)/tb/Vtb_top: $(wildcard rtl/*.sv) $(wildcard dv/tb/*) $(MODEL_SRC) tools/tb_top_main.cpp \
                     tools/tb_coverage.vlt
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --build $(VCOMMON) $(VOPT) $(TB_COV) -Mdir $(@D) -o Vtb_top --top-module tb_top \
	  -f $(RTL_F) $(SIM_MODELS) -f dv/tb/ew_tb.f \
	  $(addprefix $(CURDIR)/,$(wildcard dv/tb/*.cpp) $(MODEL_SRC) tools/tb_top_main.cpp) \
	  > $(@D)/build.txt 2>&1 || (tail -40 $(@D)/build.txt; exit 1)

# The same testbench on the small build. Coverage is taken from the default
# build only, so this one has no instrumentation and no cover bind, whose
# scale queue point reads an FP8 block that the small build leaves out.
SMALL_TB_SRC := $(filter-out dv/tb/ew_tb_cover.sv,$(filter %.sv,$(shell cat dv/tb/ew_tb.f)))

$(BUILD)/tb_small/Vtb_top: $(wildcard rtl/*.sv) rtl/ew_small.f $(wildcard dv/tb/*) $(MODEL_SRC)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) +define+EW_TB_NO_COVER -Mdir $(@D) -o Vtb_top --top-module tb_top \
	  -f rtl/ew_small.f $(SIM_MODELS) -Idv/tb $(SMALL_TB_SRC) \
	  $(addprefix $(CURDIR)/,$(wildcard dv/tb/*.cpp) $(MODEL_SRC)) \
	  > $(@D)/build.txt 2>&1 || (tail -40 $(@D)/build.txt; exit 1)

# =============================================================================
# Test suite
# =============================================================================

TEST_BINS := $(BUILD)/model/test_model $(BUILD)/model/libewmodel.so \
             $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/Vtb_$(u)) \
             $(BUILD)/unit/kv_fetch_small/Vtb_kv_fetch $(BUILD)/tb/Vtb_top \
             $(BUILD)/tb_small/Vtb_top

COV_DATA   := $(BUILD)/cov/data
COV_EXCL   := dv/tests/coverage_exclusions.txt

test: $(TEST_BINS)
	rm -rf $(COV_DATA)
	mkdir -p $(COV_DATA)
	EW_COVERAGE_DIR=$(abspath $(COV_DATA)) SUITE_JOBS=$(JOBS) \
	  tools/run_suite.sh dv/tests/suite.txt doc/known_issues.rst $(BUILD)/suite

accuracy: $(BUILD)/model/libewmodel.so
	$(PYTHON) dv/ref/accuracy.py --sweep full

# =============================================================================
# Elaboration checks
# =============================================================================

# Each shipped build is elaborated on its own, in one single-threaded Yosys
# run per build.
elab: $(addprefix elab-,$(BUILDS))

# check -assert fails on undriven or multiply driven nets and logic loops, and
# the select fails on any latch left after proc. No opt_clean runs before the
# check, because on the flat default build it took longer than the check
# itself, and the cells it would remove can only add to what check reports.
#
# The loop search in check copies a cell's whole port for every bit edge, so
# wide cells cost the square of their width. The table reads ($bmux) are
# rewritten as $pmux cells, whose wide forms check models as whole-cell edges,
# and wide bitwise cells and muxes are split into one-bit gates. Both keep
# every driver, and neither removes a path from an input bit to an output bit.
ELAB_SPLIT := bmuxmap -pmux; \
              simplemap t:\$$mux t:\$$bwmux %u r:WIDTH>=1024 %i; \
              simplemap t:\$$and t:\$$or t:\$$xor t:\$$xnor t:\$$not %u %u %u %u r:Y_WIDTH>=1024 %i

elab-%:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -p "\
	  read_slang -DSYNTHESIS -f rtl/ew_$*.f $(MACRO_BB) --top ew_top; \
	  hierarchy -check -top ew_top; proc; $(ELAB_SPLIT); check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

# =============================================================================
# Formal proofs
# =============================================================================

SBY        ?= sby
FV_RTL     := rtl/ew_pkg.sv rtl/ew_kv_fetch_pkg.sv rtl/ew_skid.sv rtl/ew_fifo.sv \
              rtl/ew_kv_fetch_plan.sv rtl/ew_rd_arb.sv rtl/ew_rd_tracker.sv \
              rtl/ew_rd_mgr.sv rtl/ew_kv_fetch.sv rtl/ew_cmd_cpl.sv rtl/ew_cmd_fetch.sv \
              rtl/ew_sched.sv rtl/ew_write_path.sv rtl/ew_append_quant.sv rtl/ew_append_beat.sv \
              rtl/ew_append.sv
FV_RTL     += dv/sim/fakeram7_64x256.sv rtl/ew_sram_1p.sv rtl/ew_susp_store.sv
FV_RTL     += rtl/ew_csr.sv rtl/ew_cmd_check.sv rtl/ew_cmd_proc.sv
FV_RTL     += rtl/ew_bt_walker.sv dv/sim/fakeregfile_32x46.sv dv/sim/fakeregfile_64x64.sv \
              rtl/ew_rf_1r1w.sv rtl/ew_kv_stage_e4m3.sv rtl/ew_kv_stage_kexp.sv \
              rtl/ew_kv_stage_side.sv
FV_TOPS    := ew_fifo_fv ew_skid_fv ew_kv_fetch_plan_fv ew_rd_mgr_fv ew_kv_fetch_fv \
              ew_cmd_cpl_fv ew_cmd_fetch_fv ew_sched_fv ew_write_path_fv ew_append_fv
FV_TOPS    += ew_susp_store_fv
FV_TOPS    += ew_high_cmd_fv
FV_TOPS    += ew_bt_order_fv ew_plan_order_fv ew_stage_order_fv
FV_TOPS    += ew_kv_hoist_fv

# Output array with merge and finalize, over formal stand-ins of the datapath
# leaves (dv/formal/abstract), so it is compiled apart from FV_RTL
FV_OUT_CPL := rtl/ew_pkg.sv rtl/ew_fifo.sv dv/formal/abstract/ew_merge_prep.sv \
              dv/formal/abstract/ew_out_mac.sv dv/formal/abstract/ew_out_bank.sv \
              dv/formal/abstract/ew_merge_lane.sv rtl/ew_out_array.sv rtl/ew_merge_fin.sv \
              dv/formal/ew_out_cpl_fv.sv

# Merge and finalize alone, over the same stand-ins
FV_MERGE_FIN := rtl/ew_pkg.sv rtl/ew_fifo.sv dv/formal/abstract/ew_merge_prep.sv \
                dv/formal/abstract/ew_merge_lane.sv rtl/ew_merge_fin.sv \
                dv/formal/ew_merge_fin_fv.sv

# Softmax row over a formal stand-in of the row sum (dv/formal/abstract), so
# it is compiled apart from FV_RTL
FV_SMX     := rtl/ew_pkg.sv rtl/ew_fifo.sv rtl/ew_softmax_pkg.sv dv/formal/abstract/ew_softmax_sum.sv \
              rtl/ew_softmax_row.sv dv/formal/ew_softmax_row_fv.sv

# Softmax read side over formal stand-ins of its exp2 and V scale rows
FV_SMX_READ := rtl/ew_pkg.sv rtl/ew_softmax_pkg.sv dv/formal/abstract/ew_softmax_exp2.sv \
               dv/formal/abstract/ew_fp8_vscale.sv rtl/ew_softmax_read.sv dv/formal/ew_softmax_read_fv.sv
FV_SBY     := $(SBY) -f --sequential

# One run per sby task, so the tasks of one file can run side by side
FV_RUNS    := ew_fifo.depth2 ew_fifo.depth3 ew_skid. ew_kv_fetch_plan.base ew_kv_fetch_plan.cut \
              ew_rd_mgr.port0 ew_rd_mgr.port1 ew_rd_mgr.cover ew_kv_fetch.cover \
              ew_kv_fetch.hoist_cover ew_kv_fetch.cut_prove ew_kv_fetch.cut_cover \
              ew_cmd_cpl.prove ew_cmd_cpl.cover ew_cmd_fetch.prove ew_cmd_fetch.slots4 \
              ew_cmd_fetch.cover \
              ew_write_path.prove ew_write_path.cover ew_append.prove
FV_RUNS    += ew_susp_store.prove ew_susp_store.cover
FV_RUNS    += ew_sched.prove ew_sched.cover ew_high_cmd.prove
FV_RUNS    += ew_bt_order.prove ew_bt_order.cover ew_plan_order.prove ew_plan_order.cover
FV_RUNS    += ew_kv_hoist.prove ew_kv_hoist.bound ew_kv_hoist.cover
FV_RUNS    += ew_stage_order.keys ew_stage_order.values ew_stage_order.cover
FV_RUNS    += ew_out_cpl.array ew_out_cpl.array_bound ew_out_cpl.array_cover ew_out_cpl.fin_cover
FV_RUNS    += ew_merge_fin.prove ew_merge_fin.records ew_merge_fin.cover
FV_RUNS    += ew_softmax_row.fill ew_softmax_row.first ew_softmax_row.save ew_softmax_row.kept \
              ew_softmax_row.room
FV_RUNS    += ew_softmax_read.record ew_softmax_read.cover

# Runs kept out of make formal for their CPU time (make formal-covers)
FV_COVERS  := ew_append.cover
FV_COVERS  += ew_high_cmd.slots4 ew_high_cmd.cover

# Bounded fetch engine runs whose properties ew_kv_fetch.cut_prove and
# ew_kv_hoist prove unbounded in a wider environment
FV_COVERS  += ew_kv_fetch.bmc ew_kv_fetch.hoist ew_kv_fetch.cut

# Runs that fail on the present RTL, each listed in doc/known_issues.rst
FV_KNOWN   :=

# Runs that end undecided at their time-out, each listed in
# doc/known_issues.rst. make formal-open fails while any of them does.
FV_OPEN    := ew_out_cpl.prove ew_out_cpl.bound ew_out_cpl.fin \
              ew_out_cpl.fin_ok ew_out_cpl.array_err ew_out_cpl.bmc ew_out_cpl.cover \
              ew_out_cpl.fin_bmc
FV_COVERS  += ew_softmax_row.cover ew_softmax_row.room_cover

formal: $(addprefix formal-run-,$(FV_RUNS)) $(addprefix formal-known-,$(FV_KNOWN)) formal-lint
	@echo "formal: all proofs passed"

formal-covers: $(addprefix formal-run-,$(FV_COVERS))

formal-open: $(addprefix formal-run-,$(FV_OPEN))

# Each task gets its own prefix, because two tasks of one file started side
# by side under one prefix share sby's status database and can fail.
formal-run-%:
	@mkdir -p $(BUILD)/formal
	$(FV_SBY) --prefix $(BUILD)/formal/$(basename $*)-$(subst .,,$(suffix $*)) dv/formal/$(basename $*).sby $(subst .,,$(suffix $*))

# A known failure passes the target only with sby's counterexample code (2)
# and its name in the known issues. A time-out, an undecided run, an error or
# an unexpected pass stops the target.
formal-known-%:
	@mkdir -p $(BUILD)/formal
	@$(FV_SBY) --prefix $(BUILD)/formal/$(basename $*)-$(subst .,,$(suffix $*)) \
	  dv/formal/$(basename $*).sby $(subst .,,$(suffix $*)) > $(BUILD)/formal/$*.log 2>&1; rc=$$?; \
	if [ $$rc -eq 2 ] && grep -q '``$*``' doc/known_issues.rst; then \
	  echo "formal $*: known failure (doc/known_issues.rst)"; \
	elif [ $$rc -eq 0 ]; then \
	  echo "formal $*: passes, remove it from FV_KNOWN and the known issues"; exit 1; \
	else \
	  tail -5 $(BUILD)/formal/$*.log; echo "formal $*: sby returned $$rc"; exit 1; \
	fi

# The same properties in their concurrent form, compiled by Verilator. The
# property modules observe internal nets, so unused-signal warnings are off.
formal-lint:
	for t in $(FV_TOPS); do \
	  $(VERILATOR) --lint-only -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
	    --assert $(FV_RTL) dv/formal/$$t.sv --top-module $$t || exit 1; \
	done
	for d in "" +define+OUT_CPL_BOUND +define+OUT_CPL_NOERR +define+OUT_CPL_ARRAY \
	    +define+OUT_CPL_ARRAY+OUT_CPL_BOUND +define+OUT_CPL_FIN +define+OUT_CPL_FIN+OUT_CPL_NOERR; do \
	  $(VERILATOR) --lint-only -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
	    --assert -Idv/formal $$d $(FV_OUT_CPL) --top-module ew_out_cpl_fv || exit 1; \
	done
	for d in +define+MERGE_FIN_PASSES=4 +define+MERGE_FIN_RECORDS; do \
	  $(VERILATOR) --lint-only -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
	    --assert -Idv/formal $$d $(FV_MERGE_FIN) --top-module ew_merge_fin_fv || exit 1; \
	done
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
	  --assert $(FV_SMX) --top-module ew_softmax_row_fv
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
	  --assert $(FV_SMX_READ) --top-module ew_softmax_read_fv

# =============================================================================
# Coverage
# =============================================================================

# At least 90% of the RTL's line and branch points, and every cp_ cover point
# hit or excluded with its reason. The unit testbenches are not counted.
coverage-check:
	$(PYTHON) tools/cov_summary.py --data $(COV_DATA) --rtl rtl --exclusions $(COV_EXCL) --min 90 \
	  --known doc/known_issues.rst

coverage: test
	$(MAKE) coverage-check

# =============================================================================
# Model checking, mutants and implementation (outside CI except mutants)
# =============================================================================

model:
	$(MAKE) -C dv/murphi BUILD=$(abspath $(BUILD))/murphi

mutants:
	$(PYTHON) tools/mutants.py run --table dv/mutants/table.csv --suite dv/tests/suite.txt \
	  --known doc/known_issues.rst --build $(BUILD)/mutants --jobs $(JOBS) --suite-logs $(BUILD)/suite

# The flat default build does not fit one synthesis run, so it is timed in
# levels (syn/units.mk). Without UNIT every level runs, with UNIT only the
# named units and the models they need (make synth UNIT=ew_sched).
UNIT       ?=
SYN_JOBS   ?= 2

synth:
	$(MAKE) -C syn -j $(SYN_JOBS) synth EW_BUILD=default UNIT="$(UNIT)" BUILD=$(abspath $(BUILD))/synth

pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/pnr

# =============================================================================
# Gate level (outside CI)
# =============================================================================

# Every unit that holds control state is taken from make synth at the
# default size and flattened. The leaves and parents are those of
# syn/units.mk, and the replicated datapath cells of a parent stay RTL, except
# the merge preparation, which is a single cell with its own control state.
# Icarus runs the reset check on the ASAP7 cell models. The top-level test
# replaces every cell by its Liberty function, because Verilator's front end
# slows far more than linearly with the cell models. GATE_UNITS can name fewer
# of them.
include syn/units.mk

GATE        := $(BUILD)/gate
SYN_WORK    := $(abspath $(BUILD))/synth
CTRL_UNITS  := ew_cmd_proc ew_sched ew_bt_walker ew_kv_fetch ew_kv_stage ew_susp_store \
               ew_write_path ew_append ew_stats \
               ew_query_load ew_score_array ew_softmax ew_out_array ew_merge_fin ew_merge_prep
GATE_UNITS  ?= $(CTRL_UNITS)
GATE_TB     := $(GATE)/tb/$(shell echo $(GATE_UNITS) | tr ' ' '-')
GATE_TEST   := bf16_d64
CELL_MODELS := $(filter-out %/dff.v %/empty.v,$(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*.v))
CELL_LIBS   := $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)
GATE_RTL    := $(filter-out $(patsubst %,rtl/%.sv,$(GATE_UNITS)),$(shell cat $(RTL_F)))
GATE_TB_SRC := $(filter-out dv/tb/ew_tb_cover.sv dv/tb/ew_tb_props.sv,$(filter %.sv,$(shell cat dv/tb/ew_tb.f)))
IVERILOG    ?= iverilog
VVP         ?= vvp

.PHONY: gate gate-test gate-reset gate-reset-group gate-cells
.PRECIOUS: $(SYN_WORK)/netlist/% $(GATE)/net/%.v $(GATE)/func/%.v $(GATE)/lib/%/done

gate: gate-reset gate-test

gate-cells:
	@test -n "$(CELL_MODELS)" -a "$(words $(CELL_LIBS))" = 5 || \
	  (echo "no ASAP7 cell models or Liberty files, FLOW_HOME is '$(FLOW_HOME)'"; exit 1)

# A netlist that is missing or older than the RTL is synthesized first.
# GATE_SYNTH=no takes the netlists as they are, for example those of a make
# synth that is still running on the same commit, through a link to its
# folder. A missing netlist then stops the check.
GATE_SYNTH  ?= yes
ifeq ($(GATE_SYNTH),yes)
$(SYN_WORK)/netlist/%: $(wildcard rtl/*.sv) rtl/ew_default.f syn/config.mk syn/units.mk
	$(MAKE) -C syn $@ EW_BUILD=default BUILD=$(SYN_WORK)
endif

# Clock gates have no Liberty function and must not be in a netlist. Mapping
# adds the unused inverted state of each Liberty flop, which is removed again.
# RAM macros and the leaf cells of a parent stay instances, and the simulation
# models and the leaf RTL stand behind them.
GATE_LIBS    = $(CELL_LIBS) $(foreach cell,$(MODELS_$*),$(SYN_WORK)/results/asap7/englewood/$(cell)/$(cell).lib)
GATE_MACROS := $(MACRO_BB)

$(GATE)/net/%.v $(GATE)/func/%.v: $(SYN_WORK)/netlist/% | gate-cells
	@mkdir -p $(GATE)/net $(GATE)/func
	TMPDIR=/tmp $(YOSYS) -q -l $(GATE)/$*.log -p "\
	  read_liberty -lib $(GATE_LIBS); read_verilog -sv -lib $(GATE_MACROS); \
	  read_verilog $(SYN_WORK)/results/asap7/englewood/$*/1_2_yosys.v; \
	  hierarchy -check -top $*; setattr -mod -unset keep_hierarchy; flatten -noscopeinfo; hierarchy -top $*; \
	  select -assert-none t:ICG*; \
	  write_verilog -noattr $(GATE)/net/$*.v; design -reset; \
	  read_liberty -ignore_miss_func $(CELL_LIBS); \
	  $(if $(MODELS_$*),read_liberty -lib $(filter-out $(CELL_LIBS),$(GATE_LIBS));) \
	  read_verilog -sv -lib $(GATE_MACROS); read_verilog $(GATE)/net/$*.v; \
	  hierarchy -check -top $*; flatten -noscopeinfo; opt_clean -purge; write_verilog -noattr $(GATE)/func/$*.v"

# Each netlist is verilated alone into a library (--lib-create), so one
# Verilator front end never holds more than one netlist. The libraries are
# made one at a time, and tb_top links them in place of the units' RTL. Their
# C++ is compiled at -O0 to keep the build short. The cover bind and the
# property bind read names inside the replaced units, so both are left out and
# the RTL is read without its assertions.
GATE_VFLAGS := --cc -Wno-fatal --x-assign unique --x-initial unique --threads 1 --output-groups 0 \
               -Wno-PINNOTFOUND +define+SYNTHESIS
GATE_LIB     = $(GATE)/lib/$(1)/lib$(1).a

# One library at a time, in the order of GATE_UNITS
$(foreach i,$(shell seq 2 $(words $(GATE_UNITS))),$(eval \
  $(GATE)/lib/$(word $(i),$(GATE_UNITS))/done: | $(GATE)/lib/$(word $(i),x $(GATE_UNITS))/done))

# A parent's library takes the netlist of a leaf cell that is checked too
GATE_CELLS   = $(filter $(MODELS_$(1)),$(GATE_UNITS))

.SECONDEXPANSION:
$(GATE)/lib/%/done: $(GATE)/func/%.v $$(addprefix $(GATE)/func/,$$(addsuffix .v,$$(call GATE_CELLS,$$*)))
	@rm -rf $(@D); mkdir -p $(@D)
	$(VERILATOR) $(GATE_VFLAGS) --lib-create $* --top-module $* -Mdir $(@D) \
	  $(filter-out $(patsubst %,rtl/%.sv,$* $(call GATE_CELLS,$*)),$(shell cat $(RTL_F))) $(SIM_MODELS) $^ \
	  > $(@D)/build.txt 2>&1 || (tail -40 $(@D)/build.txt; exit 1)
	$(MAKE) -C $(@D) -f V$*.mk -j $(VJOBS) OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 lib$*.a \
	  >> $(@D)/build.txt 2>&1 || (tail -40 $(@D)/build.txt; exit 1)
	@touch $@

$(GATE_TB)/Vtb_top: $(patsubst %,$(GATE)/func/%.v,$(GATE_UNITS)) $(patsubst %,$(GATE)/lib/%/done,$(GATE_UNITS)) $(wildcard dv/tb/*) $(MODEL_SRC)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) +define+SYNTHESIS +define+EW_TB_NO_COVER -Wno-PINNOTFOUND -Mdir $(@D) -o Vtb_top --top-module tb_top \
	  $(GATE_RTL) $(SIM_MODELS) $(foreach unit,$(GATE_UNITS),$(GATE)/lib/$(unit)/$(unit).sv) -Idv/tb $(GATE_TB_SRC) \
	  $(addprefix $(CURDIR)/,$(wildcard dv/tb/*.cpp) $(MODEL_SRC)) \
	  $(foreach unit,$(GATE_UNITS),$(abspath $(call GATE_LIB,$(unit)))) \
	  > $(@D)/build.txt 2>&1 || (tail -40 $(@D)/build.txt; exit 1)

gate-test: $(GATE_TB)/Vtb_top
	$(GATE_TB)/Vtb_top +verilator+rand+reset+2 +verilator+seed+1 +TEST=$(GATE_TEST) +SEED=1 \
	  +DUMP=$(GATE_TB)/$(GATE_TEST).dump > $(GATE_TB)/test.log 2>&1 || (tail -20 $(GATE_TB)/test.log; exit 1)
	@grep -q "^TEST PASSED" $(GATE_TB)/test.log || (tail -20 $(GATE_TB)/test.log; exit 1)
	@echo "gate test $(GATE_TEST): passed"

# The reset check runs ew_top in Icarus with the netlists in place of their
# units. Yosys writes the rest of the top from the RTL as plain Verilog, with
# ew_rst_sync, the units left in RTL and the leaf cells of the parents. The
# netlist ports are plain vectors, so the parameter overrides of ew_top and
# its enum-typed connections to them are let through. The nets of ew_top keep
# their names, because the testbench reads them and opt_clean would otherwise
# keep one name of two joined nets.
#
# The replicated datapath cells of the parents (GATE_EMPTY) hold no reset
# state, but in RTL they were most of what Icarus elaborated, so they are left
# as empty modules. Their outputs float, which can only add unknown bits. A
# group's shell is not written again when GATE_EMPTY changes, so remove it
# first.
#
# Icarus holds every cell instance of one run in memory, so make gate-reset
# runs one Icarus build per group of GATE_GROUPS (units joined by +), each
# with the rest of ew_top from the RTL, and fails if any group fails.
# GATE_UNITS names the units of one group for gate-reset-group. Each group's
# folder keeps the wall, CPU and peak memory figures of its build and run.
GATE_GROUPS ?= ew_cmd_proc+ew_sched+ew_bt_walker+ew_write_path+ew_stats+ew_merge_prep \
               ew_kv_fetch+ew_susp_store ew_kv_stage+ew_append ew_query_load ew_out_array \
               ew_score_array+ew_softmax+ew_merge_fin
GATE_EMPTY  ?= ew_score_row ew_score_scale ew_softmax_exp2 ew_fp8_vscale ew_out_bank ew_out_mac ew_merge_lane
GATE_RESET  := $(GATE)/reset/$(shell echo $(GATE_UNITS) | tr ' ' '-')
GATE_LEAVES := $(filter-out $(GATE_UNITS) $(GATE_EMPTY),$(strip $(foreach unit,$(GATE_UNITS),$(MODELS_$(unit)))))
GATE_SHELL  := $(filter-out $(patsubst %,rtl/%.sv,$(GATE_UNITS)),$(shell cat $(RTL_F))) $(SIM_MODELS)
GATE_FILLED := $(filter-out $(patsubst %,rtl/%.sv,$(GATE_EMPTY)),$(GATE_SHELL))
GATE_TIME    = /usr/bin/time -f '%e s wall, %U s user, %S s system, %M KB peak' -o $(1)

$(GATE_RESET)/shell.v: $(patsubst %,$(GATE)/net/%.v,$(GATE_UNITS)) $(shell cat $(RTL_F))
	@mkdir -p $(@D)
	TMPDIR=/tmp $(YOSYS) -q -l $(@D)/empty.log -p "\
	  read_slang -DSYNTHESIS $(GATE_SHELL) $(addprefix --top ,$(GATE_EMPTY)); \
	  blackbox $(GATE_EMPTY); write_verilog -noattr -blackboxes $(@D)/empty.v"
	TMPDIR=/tmp $(YOSYS) -q -l $(@D)/shell.log -p "\
	  read_verilog -lib $(patsubst %,$(GATE)/net/%.v,$(GATE_UNITS)) $(@D)/empty.v; \
	  read_slang -DSYNTHESIS -Wno-undefined-param-override --relax-enum-conversions --best-effort-hierarchy $(GATE_FILLED) --top ew_top; \
	  hierarchy -top ew_top; \
	  $(if $(GATE_LEAVES),read_slang -DSYNTHESIS $(GATE_FILLED) $(addprefix --top ,$(GATE_LEAVES));) \
	  setattr -set keep 1 ew_top/w:* ew_top/w:*.* %d; proc; bwmuxmap; opt_clean; write_verilog -noattr $@"

gate-reset:
	@failed=; for group in $(GATE_GROUPS); do \
	  $(MAKE) --no-print-directory gate-reset-group GATE_UNITS="$${group//+/ }" || failed="$$failed $$group"; \
	done; \
	if [ -n "$$failed" ]; then echo "gate reset: no pass for$$failed"; exit 1; fi
	@echo "gate reset: every group passed"

gate-reset-group: $(GATE_RESET)/shell.v $(patsubst %,$(GATE)/net/%.v,$(GATE_UNITS)) dv/gate/tb_gate_reset.sv | gate-cells
	$(call GATE_TIME,$(GATE_RESET)/build.time) $(IVERILOG) -g2012 -o $(GATE_RESET)/reset.vvp -s tb_gate_reset \
	  $(CELL_MODELS) $(SIM_MODELS) $(patsubst %,$(GATE)/net/%.v,$(GATE_UNITS)) $(GATE_RESET)/empty.v \
	  $(GATE_RESET)/shell.v \
	  dv/gate/tb_gate_reset.sv > $(GATE_RESET)/build.txt 2>&1 || \
	  (tail -20 $(GATE_RESET)/build.txt; cat $(GATE_RESET)/build.time; exit 1)
	$(call GATE_TIME,$(GATE_RESET)/run.time) $(VVP) -n $(GATE_RESET)/reset.vvp > $(GATE_RESET)/reset.log 2>&1; \
	  rc=$$?; tail -40 $(GATE_RESET)/reset.log; \
	  echo "build: $$(tail -1 $(GATE_RESET)/build.time)"; echo "run: $$(tail -1 $(GATE_RESET)/run.time)"; \
	  [ $$rc -eq 0 ] && grep -q "^gate reset: pass" $(GATE_RESET)/reset.log

clean:
	rm -rf $(BUILD)
