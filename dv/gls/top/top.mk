# NETLISTS IN THE TOP-LEVEL HARNESS
# make gls-top UNIT=<unit> [NETLIST=<file>] [GLS_TOP_TEST=<test>] builds the
# harness of the unit's build with every instance of the unit taken from its
# netlist and runs one top-level test. Every module that the netlist defines
# replaces the RTL file of the same name and is kept from being inlined. A
# unit synthesized through a wrapper gets a shim of its own name in
# dv/gls/top that places the wrapper netlist. GLS_TOP_NAME names the build
# folder, for a run of a planted copy.
GLS_TOP_SEED ?= 3

# pra_dma and the lookaside top run in the lookaside harness, every other
# unit in the inline one
gls_top_lookaside = $(filter pra_dma pra_lookaside,$(UNIT))
GLS_TOP_HARNESS = $(if $(gls_top_lookaside),pra_lookaside,pra_inline)
GLS_TOP_VARIANT = $(if $(gls_top_lookaside),lookaside,inline)
GLS_TOP_FILELIST = rtl/$(GLS_TOP_HARNESS).f
GLS_TOP_VLT = $(if $(gls_top_lookaside),dv/lookaside/pra_sim_lookaside.vlt,dv/top/pra_sim.vlt)
GLS_TOP_MAIN = $(if $(gls_top_lookaside),$(LA_MAIN),$(TOP_MAIN))
GLS_TOP_SRCS = $(if $(gls_top_lookaside),$(LA_SRCS),$(TOP_SRCS))
GLS_TOP_TESTS = $(if $(gls_top_lookaside),dv/lookaside/tests,dv/top/tests)
GLS_TOP_TEST ?= $(if $(gls_top_lookaside),bus_errors_reset_mid,dl_reset_mid)
GLS_TOP_SYNTH_pra_csr := pra_csr_inline
GLS_TOP_MODULE = $(or $(GLS_TOP_SYNTH_$(UNIT)),$(UNIT))
GLS_TOP_SHIM = $(wildcard dv/gls/top/$(UNIT).sv)
GLS_TOP_NETLIST = $(or $(NETLIST),$(SYNTH_DIR)/results/asap7/$(GLS_TOP_MODULE)_full/base/1_2_yosys.v)

# The context store of the whitening unit runs from its own netlist, because
# the unit netlist connects its request array as one vector, which the RTL
# array port does not take.
GLS_TOP_PARTS_pra_whiten ?= pra_ctx_store

# A unit's run leaves its large blocks as black boxes and names each after
# its instance (pra_llr_table$pra_llr.u_table). A copy of the netlist in the
# build folder names the module of the block instead, so the block runs as
# RTL, or from its own netlist where GLS_TOP_PARTS_<unit> lists it (for
# example GLS_TOP_PARTS_pra_llr="pra_llr_table pra_llr_scale").
GLS_TOP_PARTS = $(foreach part,$(GLS_TOP_PARTS_$(UNIT)),$(SYNTH_DIR)/results/asap7/$(part)_full/base/1_2_yosys.v)
GLS_TOP_BOXES = $(filter-out $(GLS_TOP_PARTS_$(UNIT)),$(SYNTH_BLACKBOXES_$(GLS_TOP_MODULE)))
GLS_TOP_NETLISTS = $(strip $(GLS_TOP_NETLIST) $(GLS_TOP_PARTS))
GLS_TOP_READ = $(if $(GLS_TOP_EDIT),$(abspath $(GLS_TOP_DIR))/netlist.v $(abspath $(GLS_TOP_PARTS)),$(abspath $(GLS_TOP_NETLIST)))

# A shim of the unit's own name places the netlist module under the name
# <unit>_netlist, given to it in the copy
GLS_TOP_RENAME = $(if $(and $(GLS_TOP_SHIM),$(if $(GLS_TOP_SYNTH_$(UNIT)),,1)),-e 's/^module $(UNIT)\b/module $(UNIT)_netlist/')
GLS_TOP_EDIT = $(strip $(GLS_TOP_PARTS) $(GLS_TOP_BOXES) $(GLS_TOP_RENAME))

