# SYNTHESIS AND TIMING
# make synth UNIT=pra_extend [CONFIG=full|reduced] runs one unit, make synth
# runs SYNTH_UNITS one after another. CONFIG=reduced selects the wrapper
# syn/wrappers/<unit>_reduced.sv. A unit is timed against the models or
# netlists of its black boxes, so the list runs every block before its
# parents.
FLOW_HOME ?= /opt/orfs/flow
SYNTH_UNITS ?= pra_gram_lane pra_gram pra_chol_pivot pra_chol_column pra_chol_matrix \
	pra_chol_subst_lane pra_chol_subst pra_chol_rows_lane pra_chol_rows pra_chol_scalars pra_chol \
	pra_whiten_lane pra_whiten_mac pra_ctx_store pra_whiten pra_extend pra_asort \
	pra_llr_table pra_llr_scale pra_llr pra_engine pra_precode_lane pra_precode_apply \
	pra_precode_form_lane pra_precode_form pra_precode pra_ingress pra_rob pra_egress pra_dma \
	pra_inline pra_lookaside
SYNTH_TOPS := pra_inline pra_lookaside
SYNTH_CORES ?= 4
SYNTH_DIR := $(abspath $(BUILD))/synth

# Units whose identical instances are mapped once. Each listed module is
# synthesized by its own run and left as a black box here, and the unit's
# totals add the listed runs once per instance.
SYNTH_BLACKBOXES_pra_engine := pra_extend pra_asort pra_llr

# The reduced top did not get through the Yosys coarse passes with the Gram,
# whitening and precoder units flat, so both tops leave every large unit to
# its own run and are timed against the units' models. The reduced top takes
# the same list, because a reduced run falls back to the unit's list.
SYNTH_BLACKBOXES_pra_inline := pra_engine pra_chol pra_gram pra_whiten pra_precode
SYNTH_BLACKBOXES_pra_lookaside := pra_engine pra_chol pra_gram pra_whiten

# pra_chol and pra_llr did not finish within an hour as one flat run, so
# their large blocks are synthesized one by one (make synth UNIT=<block>)
SYNTH_BLACKBOXES_pra_chol := pra_chol_pivot pra_chol_column pra_chol_matrix pra_chol_subst \
	pra_chol_rows pra_chol_scalars
SYNTH_BLACKBOXES_pra_llr := pra_llr_table pra_llr_scale

# The product lanes of the rank-one update, the substitution and the Gram
# unit have runs of their own, counted once per lane, so that each ABC run
# stays small
SYNTH_BLACKBOXES_pra_chol_rows := pra_chol_rows_lane
SYNTH_BLACKBOXES_pra_chol_subst := pra_chol_subst_lane
SYNTH_BLACKBOXES_pra_gram := pra_gram_lane

# pra_precode ran out of memory as one flat run, so its former and its
# 64-lane apply are synthesized by runs of their own, and so is one lane of
# the apply
SYNTH_BLACKBOXES_pra_precode := pra_precode_form pra_precode_apply
SYNTH_BLACKBOXES_pra_precode_apply := pra_precode_lane

# The weight former was stopped in ABC as one flat run, so one of its 32
# product lanes is synthesized alone and counted once per lane
SYNTH_BLACKBOXES_pra_precode_form := pra_precode_form_lane

# The context store and the multiplier array have runs of their own
SYNTH_BLACKBOXES_pra_whiten := pra_ctx_store pra_whiten_mac

# pra_whiten_mac did not get through ABC as one flat run, so one of its 32
# MAC lanes is synthesized alone and counted once per lane
SYNTH_BLACKBOXES_pra_whiten_mac := pra_whiten_lane

# Units reported by submodule keep their hierarchy in the netlist
SYNTH_HIERARCHICAL_pra_extend := 1
SYNTH_HIERARCHICAL_pra_asort := 1

# Units of the lookaside build are read through its own file list.
SYNTH_FILELIST_pra_dma := pra_lookaside.f
SYNTH_FILELIST_pra_lookaside := pra_lookaside.f

synth_top = $(if $(filter reduced,$(2)),$(1)_reduced,$(1))
synth_nick = $(1)_$(2)
synth_boxes = $(or $(SYNTH_BLACKBOXES_$(call synth_top,$(1),$(2))),$(SYNTH_BLACKBOXES_$(1)))
synth_base = $(SYNTH_DIR)/results/asap7/$(1)/base

synth_flow = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/orfs/config.mk) WORK_HOME=$(SYNTH_DIR) FLOW_HOME=$(FLOW_HOME) \
	  NUM_CORES=$(SYNTH_CORES) SYN_HOME=$(abspath syn) SYN_SNAPSHOT=$(SYNTH_DIR)/src/$(3) \
	  SYN_TOP=$(call synth_top,$(1),$(2)) SYN_NICKNAME=$(3) \
	  SYN_FILELIST=$(or $(SYNTH_FILELIST_$(1)),pra_inline.f) \
	  SYN_BLACKBOXES="$(call synth_boxes,$(1),$(2))" SYN_HIERARCHICAL=$(or $(SYNTH_HIERARCHICAL_$(1)),0)

