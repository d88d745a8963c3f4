VARIANT ?= inline
SEED ?= 3
CONFIG ?= full
BUILD ?= build
PYTHON ?= python3
NPROC := $(shell nproc 2>/dev/null || echo 2)
JOBS ?= $(NPROC)

# Under a parallel make the nested C++ builds take their jobs from its job
# server, so a whole tree of builds keeps to one -j. Run alone, a build
# starts JOBS compiles of its own.
ifneq ($(filter -j%,$(MAKEFLAGS))$(findstring jobserver,$(MAKEFLAGS)),)
NESTED_MAKE_JOBS :=
NESTED_BUILD_JOBS :=
else
NESTED_MAKE_JOBS := -j$(JOBS)
NESTED_BUILD_JOBS := --build-jobs $(JOBS)
endif

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

# Unit tests: one folder each under dv/unit, with files.f and tb_<name>
UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))
PY_TESTS := $(sort $(wildcard dv/py/test_*.py))

VERILATOR_SIM_FLAGS := --timing --assert -Wno-fatal -Werror-USERFATAL -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 --threads 1 -CFLAGS -std=c++17 -Irtl
# Constructors run once, so they are compiled without optimization
UNIT_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# COVERAGE=1 moves every build to $(BUILD)/cov and adds the coverage flags
include dv/coverage/coverage.mk

# Every unit and mutant build compiles the same Verilator runtime, so
# ccache keeps it once for the whole tree. Without ccache the builds still run.
# Paths are hashed relative to the tree, so the mutant copies share entries.
OBJCACHE := $(shell command -v ccache 2>/dev/null)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR := $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

.PHONY: all lint test elab sim clean help
all: lint test elab

help:
	@echo "make lint | test | elab   (VARIANT=inline|lookaside SEED=n)"
	@echo "make unit-<name>           one unit testbench"

# UNIT TESTBENCHES
# A testbench whose file list holds rtl/pra_stage.sv links the stage library
# instead, built with the same flags.
include dv/stage_lib.mk
UNIT_STAGE_OBJ := $(BUILD)/unit_stage_lib
$(eval $(call stage_library,$(UNIT_STAGE_OBJ),$(VERILATOR_SIM_FLAGS),$(UNIT_OPT)))
unit_stage = $(if $(shell grep -sx 'rtl/pra_stage.sv' dv/unit/$(1)/files.f),\
	$(UNIT_STAGE_OBJ)/pra_stage.sv $(UNIT_STAGE_OBJ)/libpra_stage_lib.a)

# Headers that a unit bench takes from another unit's folder
UNIT_DEPS_pra_group := dv/unit/pra_chol/tb_util.h

