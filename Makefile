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
$(BUILD)/unit/%/Vtb: dv/unit/%/files.f $(wildcard rtl/*.sv) $(wildcard dv/unit/%/*)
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

include dv/test.mk

clean:
	rm -rf $(BUILD)
