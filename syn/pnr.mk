# PLACE AND ROUTE
# make pnr UNIT=pra_asort [CONFIG=full|reduced] takes one unit from the RTL
# to a routed layout, and make pnr runs PNR_UNITS one after another. The flow
# configuration and constraints are those of make synth.
PNR_UNITS ?= pra_egress pra_asort pra_gram_lane pra_psk pra_precode_lane pra_csr pra_ctx_store \
	pra_whiten_lane pra_chol_scalars pra_ingress pra_precode_form_lane pra_rob pra_dma \
	pra_chol_subst_lane pra_llr_scale pra_chol_rows_lane pra_chol_pivot pra_llr_table \
	pra_whiten_mac pra_precode_apply
PNR_CORES ?= 4
PNR_DIR := $(abspath $(BUILD))/pnr

# A block whose module defaults differ from its instance in the full build is
# laid out through a wrapper in syn/wrappers with the instance's parameters
PNR_TOP_pra_csr := pra_csr_inline

# Flow settings of one unit (PNR_SETTINGS_<unit>) or of one run (PNR_SETTINGS)
# go to the flow's command line and take precedence over config.mk.

pnr_top = $(if $(filter reduced,$(2)),$(1)_reduced,$(or $(PNR_TOP_$(1)),$(1)))

pnr_blackboxes = $(strip $(or $(SYNTH_BLACKBOXES_$(call synth_top,$(1),$(2))),$(SYNTH_BLACKBOXES_$(1))))

# The layout is always of a flat netlist. The kept hierarchy of some
# synthesis runs only serves their area report.
pnr_flow = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/orfs/config.mk) WORK_HOME=$(PNR_DIR) FLOW_HOME=$(FLOW_HOME) \
	  NUM_CORES=$(PNR_CORES) SYN_HOME=$(abspath syn) SYN_SNAPSHOT=$(PNR_DIR)/src/$(3) \
	  SYN_TOP=$(call pnr_top,$(1),$(2)) SYN_NICKNAME=$(3) \
	  SYN_FILELIST=$(or $(SYNTH_FILELIST_$(1)),pra_inline.f) SYN_BLACKBOXES= SYN_HIERARCHICAL=0 \
	  $(PNR_SETTINGS_$(1)) $(PNR_SETTINGS)

pnr_results = $(PNR_DIR)/results/asap7/$(1)/base
pnr_reports = $(PNR_DIR)/reports/asap7/$(1)/base
pnr_logs = $(PNR_DIR)/logs/asap7/$(1)/base

# Synthesis and layout are two targets, so that a layout can be repeated
# on the same netlist after a change of the place and route settings. The
# flow tracks no settings, so the layout steps are cleaned first.
define pnr_synth
	@echo "pnr: $(1) ($(2))"
	@rm -rf $(PNR_DIR)/src/$(3) $(foreach d,results logs reports objects,$(PNR_DIR)/$(d)/asap7/$(3))
	@mkdir -p $(PNR_DIR)/src/$(3)/syn
	@cp -rp rtl $(PNR_DIR)/src/$(3)/
	@cp -rp syn/wrappers syn/asap7 $(PNR_DIR)/src/$(3)/syn/
	@cd $(PNR_DIR)/src/$(3) && ls -l --time-style=+%Y-%m-%dT%H:%M:%S rtl syn/wrappers syn/asap7 > ../$(3).stamp
	@$(call pnr_flow,$(1),$(2),$(3)) $(call pnr_results,$(3))/1_2_yosys.v \
	  > $(PNR_DIR)/$(3).log 2>&1 || { tail -30 $(PNR_DIR)/$(3).log; exit 1; }
endef