.SECONDEXPANSION:
$(BUILD)/unit/%/Vtb: dv/unit/%/files.f $(wildcard rtl/*.sv dv/formal/sva/*.sv) $$(wildcard dv/unit/$$*/*) \
	$$(wildcard model/*.h model/*.cpp) dv/coverage/coverage_write.h dv/wide_bits.h $$(call unit_stage,$$*) \
	$$(UNIT_DEPS_$$*)
	@mkdir -p $(@D)
	@grep -vx 'rtl/pra_stage.sv' dv/unit/$*/files.f > $(@D)/files.f
	+@if [ -f dv/unit/$*/main.cpp ]; then \
	  $(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -f $(@D)/files.f $(abspath $(call unit_stage,$*)) \
	    dv/unit/$*/main.cpp --top-module tb_$* -Mdir $(@D) -o Vtb $(NESTED_BUILD_JOBS) \
	    $(addprefix -MAKEFLAGS ,$(UNIT_OPT)) > $(@D)/build.log 2>&1; \
	else \
	  $(VERILATOR) --binary $(VERILATOR_SIM_FLAGS) -f $(@D)/files.f $(abspath $(call unit_stage,$*)) \
	    --top-module tb_$* -Mdir $(@D) -o Vtb $(NESTED_BUILD_JOBS) \
	    $(addprefix -MAKEFLAGS ,$(UNIT_OPT)) > $(@D)/build.log 2>&1; \
	fi || { tail -40 $(@D)/build.log; exit 1; }

unit-%: $(BUILD)/unit/%/Vtb
	@cd $(BUILD)/unit/$* && ./Vtb $(SIM_RUN_FLAGS)

.SECONDARY:

include model/model.mk
-include dv/top/top.mk
-include dv/lookaside/lookaside.mk
include syn/synth.mk
include syn/pnr.mk
include dv/formal/formal.mk
include dv/gls/gls.mk
include dv/test.mk

clean:
	rm -rf $(BUILD)

# LINT AND ELABORATION
# Each shipped build is linted through its top, with rtl/pra_<build>.f as its
# file list unless LINT_FILES_<build> names others.
LINT_BUILDS ?= inline lookaside reduced

# The reduced build is the inline top at ReducedCfg, through its wrapper
LINT_FILES_reduced := -f rtl/pra_inline.f syn/wrappers/pra_inline_reduced.sv
LINT_TOP_reduced := pra_inline_reduced
lint_files = $(or $(LINT_FILES_$(1)),-f rtl/pra_$(1).f)
lint_top = $(or $(LINT_TOP_$(1)),pra_$(1))

# The runs are independent, and each is one single-threaded process.
LINT_RUNS := $(foreach build,$(LINT_BUILDS),lint-verilator-$(build) lint-slang-$(build)) \
	lint-size-check

.PHONY: lint lint-verilator lint-slang
lint:
	@$(MAKE) --no-print-directory --output-sync=target -j$(JOBS) $(LINT_RUNS)

lint-verilator: $(addprefix lint-verilator-,$(LINT_BUILDS))
lint-slang: $(addprefix lint-slang-,$(LINT_BUILDS))

lint-verilator-%:
	@echo "verilator -Wall: $(call lint_top,$*)"
	@$(VERILATOR) --lint-only -Wall --timing syn/lint/verilator.vlt $(call lint_files,$*) \
	  --top-module $(call lint_top,$*)

lint-slang-%:
	@echo "slang: $(call lint_top,$*)"
	@$(SLANG) -q $(call lint_files,$*) --top $(call lint_top,$*) -Werror

# pra_engine refuses a Cfg whose sorter sizes differ from the package. The
# wrapper elaborates one engine off each size, and the check passes only when
# slang stops with exactly those two errors.
SIZE_CHECK_TOP := pra_engine_size_check
SIZE_CHECK_ERROR := error: $$error encountered: pra_engine: Cfg sorter size

.PHONY: lint-size-check
lint-size-check:
	@echo "slang: $(SIZE_CHECK_TOP) must fail"
	@mkdir -p $(BUILD)
	@log=$(BUILD)/$(SIZE_CHECK_TOP).log; \
	if $(SLANG) -q -Wnone -f rtl/pra_inline.f dv/lint/$(SIZE_CHECK_TOP).sv --top $(SIZE_CHECK_TOP) \
	    >$$log 2>&1; then \
	  echo "slang accepted sorter sizes off the package"; exit 1; \
	fi; \
	if [ "$$(grep -c 'error:' $$log)" != 2 ] || [ "$$(grep -cF '$(SIZE_CHECK_ERROR)' $$log)" != 2 ]; then \
	  grep 'error:' $$log | head -10; exit 1; \
	fi

# Each run reads its top at the configuration of its build with the
# hierarchy kept, empties the units listed in ELAB_EMPTY_<top>, flattens the
# rest and asserts that Yosys finds no latch, combinational loop, undriven or
# multiply driven net (syn/elab.tcl). The engines and the four stages of an
# engine are identical instances, so each is checked once per Cfg, by a run
# of its own at its default parameters, which are the ones its parent passes.
# The reduced build passes ReducedCfg down, so its engine and stage have runs
# of their own with that Cfg set (ELAB_PARAMS_<run>).
#
# The loop check cannot see through an emptied unit. The unit's own run
# asserts that no output other than those in ELAB_PATHS is reached from an
# input without a register, and the parent's run asserts that those outputs
# reach no input of an emptied unit, and no output of the parent when it is
# emptied in turn, without a register. The engine and its
# stages are checked with the inline build only, because the two builds
# differ in Cfg.variant, which only pra_csr reads.
ELAB_RUNS_inline := pra_inline pra_inline_reduced pra_engine pra_engine_reduced pra_stage pra_stage_reduced
ELAB_RUNS_lookaside := pra_lookaside
ELAB_RUNS := $(ELAB_RUNS_$(VARIANT))
ELAB_EMPTY_pra_inline := pra_engine
ELAB_EMPTY_pra_inline_reduced := pra_engine
ELAB_EMPTY_pra_lookaside := pra_engine
ELAB_EMPTY_pra_engine := pra_stage
# The retry and fallback pulses of a stage feed the engine's counters
ELAB_PATHS := pra_stage:retry_o,fallback_o
# Runs that keep slang's memories, because their arrays are mostly the
# sorter banks, which are synchronous
ELAB_MEMORIES := pra_stage
ELAB_EMPTIED := $(sort $(foreach run,$(ELAB_RUNS_inline) $(ELAB_RUNS_lookaside),$(ELAB_EMPTY_$(run))))

# Runs of a top at another Cfg than its default
ELAB_TOP_pra_engine_reduced := pra_engine
ELAB_TOP_pra_stage_reduced := pra_stage
ELAB_PARAMS_pra_engine_reduced := -G Cfg=pra_pkg::ReducedCfg
ELAB_PARAMS_pra_stage_reduced := -G Cfg=pra_pkg::ReducedCfg
elab_top = $(or $(ELAB_TOP_$(1)),$(1))
ifneq ($(filter-out $(ELAB_RUNS_inline),$(ELAB_EMPTIED)),)
$(error emptied units without a run of their own: $(filter-out $(ELAB_RUNS_inline),$(ELAB_EMPTIED)))
endif

# The reduced build is the inline top at ReducedCfg, read through its wrapper
ELAB_FILES_pra_inline_reduced := syn/wrappers/pra_inline_reduced.sv

# Each build keeps its results apart, so both can run at once
ELAB_DIR := $(BUILD)/elab_$(VARIANT)

# A run of a whole top takes 7 to 9 GB, so the tops of a build run one after
# another, beside the smaller runs
ELAB_TOPS := pra_inline pra_inline_reduced pra_lookaside

.PHONY: elab elab-tops
elab:
	@rm -f $(ELAB_DIR)/*.status
	@$(MAKE) --no-print-directory -j$(JOBS) -k elab-tops \
	  $(addprefix elab-,$(filter-out $(ELAB_TOPS),$(ELAB_RUNS))); \
	  failed=$$(grep -L PASS $(ELAB_DIR)/*.status 2>/dev/null | wc -l); \
	  ran=$$(ls $(ELAB_DIR)/*.status 2>/dev/null | wc -l); \
	  echo "elaboration: $$ran runs, $$failed failed"; \
	  [ $$ran = $(words $(ELAB_RUNS)) ] && [ $$failed = 0 ]

elab-tops:
	@for run in $(filter $(ELAB_TOPS),$(ELAB_RUNS)); do $(MAKE) --no-print-directory elab-$$run; done

elab-%:
	@mkdir -p $(ELAB_DIR)
	@start=$$(date +%s); \
	if TMPDIR=/tmp ELAB_TOP=$(call elab_top,$*) ELAB_FILELIST=rtl/pra_$(VARIANT).f \
	    ELAB_FILES="$(ELAB_FILES_$*)" ELAB_PARAMS="$(ELAB_PARAMS_$*)" \
	    ELAB_EMPTY="$(ELAB_EMPTY_$(call elab_top,$*))" \
	    ELAB_BOUNDARY=$(if $(filter $(call elab_top,$*),$(ELAB_EMPTIED)),1,0) ELAB_PATHS="$(ELAB_PATHS)" \
	    ELAB_MEMORIES=$(if $(filter $(call elab_top,$*),$(ELAB_MEMORIES)),1,0) \
	    $(YOSYS) -q -l $(ELAB_DIR)/$*.log -c syn/elab.tcl >/dev/null 2>&1; then \
	  echo PASS >$(ELAB_DIR)/$*.status; echo "elab $*: PASS ($$(( $$(date +%s) - start )) s)"; \
	else \
	  echo FAIL >$(ELAB_DIR)/$*.status; echo "elab $*: FAIL"; \
	  grep -iE "warning|error" $(ELAB_DIR)/$*.log | head -20; \
	fi

# MUTANTS
# Every row of dv/mutants/mutants.tsv is applied to a copy and run against
# its unit test.
.PHONY: mutants
mutants:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/mutants/run.sh
