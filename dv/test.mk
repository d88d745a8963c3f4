# TEST TARGETS
RESULTS_DIR := $(BUILD)/results
export RESULTS_DIR

TOP_TESTS := $(sort $(notdir $(wildcard dv/top/tests/*.args)))
TOP_TESTS := $(TOP_TESTS:.args=)
PY_NAMES := $(patsubst dv/py/%.py,%,$(PY_TESTS))

RUN_TARGETS := run-ber-quick $(addprefix run-unit-,$(UNIT_TESTS)) \
	$(addprefix run-py-,$(PY_NAMES)) \
	$(addprefix run-top-,$(TOP_TESTS))

.PHONY: test run-tests
test:
	@rm -rf $(RESULTS_DIR)
	@$(MAKE) --no-print-directory -j$(JOBS) -k run-tests
	@dv/summary.sh

run-tests: $(RUN_TARGETS)

run-unit-%:
	@dv/run_one.sh unit-$* $(MAKE) --no-print-directory unit-$*

run-py-%: model-tools
	@dv/run_one.sh $* $(PYTHON) dv/py/$*.py --seed $(SEED) --build $(BUILD)

run-top-%: sim
	@dv/run_one.sh top-$* $(BUILD)/pra_sim --variant $(VARIANT) --seed $(SEED) \
	  $$(cat dv/top/tests/$*.args)

run-ber-quick: model-tools
	@dv/run_one.sh ber-quick $(MAKE) --no-print-directory ber-quick