# The connections of a black box can fill one line with more tokens than the
# Verilator preprocessor takes (40,000), so the copy breaks long lines after
# each comma.
GLS_TOP_SPLIT := -e '/^.\{20000\}/s/, /,\n/g'
gls_top_rename = $(foreach part,$(GLS_TOP_PARTS_$(UNIT)) $(GLS_TOP_BOXES),\
	-e 's/^\( *\)\\$(part)\$$[^ ]* /\1$(call gls_top_placed,$(part)) $(GLS_TOP_BOX_PARAMS)/')

# TOP NETLISTS
# A top synthesized around its units (UNIT=pra_inline or pra_lookaside)
# places them as RTL. pra_core passes the top's Cfg and no other parameter to
# each of them, and pra_inline passes the precoder the default stream types,
# so the copy gives every black box instance the Cfg of the top. A bind file
# checks the Cfg of every instance of those modules at elaboration, because
# the lookaside Cfg differs from the default in a field that changes no port
# width.
GLS_TOP_CFG_pra_inline := pra_pkg::FullCfg
GLS_TOP_CFG_pra_lookaside := pra_pkg::FullLookasideCfg
gls_top_is_top = $(filter $(SYNTH_TOPS),$(UNIT))
gls_top_hash := \#
GLS_TOP_BOX_PARAMS = $(if $(gls_top_is_top),$(gls_top_hash)(.Cfg($(GLS_TOP_CFG_$(UNIT)))) )
GLS_TOP_CFG_BIND = $(if $(gls_top_is_top),dv/gls/top/pra_gls_cfg_check.sv $(GLS_TOP_DIR)/cfg_bind.sv)

# The netlist connects the unpacked array ports of pra_whiten as flat
# vectors, which Verilator does not take, so a top netlist places the shim
# pra_whiten_flat around the RTL of the unit instead.
GLS_TOP_FLAT_pra_whiten := pra_whiten_flat
gls_top_placed = $(or $(if $(gls_top_is_top),$(GLS_TOP_FLAT_$(1))),$(1))
GLS_TOP_FLAT_SHIMS = $(if $(gls_top_is_top),$(foreach box,$(GLS_TOP_BOXES),\
	$(if $(GLS_TOP_FLAT_$(box)),dv/gls/top/$(GLS_TOP_FLAT_$(box)).sv)))
GLS_TOP_DIR = $(BUILD)/gls_top/$(or $(GLS_TOP_NAME),$(UNIT))
GLS_TOP_CELLS := $(filter-out %_SEQ_RVT_TT_220101.v,$(GLS_CELLS)) dv/gls/top/asap7_seq.v

# LIBRARY
# Verilator holds every cell of a netlist once per instance, and the lanes
# grew past 4 GB that way. The units below are verilated once into a library
# of their own, as the stage is, and the harness places its wrapper under the
# unit's name, one small instance per RTL instance.
#
# pra_extend has one instance per stage library, so its library does not cut
# the cells held. It keeps the netlist out of the stage library, whose build
# then verilates the RTL of the stage and the wrapper, and lets the netlist
# be verilated and compiled as one step of its own.
GLS_TOP_LIBRARY_UNITS := pra_gram_lane pra_whiten_lane pra_precode_lane pra_precode_form_lane \
	pra_chol_subst_lane pra_chol_rows_lane pra_llr_table pra_llr_scale pra_chol_pivot pra_chol_column \
	pra_chol_matrix pra_engine pra_extend
gls_top_library = $(filter $(GLS_TOP_LIBRARY_UNITS),$(UNIT))
GLS_TOP_LIB_DIR = $(GLS_TOP_DIR)/lib
GLS_TOP_LIB_NAME = $(UNIT)_gls
GLS_TOP_LIB = $(if $(gls_top_library),$(GLS_TOP_LIB_DIR)/lib$(GLS_TOP_LIB_NAME).a)
GLS_TOP_SOURCES = $(if $(gls_top_library),$(abspath $(GLS_TOP_LIB_DIR))/$(UNIT).sv,\
	$(GLS_TOP_READ) $(GLS_TOP_SHIM) $(GLS_TOP_DIR)/netlist.vlt $(GLS_TOP_CELLS) $(GLS_MACROS) $(GLS_TOP_FLAT_SHIMS) $(GLS_TOP_CFG_BIND))

# A library unit with black boxes takes the copy of its netlist and the RTL
# of its blocks into the library, so the four engines share the RTL of their
# sorters, extend units and LLR unit as they share the netlist.
GLS_TOP_LIB_READ = $(GLS_TOP_READ) $(if $(GLS_TOP_BOXES),-f $(GLS_TOP_DIR)/rtl.f)

# Modules below pra_stage live in the stage library, which is then built
# again from the same file list
GLS_STAGE_MODULES := pra_stage_ctrl pra_fetch pra_extend pra_pc pra_ps pra_psk pra_cordic \
	pra_ring_table pra_asort
gls_top_in_stage = $(filter $(GLS_STAGE_MODULES),$(UNIT))

# The netlist ports are plain vectors without parameters, so the parameter
# overrides of the RTL instances are dropped. Width warnings on pins are kept
# to catch a unit synthesized at other parameters than its instances.
GLS_TOP_VFLAGS := $(HARNESS_VFLAGS) -Wno-PINNOTFOUND -Wno-SPECIFYIGN -Wwarn-WIDTHEXPAND -Wwarn-WIDTHTRUNC
GLS_TOP_TIME = /usr/bin/time -f "%e s, peak %M kB"

# The test runs a few thousand cycles, so the model is compiled without
# optimization to save build time
GLS_TOP_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

ifneq ($(UNIT),)
GLS_TOP_STAGE := $(if $(gls_top_in_stage),$(GLS_TOP_DIR)/stage_lib,$(STAGE_OBJ))
ifneq ($(gls_top_in_stage),)
$(eval $(call stage_library,$(GLS_TOP_DIR)/stage_lib,$(GLS_TOP_VFLAGS),$(GLS_TOP_OPT)))
$(GLS_TOP_DIR)/stage_lib/Vpra_stage_lib.mk: STAGE_FILELIST := $(GLS_TOP_DIR)/files.f
$(GLS_TOP_DIR)/stage_lib/Vpra_stage_lib.mk: STAGE_SVA :=
$(GLS_TOP_DIR)/stage_lib/Vpra_stage_lib.mk: $(GLS_TOP_DIR)/files.f
endif
endif

# FILE LIST
$(GLS_TOP_DIR)/rtl.f: $(GLS_TOP_NETLISTS) $(GLS_TOP_FILELIST) \
	$(if $(gls_top_is_top),dv/gls/top/pra_gls_cfg_check.sv)
	@mkdir -p $(@D)
	@for file in $(GLS_TOP_NETLISTS); do \
	  [ -f $$file ] || { echo "gls-top $(UNIT): FAIL, $$file is missing"; exit 1; }; \
	done
	@{ sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $(GLS_TOP_NETLISTS); echo $(UNIT); } | sort -u > $(@D)/modules.txt
	@grep -q "^module $(GLS_TOP_MODULE)\b" $(GLS_TOP_NETLIST) || \
	  { echo "gls-top $(UNIT): FAIL, the netlist has no module $(GLS_TOP_MODULE)"; exit 1; }
	@sed -e 's/[[:space:]]*#.*//' -e '/^$$/d' $(GLS_TOP_FILELIST) | \
	  grep -vxF -f <(sed 's|.*|rtl/&.sv|' $(@D)/modules.txt) > $@
	@{ echo '`verilator_config'; sed 's/.*/no_inline -module "&"/' $(@D)/modules.txt; } > $(@D)/netlist.vlt
	@$(if $(GLS_TOP_EDIT),sed -e '' $(gls_top_rename) $(GLS_TOP_RENAME) $(GLS_TOP_SPLIT) $(GLS_TOP_NETLIST) > $(@D)/netlist.v)
	@if [ -n "$(gls_top_is_top)" ]; then \
	  for box in $(foreach box,$(GLS_TOP_BOXES),$(box):$(call gls_top_placed,$(box))); do \
	    grep -q "^ *$${box#*:} #(.Cfg($(GLS_TOP_CFG_$(UNIT)))) " $(@D)/netlist.v || \
	      { echo "gls-top $(UNIT): FAIL, no instance of $${box%:*} got the Cfg of the top" >&2; exit 1; }; \
	    echo "bind $${box%:*} pra_gls_cfg_check #(.Cfg(Cfg), .Expected($(GLS_TOP_CFG_$(UNIT)))) u_gls_cfg_check ();"; \
	  done > $(@D)/cfg_bind.sv; \
	fi