# The flow is stopped at its final report, because the GDS merge adds
# nothing to the checks below.
define pnr_layout
	@$(call pnr_flow,$(1),$(2),$(3)) clean_floorplan clean_place clean_cts clean_route clean_finish \
	  >> $(PNR_DIR)/$(3).log 2>&1
	@start=$$(date +%s); \
	$(call pnr_flow,$(1),$(2),$(3)) $(call pnr_logs,$(3))/6_report.log \
	  >> $(PNR_DIR)/$(3).log 2>&1 || { tail -30 $(PNR_DIR)/$(3).log; exit 1; }; \
	echo "pnr: layout took $$(( $$(date +%s) - start )) s" | tee -a $(PNR_DIR)/$(3).log
	@$(call pnr_flow,$(1),$(2),$(3)) elapsed >> $(PNR_DIR)/$(3).log 2>&1 || true
	@$(call pnr_check,$(1),$(2),$(3))
endef

# OpenROAD reads the routed design with its extracted parasitics at both
# corners and fails when a check is unmet or cannot be read.
pnr_check = SYN_WC_LIBS="$(call pnr_libs,$(1),$(2),$(3),WC_LIB_FILES)" \
	  SYN_BC_LIBS="$(call pnr_libs,$(1),$(2),$(3),BC_LIB_FILES)" \
	  PNR_RESULTS=$(call pnr_results,$(3)) PNR_LOGS=$(call pnr_logs,$(3)) \
	  openroad -no_splash -exit $(abspath syn/orfs/pnr_check.tcl) \
	  > $(call pnr_reports,$(3))/pnr_check.rpt 2>&1; status=$$?; \
	  grep -h "^PNR" $(call pnr_reports,$(3))/pnr_check.rpt; \
	  grep -q "^PNR PASS" $(call pnr_reports,$(3))/pnr_check.rpt && [ $$status -eq 0 ]
pnr_libs = $$($(call pnr_flow,$(1),$(2),$(3)) print-$(4) | sed -n 's/^$(4): //p')

.PHONY: pnr pnr-one pnr-all pnr-synth pnr-layout pnr-resume pnr-check
pnr: $(if $(UNIT),pnr-one,pnr-all)

pnr-one: pnr-synth
	$(call pnr_layout,$(UNIT),$(CONFIG),$(call synth_nick,$(UNIT),$(CONFIG)))

pnr-synth:
	@if [ -n "$(call pnr_blackboxes,$(UNIT),$(CONFIG))" ]; then \
	  echo "pnr: $(UNIT) ($(CONFIG)) has black boxes ($(call pnr_blackboxes,$(UNIT),$(CONFIG))) and cannot be placed"; \
	  exit 1; \
	fi
	$(call pnr_synth,$(UNIT),$(CONFIG),$(call synth_nick,$(UNIT),$(CONFIG)))

# make pnr-layout UNIT=... repeats the layout of a finished synthesis
pnr-layout:
	$(call pnr_layout,$(UNIT),$(CONFIG),$(call synth_nick,$(UNIT),$(CONFIG)))

# make pnr-resume UNIT=... continues a stopped layout from its last
# finished step, with the settings of the run that made those steps
pnr-resume:
	@start=$$(date +%s); \
	$(call pnr_flow,$(UNIT),$(CONFIG),$(call synth_nick,$(UNIT),$(CONFIG))) \
	  $(call pnr_logs,$(call synth_nick,$(UNIT),$(CONFIG)))/6_report.log \
	  >> $(PNR_DIR)/$(call synth_nick,$(UNIT),$(CONFIG)).log 2>&1 || \
	  { tail -30 $(PNR_DIR)/$(call synth_nick,$(UNIT),$(CONFIG)).log; exit 1; }; \
	echo "pnr: resumed layout took $$(( $$(date +%s) - start )) s" | \
	  tee -a $(PNR_DIR)/$(call synth_nick,$(UNIT),$(CONFIG)).log
	@$(call pnr_check,$(UNIT),$(CONFIG),$(call synth_nick,$(UNIT),$(CONFIG)))

# make pnr-check UNIT=... repeats the checks of a finished run
pnr-check:
	@$(call pnr_check,$(UNIT),$(CONFIG),$(call synth_nick,$(UNIT),$(CONFIG)))

pnr-all:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-one UNIT=$$unit CONFIG=$(CONFIG) || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi
