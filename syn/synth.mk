# SYNTHESIS AND TIMING
# make synth UNIT=pra_extend [CONFIG=full|reduced] runs one unit, make synth
# runs SYNTH_UNITS one after another. CONFIG=reduced selects the wrapper
# syn/wrappers/<unit>_reduced.sv.
FLOW_HOME ?= /opt/orfs/flow
SYNTH_UNITS ?= pra_extend pra_asort pra_llr pra_chol pra_gram pra_whiten pra_engine pra_inline
SYNTH_CORES ?= 4
SYNTH_MOCK_RAMS ?= 1
SYNTH_MEMORY_MAX_BITS ?= 4096
SYNTH_DIR := $(abspath $(BUILD))/synth

# The mocking asserts inside Yosys memory_map on the two-entry metric table
# of pra_llr (u_table.cell_q, 2 x 2432 bits), so that unit is run without
# mocking and with the limit raised to the table. The table is flops anyway.
SYNTH_MOCK_RAMS_pra_llr := 0
SYNTH_MEMORY_MAX_BITS_pra_llr := 4864

synth_top = $(if $(filter reduced,$(2)),$(1)_reduced,$(1))
synth_nick = $(1)_$(2)

# Each run works on a snapshot of rtl/ and the wrappers taken when it starts,
# because the sources can change while the flow runs.
define synth_run
	@echo "synth: $(1) ($(2))"
	@rm -rf $(SYNTH_DIR)/src/$(3) $(foreach d,results logs reports objects,$(SYNTH_DIR)/$(d)/asap7/$(3))
	@mkdir -p $(SYNTH_DIR)/src/$(3)/syn
	@cp -rp rtl $(SYNTH_DIR)/src/$(3)/
	@cp -rp syn/wrappers $(SYNTH_DIR)/src/$(3)/syn/
	@cd $(SYNTH_DIR)/src/$(3) && ls -l --time-style=+%Y-%m-%dT%H:%M:%S rtl syn/wrappers > ../$(3).stamp
	@TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/orfs/config.mk) WORK_HOME=$(SYNTH_DIR) FLOW_HOME=$(FLOW_HOME) \
	  NUM_CORES=$(SYNTH_CORES) SYN_HOME=$(abspath syn) SYN_SNAPSHOT=$(SYNTH_DIR)/src/$(3) \
	  SYN_TOP=$(call synth_top,$(1),$(2)) SYN_NICKNAME=$(3) SYN_MOCK_RAMS=$(or $(SYNTH_MOCK_RAMS_$(1)),$(SYNTH_MOCK_RAMS)) \
	  SYN_MEMORY_MAX_BITS=$(or $(SYNTH_MEMORY_MAX_BITS_$(1)),$(SYNTH_MEMORY_MAX_BITS)) \
	  synth-report > $(SYNTH_DIR)/$(3).log 2>&1 || { tail -30 $(SYNTH_DIR)/$(3).log; exit 1; }
	@grep -h -A3 "Chip area" $(SYNTH_DIR)/reports/asap7/$(3)/base/synth_stat.txt | head -4
endef

.PHONY: synth synth-one synth-all
synth: $(if $(UNIT),synth-one,synth-all)

synth-one:
	$(call synth_run,$(UNIT),$(CONFIG),$(call synth_nick,$(UNIT),$(CONFIG)))

synth-all:
	@failed=""; \
	for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth-one UNIT=$$unit CONFIG=$(CONFIG) || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth failed:$$failed"; exit 1; fi