$(GLS_TOP_DIR)/files.f: $(GLS_TOP_DIR)/rtl.f $(GLS_TOP_SHIM) $(GLS_TOP_FLAT_SHIMS) \
	$(if $(gls_top_library),$(GLS_TOP_LIB_DIR)/$(UNIT).sv)
	@{ cat $(@D)/rtl.f; printf "%s\n" $(GLS_TOP_SOURCES); } > $@
	@echo "gls-top $(UNIT): $(GLS_TOP_NETLISTS), RTL of $$(grep -cxF -f $(@D)/modules.txt \
	  <(sed -e 's/[[:space:]]*#.*//' -e 's|^rtl/||' -e 's|\.sv$$||' $(GLS_TOP_FILELIST))) files replaced"

$(GLS_TOP_DIR)/rtl.f $(GLS_TOP_DIR)/files.f: SHELL := /bin/bash

# NETLIST LIBRARY
$(GLS_TOP_LIB_DIR)/V$(GLS_TOP_LIB_NAME).mk: $(GLS_TOP_DIR)/rtl.f
	@mkdir -p $(@D)
	@$(GLS_TOP_TIME) -o $(@D)/verilate.time \
	  $(VERILATOR) --cc --lib-create $(GLS_TOP_LIB_NAME) --stats $(GLS_TOP_VFLAGS) $(GLS_TOP_LIB_READ) \
	  $(GLS_TOP_CELLS) $(GLS_MACROS) --top-module $(GLS_TOP_MODULE) --prefix V$(GLS_TOP_LIB_NAME) \
	  -Mdir $(@D) > $(@D)/verilate.log 2>&1 || { tail -30 $(@D)/verilate.log; exit 1; }

# The wrapper of a unit inside the stage library takes its clock and reset
# on edges only. Verilator runs a process with a plain event list once when
# the model starts, and the clock and reset inputs of the stage library then
# still hold their random initial values, so that first call could give the
# unit a rising clock edge with rst_ni high, from its random state and before
# the harness asserts reset.
GLS_TOP_CLOCK_EVENTS := always @(clk_i or rst_ni) begin
GLS_TOP_CLOCK_EDGES := always @(posedge clk_i or negedge clk_i or posedge rst_ni or negedge rst_ni) begin
GLS_TOP_WRAPPER_EDGES = $(if $(gls_top_in_stage),-e 's/^\( *\)$(GLS_TOP_CLOCK_EVENTS)$$/\1$(GLS_TOP_CLOCK_EDGES)/')

$(GLS_TOP_LIB_DIR)/$(UNIT).sv: $(GLS_TOP_LIB_DIR)/V$(GLS_TOP_LIB_NAME).mk
	@sed -e 's/^module $(GLS_TOP_LIB_NAME) (/module $(UNIT) (/' \
	  -e 's/-module "$(GLS_TOP_LIB_NAME)"/-module "$(UNIT)"/' $(GLS_TOP_WRAPPER_EDGES) \
	  $(@D)/$(GLS_TOP_LIB_NAME).sv > $@.tmp
	@[ -z "$(gls_top_in_stage)" ] || grep -qF "$(GLS_TOP_CLOCK_EDGES)" $@.tmp || \
	  { echo "gls-top $(UNIT): FAIL, the clock process of the library wrapper was not found"; exit 1; }
	@mv $@.tmp $@

$(GLS_TOP_LIB_DIR)/lib$(GLS_TOP_LIB_NAME).a: $(GLS_TOP_LIB_DIR)/V$(GLS_TOP_LIB_NAME).mk
	@$(GLS_TOP_TIME) -o $(@D)/compile.time \
	  $(MAKE) --no-print-directory $(NESTED_MAKE_JOBS) -C $(@D) -f V$(GLS_TOP_LIB_NAME).mk $(GLS_TOP_OPT) \
	  lib$(GLS_TOP_LIB_NAME).a > $(@D)/build.log 2>&1 || { grep -m 20 -A6 'error' $(@D)/build.log; exit 1; }

