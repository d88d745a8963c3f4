VARIANT ?= inline
SEED ?= 3
CONFIG ?= full
BUILD ?= build
PYTHON ?= python3
NPROC := $(shell nproc 2>/dev/null || echo 2)
JOBS ?= $(NPROC)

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

.PHONY: all lint test elab unit-tests py-tests model sim clean help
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

.SECONDEXPANSION:
$(BUILD)/unit/%/Vtb: dv/unit/%/files.f $(wildcard rtl/*.sv) $$(wildcard dv/unit/$$*/*) \
	$$(wildcard model/*.h model/*.cpp) $$(call unit_stage,$$*)
	@mkdir -p $(@D)
	@grep -vx 'rtl/pra_stage.sv' dv/unit/$*/files.f > $(@D)/files.f
	@if [ -f dv/unit/$*/main.cpp ]; then \
	  $(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -f $(@D)/files.f $(abspath $(call unit_stage,$*)) \
	    dv/unit/$*/main.cpp --top-module tb_$* -Mdir $(@D) -o Vtb --build-jobs $(JOBS) \
	    $(addprefix -MAKEFLAGS ,$(UNIT_OPT)) > $(@D)/build.log 2>&1; \
	else \
	  $(VERILATOR) --binary $(VERILATOR_SIM_FLAGS) -f $(@D)/files.f $(abspath $(call unit_stage,$*)) \
	    --top-module tb_$* -Mdir $(@D) -o Vtb --build-jobs $(JOBS) \
	    $(addprefix -MAKEFLAGS ,$(UNIT_OPT)) > $(@D)/build.log 2>&1; \
	fi || { tail -40 $(@D)/build.log; exit 1; }

unit-%: $(BUILD)/unit/%/Vtb
	@cd $(BUILD)/unit/$* && ./Vtb $(SIM_RUN_FLAGS)

.SECONDARY:

include model/model.mk
-include dv/top/top.mk
-include dv/lookaside/lookaside.mk
include syn/synth.mk
include dv/formal/formal.mk
include dv/test.mk

clean:
	rm -rf $(BUILD)

# LINT AND ELABORATION
# Each shipped build is linted through its top; FILELIST lists its sources.
LINT_BUILDS ?= inline lookaside

.PHONY: lint lint-verilator lint-slang
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(LINT_BUILDS); do \
	  echo "verilator -Wall: pra_$$build"; \
	  $(VERILATOR) --lint-only -Wall --timing syn/lint/verilator.vlt -f rtl/pra_$$build.f \
	    --top-module pra_$$build || exit 1; \
	done

lint-slang:
	@for build in $(LINT_BUILDS); do \
	  echo "slang: pra_$$build"; \
	  $(SLANG) -q -f rtl/pra_$$build.f --top pra_$$build -Werror || exit 1; \
	done

# The whole design is elaborated through a one-engine wrapper of the top, and
# every unit below the engines' generate loop is also elaborated on its own
# at the full configuration. The units shared by both builds are elaborated
# with the inline build only. A flat run of the four-engine top takes over
# half an hour, and the engines are identical instances.
ELAB_UNITS_inline := pra_csr pra_ingress pra_gram pra_chol pra_whiten pra_rob pra_egress pra_precode
ELAB_UNITS_lookaside := pra_dma
ELAB_UNITS := $(ELAB_UNITS_$(VARIANT)) \
	pra_$(VARIANT)_one_engine
ELAB_FILES := -f rtl/pra_$(VARIANT).f syn/wrappers/pra_$(VARIANT)_one_engine.sv

# Each build keeps its results apart, so both can run at once
ELAB_DIR := $(BUILD)/elab_$(VARIANT)

.PHONY: elab
elab:
	@rm -f $(ELAB_DIR)/*.status
	@$(MAKE) --no-print-directory -j$(JOBS) -k $(addprefix elab-,$(ELAB_UNITS)); \
	  failed=$$(grep -L PASS $(ELAB_DIR)/*.status 2>/dev/null | wc -l); \
	  ran=$$(ls $(ELAB_DIR)/*.status 2>/dev/null | wc -l); \
	  echo "elaboration: $$ran units, $$failed failed"; \
	  [ $$ran = $(words $(ELAB_UNITS)) ] && [ $$failed = 0 ]

elab-%:
	@mkdir -p $(ELAB_DIR)
	@if TMPDIR=/tmp $(YOSYS) -q -l $(ELAB_DIR)/$*.log -p "read_slang -DSYNTHESIS \
	    $(ELAB_FILES) --top $*; \
	    hierarchy -check -top $*; proc; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	    check -assert" >/dev/null 2>&1; then \
	  echo PASS >$(ELAB_DIR)/$*.status; echo "elab $*: PASS"; \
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
