# TEST TARGETS
# Each build keeps its results apart, so all test lists can run at once
RESULTS_DIR := $(BUILD)/results_$(VARIANT)$(if $(filter reduced,$(CONFIG)),_reduced)
export RESULTS_DIR

ifneq ($(filter-out full reduced,$(CONFIG)),)
$(error CONFIG must be full or reduced)
endif
ifeq ($(VARIANT)-$(CONFIG),lookaside-reduced)
$(error the reduced build is an inline build, so CONFIG=reduced needs VARIANT=inline)
endif

# The lookaside tests run through pra_sim, which hands them to its own build.
# The reduced list runs the top-level tests of the reduced build only,
# because the unit, Python and model tests are the same in both lists.
TOP_SIM := $(BUILD)/pra_sim
TOP_BUILD_ID := 0x00408440
ifeq ($(VARIANT),lookaside)
TOP_TEST_DIR := dv/lookaside/tests
TOP_SIMS := sim sim-lookaside
LOOKASIDE_RUNS := run-lookaside-memory-test
else ifeq ($(CONFIG),reduced)
TOP_TEST_DIR := dv/top/tests_reduced
TOP_SIMS := sim-reduced
TOP_SIM := $(BUILD)/pra_sim_reduced
TOP_BUILD_ID := 0x00408210
LOOKASIDE_RUNS :=
else
TOP_TEST_DIR := dv/top/tests
TOP_SIMS := sim
LOOKASIDE_RUNS :=
endif

# Inline runs check BUILD against the value of the register note
TOP_BUILD_CHECK := $(if $(filter inline,$(VARIANT)),--expect-build $(TOP_BUILD_ID))

TOP_TESTS := $(sort $(notdir $(wildcard $(TOP_TEST_DIR)/*.args)))
TOP_TESTS := $(TOP_TESTS:.args=)
PY_NAMES := $(patsubst dv/py/%.py,%,$(PY_TESTS))

# The top-level tests come first, so that make starts the harness build, the
# longest of all, before the unit testbenches.
RUN_TARGETS := $(addprefix run-top-,$(TOP_TESTS)) $(LOOKASIDE_RUNS)
ifneq ($(CONFIG),reduced)
RUN_TARGETS += $(addprefix run-unit-,$(UNIT_TESTS)) $(addprefix run-py-,$(PY_NAMES)) run-ber-quick
endif

.PHONY: test run-tests test-build test-build-all
test:
	@rm -rf $(RESULTS_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) -k run-tests
	@dv/summary.sh

run-tests: $(RUN_TARGETS)

# The testbench is a prerequisite, so that the test's time limit covers the
# run only. A coverage build on a loaded machine can take longer than the
# limit, which then stopped the build and failed the test.
run-unit-%: $(BUILD)/unit/%/Vtb
	@dv/run_one.sh unit-$* $(MAKE) --no-print-directory unit-$*

run-py-%: model-tools
	@dv/run_one.sh $* $(PYTHON) dv/py/$*.py --seed $(SEED) --build $(BUILD)

# The tests keep the fixed watchdog they were written with. A test that
# needs another one gives its own --watchdog, which comes later and wins.
TOP_WATCHDOG := 20000

run-top-%: $(TOP_SIMS)
	@dv/run_one.sh top-$* $(TOP_SIM) --variant $(VARIANT) --seed $(SEED) --watchdog $(TOP_WATCHDOG) \
	  $(TOP_BUILD_CHECK) $$(cat $(TOP_TEST_DIR)/$*.args)

run-lookaside-memory-test:
	@dv/run_one.sh lookaside-memory-test $(MAKE) --no-print-directory lookaside-memory-test

run-ber-quick: model-tools
	@dv/run_one.sh ber-quick $(MAKE) --no-print-directory ber-quick

# Everything that the test lists of both builds compile, for CI to build in
# one make before it runs the lists
test-build:
	@$(MAKE) --no-print-directory -j$(JOBS) test-build-all

test-build-all: sim sim-lookaside sim-reduced model-tools $(LA_OBJ)/axi_memory_test \
	$(foreach unit,$(UNIT_TESTS),$(BUILD)/unit/$(unit)/Vtb)