# HARNESS
$(GLS_TOP_DIR)/obj/V$(GLS_TOP_HARNESS).mk: $(GLS_TOP_DIR)/files.f $(GLS_TOP_STAGE)/pra_stage.sv $(GLS_TOP_VLT) \
	dv/gls/top/gls_top.vlt
	@mkdir -p $(@D)
	@$(GLS_TOP_TIME) -o $(GLS_TOP_DIR)/verilate.time \
	  $(VERILATOR) --cc --exe $(GLS_TOP_VFLAGS) $(GLS_TOP_VLT) dv/gls/top/gls_top.vlt \
	  $$(grep -vx 'rtl/pra_stage.sv' $(GLS_TOP_DIR)/files.f) $(GLS_TOP_STAGE)/pra_stage.sv \
	  --top-module $(GLS_TOP_HARNESS) --prefix V$(GLS_TOP_HARNESS) -Mdir $(@D) -o pra_sim \
	  -CFLAGS "$($(GLS_TOP_HARNESS)_CFLAGS)" $(abspath $(GLS_TOP_MAIN) $(GLS_TOP_STAGE)/libpra_stage_lib.a $(GLS_TOP_LIB)) \
	  > $(GLS_TOP_DIR)/verilate.log 2>&1 || { tail -30 $(GLS_TOP_DIR)/verilate.log; exit 1; }

$(GLS_TOP_DIR)/pra_sim: $(GLS_TOP_DIR)/obj/V$(GLS_TOP_HARNESS).mk $(GLS_TOP_STAGE)/libpra_stage_lib.a $(GLS_TOP_LIB) \
	$(GLS_TOP_MAIN) $(GLS_TOP_SRCS) $($(GLS_TOP_HARNESS)_HDRS)
	@$(GLS_TOP_TIME) -o $(GLS_TOP_DIR)/compile.time \
	  $(MAKE) --no-print-directory $(NESTED_MAKE_JOBS) -C $(GLS_TOP_DIR)/obj -f V$(GLS_TOP_HARNESS).mk \
	  VM_USER_CLASSES="$(basename $(notdir $(GLS_TOP_MAIN) $(GLS_TOP_SRCS)))" \
	  VM_USER_DIR="$($(GLS_TOP_HARNESS)_DIRS)" $(GLS_TOP_OPT) pra_sim > $(GLS_TOP_DIR)/compile.log 2>&1 \
	  || { grep -m 20 -A6 'error' $(GLS_TOP_DIR)/compile.log; exit 1; }
	@cp $(GLS_TOP_DIR)/obj/pra_sim $@

# RUN
.PHONY: gls-top
gls-top:
	@[ -n "$(UNIT)" ] || { echo "gls-top: FAIL, UNIT is not set"; exit 1; }
	@$(MAKE) --no-print-directory $(GLS_TOP_DIR)/pra_sim
	@! grep -h "Operator PIN" $(GLS_TOP_DIR)/verilate.log $(wildcard $(GLS_TOP_DIR)/stage_lib/verilate.log) || \
	  { echo "gls-top $(UNIT): FAIL, port widths differ"; exit 1; }
	@$(GLS_TOP_TIME) -o $(GLS_TOP_DIR)/run.time \
	  $(GLS_TOP_DIR)/pra_sim --variant $(GLS_TOP_VARIANT) --seed $(GLS_TOP_SEED) --watchdog $(TOP_WATCHDOG) \
	  $$(cat $(GLS_TOP_TESTS)/$(GLS_TOP_TEST).args) > $(GLS_TOP_DIR)/run.log 2>&1; \
	  status=$$?; tail -12 $(GLS_TOP_DIR)/run.log; \
	  for step in lib/verilate lib/compile verilate compile run; do \
	    [ -f $(GLS_TOP_DIR)/$$step.time ] && echo "$$step: $$(tail -1 $(GLS_TOP_DIR)/$$step.time)"; \
	  done; \
	  [ $$status = 0 ] || { echo "gls-top $(UNIT): FAIL, top-$(GLS_TOP_TEST)"; exit 1; }; \
	  echo "gls-top $(UNIT): PASS, top-$(GLS_TOP_TEST)"

gls-top: SHELL := /bin/bash