# Each run works on a snapshot of rtl/ and the wrappers taken when it starts,
# because the sources can change while the flow runs.
define synth_run
	@echo "synth: $(1) ($(2))"
	@rm -rf $(SYNTH_DIR)/src/$(3) $(foreach d,results logs reports objects,$(SYNTH_DIR)/$(d)/asap7/$(3))
	@mkdir -p $(SYNTH_DIR)/src/$(3)/syn
	@cp -rp rtl $(SYNTH_DIR)/src/$(3)/
	@cp -rp syn/wrappers syn/asap7 $(SYNTH_DIR)/src/$(3)/syn/
	@cd $(SYNTH_DIR)/src/$(3) && ls -l --time-style=+%Y-%m-%dT%H:%M:%S rtl syn/wrappers syn/asap7 > ../$(3).stamp
	@$(call synth_flow,$(1),$(2),$(3)) $(SYNTH_DIR)/results/asap7/$(3)/base/1_2_yosys.v \
	  > $(SYNTH_DIR)/$(3).log 2>&1 || { tail -30 $(SYNTH_DIR)/$(3).log; exit 1; }
	@grep -h -A3 "Chip area" $(SYNTH_DIR)/reports/asap7/$(3)/base/synth_stat.txt | head -4
	@$(call synth_sta,$(1),$(2),$(3))
endef

# OpenSTA times the netlist at both corners with the models or netlists of
# its black boxes in place, and writes the unit's own models unless it is a
# top. It is used instead of OpenROAD, which refuses a netlist with a module
# that has no LEF. SYNTH_PARTIAL=1 leaves a black box without a model open
# instead of stopping, and the summary then names it.
SYNTH_PARTIAL ?=

# Writing a model takes one timing search per input bit. That of pra_llr
# did not finish in 20 minutes, and the factorization and precoder blocks
# below have up to 13,201 input bits, so their parents link the netlists of
# their runs instead and they write no model.
SYNTH_LINKED ?= pra_llr pra_chol_pivot pra_chol_column pra_chol_matrix pra_chol_subst \
	pra_chol_rows pra_precode pra_precode_form pra_precode_apply

# SYNTH_MODEL_ONLY=1 writes the models of a timed unit without its reports,
# into synth_model.rpt. OpenSTA reads its script while it runs, so each run
# takes a copy.
SYNTH_MODEL_ONLY ?=
synth_libs = $$($(call synth_flow,$(1),$(2),$(3)) print-$(4) | sed -n 's/^$(4): //p')
synth_report = $(SYNTH_DIR)/reports/asap7/$(3)/base/$(if $(SYNTH_MODEL_ONLY),synth_model,synth_timing).rpt
synth_sta = rm -f $(call synth_base,$(3))/model_*.lib; \
	cp syn/orfs/timing.tcl $(call synth_base,$(3))/timing.tcl; \
	SYN_WC_LIBS="$(call synth_libs,$(1),$(2),$(3),WC_LIB_FILES)" \
	  SYN_BC_LIBS="$(call synth_libs,$(1),$(2),$(3),BC_LIB_FILES)" \
	  SYN_NETLIST=$(call synth_base,$(3))/1_2_yosys.v SYN_CONFIG=$(or $(2),full) \
	  SYN_RESULTS=$(SYNTH_DIR)/results/asap7 SYN_WRAPPERS=$(abspath syn/wrappers) SYN_LINKED="$(SYNTH_LINKED)" \
	  SYN_MODEL_DIR=$(call synth_base,$(3)) SYN_PARTIAL=$(SYNTH_PARTIAL) SYN_MODEL_ONLY=$(SYNTH_MODEL_ONLY) \
	  SYN_MODEL_CELL=$(if $(filter $(1),$(SYNTH_TOPS) $(SYNTH_LINKED)),,$(1)) \
	  SYN_TOP=$(call synth_top,$(1),$(2)) SYN_SDC=$(abspath syn/orfs/constraints.sdc) \
	  /usr/bin/time -f "TIMING usage %e s %M kB" \
	  sta -no_splash -threads $(SYNTH_CORES) -exit $(call synth_base,$(3))/timing.tcl > $(synth_report) 2>&1; \
	sed -n '/^TIMING summary/,/^whole/p;/^TIMING usage/p' $(synth_report); \
	grep -q "^TIMING done" $(synth_report) || { grep -m5 -i "error" $(synth_report); \
	  echo "synth: timing of $(3) did not finish"; exit 1; }

# make synth-timing UNIT=... repeats the timing of a finished run
synth-timing:
	@$(call synth_sta,$(UNIT),$(CONFIG),$(call synth_nick,$(UNIT),$(CONFIG)))

.PHONY: synth synth-one synth-all synth-timing
synth: $(if $(UNIT),synth-one,synth-all)

synth-one:
	$(call synth_run,$(UNIT),$(CONFIG),$(call synth_nick,$(UNIT),$(CONFIG)))

synth-all:
	@failed=""; \
	for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth-one UNIT=$$unit CONFIG=$(CONFIG) || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "synth failed:$$failed"; exit 1; fi
