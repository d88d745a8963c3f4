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

VERILATOR_SIM_FLAGS := --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 --threads 1 \
	-CFLAGS "-O1 -std=c++17" -Irtl
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

.PHONY: all lint test elab unit-tests py-tests model sim clean help
all: lint test elab

help:
	@echo "make lint | test | elab   (VARIANT=inline|lookaside SEED=n)"
	@echo "make unit-<name>           one unit testbench"

# UNIT TESTBENCHES
.SECONDEXPANSION:
$(BUILD)/unit/%/Vtb: dv/unit/%/files.f $(wildcard rtl/*.sv) $$(wildcard dv/unit/$$*/*) $$(wildcard model/*.h model/*.cpp)
	@mkdir -p $(@D)
	@if [ -f dv/unit/$*/main.cpp ]; then \
	  $(VERILATOR) --cc --exe --build $(VERILATOR_SIM_FLAGS) -f dv/unit/$*/files.f \
	    dv/unit/$*/main.cpp --top-module tb_$* -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1; \
	else \
	  $(VERILATOR) --binary $(VERILATOR_SIM_FLAGS) -f dv/unit/$*/files.f \
	    --top-module tb_$* -Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1; \
	fi || { tail -40 $(@D)/build.log; exit 1; }

unit-%: $(BUILD)/unit/%/Vtb
	@cd $(BUILD)/unit/$* && ./Vtb $(SIM_RUN_FLAGS)

.SECONDARY:

include model/model.mk
-include dv/top/top.mk
include dv/test.mk

clean:
	rm -rf $(BUILD)

# LINT AND ELABORATION
# Each shipped build is linted through its top; FILELIST lists its sources.
LINT_BUILDS ?= inline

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

.PHONY: elab
elab:
	@mkdir -p $(BUILD)/elab
	@for build in $(LINT_BUILDS); do \
	  echo "yosys elaboration: pra_$$build"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/pra_$$build.log -p "read_slang -f rtl/pra_$$build.f --top pra_$$build; \
	    hierarchy -check -top pra_$$build; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr; \
	    check -assert" || { tail -30 $(BUILD)/elab/pra_$$build.log; exit 1; }; \
	done

# MUTANTS
# Every row of dv/mutants/mutants.tsv is applied to a copy and run against
# its unit test.
.PHONY: mutants
mutants:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/mutants/run.sh
