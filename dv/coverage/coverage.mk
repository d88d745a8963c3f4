# COVERAGE BUILDS
# With COVERAGE=1 every build and result moves to $(BUILD)/cov, so the normal
# builds are never touched, and Verilator adds line, branch and user
# coverage. The cover point binds are read only in these builds, and the
# report applies dv/coverage/exclusions.txt.
ifeq ($(COVERAGE),1)
override BUILD := $(BUILD)/cov
COVERAGE_VFLAGS := --coverage-line --coverage-user
VERILATOR_SIM_FLAGS += $(COVERAGE_VFLAGS)
COVERAGE_BIND_pra_inline := dv/coverage/pra_cover_inline.sv
COVERAGE_BIND_pra_lookaside := dv/coverage/pra_cover_lookaside.sv
endif

COVERAGE_SEED ?= 3
COVERAGE_TARGET ?= 90
COV_TESTS_inline := $(sort $(basename $(notdir $(wildcard dv/top/tests/*.args))))
COV_TESTS_lookaside := $(sort $(basename $(notdir $(wildcard dv/lookaside/tests/*.args))))
COV_UNITS := $(sort $(notdir $(wildcard dv/unit/*)))

.PHONY: coverage coverage-runs
coverage:
	@rm -rf $(BUILD)/cov/results $(BUILD)/cov/data
	@mkdir -p $(BUILD)/cov/data
	@rm -f $(BUILD)/cov/unit/*/coverage.dat
	@$(MAKE) --no-print-directory -k -j$(JOBS) COVERAGE=1 SEED=$(COVERAGE_SEED) \
	  RESULTS_DIR=$(abspath $(BUILD))/cov/results coverage-runs; \
	  RESULTS_DIR=$(BUILD)/cov/results dv/summary.sh || exit 1
	@for unit in $(COV_UNITS); do \
	  if [ -f $(BUILD)/cov/unit/$$unit/coverage.dat ]; then \
	    cp $(BUILD)/cov/unit/$$unit/coverage.dat $(BUILD)/cov/data/unit-$$unit.dat; \
	  fi; \
	done
	@dv/coverage/report.py --data $(BUILD)/cov/data --out $(BUILD)/cov --target $(COVERAGE_TARGET) \
	  --expect $(addprefix unit-,$(COV_UNITS)) $(addprefix top-,$(COV_TESTS_inline)) \
	  $(addprefix top-lookaside-,$(COV_TESTS_lookaside))

# Same tests as make test, on the coverage builds. The Python checks and the
# model sweep exercise no RTL of their own and are left out. Both builds have
# a register_map test, so the lookaside runs carry the build in their name to
# keep their results and data apart.
coverage-runs: $(addprefix run-unit-,$(COV_UNITS)) \
	$(addprefix cov-inline-,$(COV_TESTS_inline)) $(addprefix cov-lookaside-,$(COV_TESTS_lookaside))

cov-inline-%: sim
	@dv/run_one.sh top-$* $(BUILD)/pra_sim --variant inline --seed $(SEED) $$(cat dv/top/tests/$*.args) \
	  +verilator+coverage+file+$(BUILD)/data/top-$*.dat

cov-lookaside-%: sim sim-lookaside
	@dv/run_one.sh top-lookaside-$* $(BUILD)/pra_sim --variant lookaside --seed $(SEED) \
	  $$(cat dv/lookaside/tests/$*.args) +verilator+coverage+file+$(BUILD)/data/top-lookaside-$*.dat
