# TOP-LEVEL HARNESS
HARNESS_VFLAGS := --assert --x-assign unique --x-initial unique -Wno-fatal -Werror-USERFATAL \
	-Wno-lint -Wno-style -Irtl $(COVERAGE_VFLAGS)

# Generated model code is built at -O1 and its constructors at -O0, which
# saves about a third of the compile time. The simulation still runs faster
# than the flat -O2 build did, because the stage code is no longer repeated.
HARNESS_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2

STAGE_OBJ := $(BUILD)/stage_lib
$(eval $(call stage_library,$(STAGE_OBJ),$(HARNESS_VFLAGS),$(HARNESS_OPT)))

# HARNESS BUILD
# $(call harness,top,file list,config,main,sources,binary[,wrapper])
# verilates the top module from its file list, and from a wrapper file that
# fixes its Cfg where given, and its Verilator config file, with the stage
# library in place of rtl/pra_stage.sv, and builds the binary from the main
# and the other harness sources. Headers are taken from the folders of the
# sources and from include/. The sources see the model class as
# PRA_HARNESS_TOP.
define harness
$(1)_OBJ := $(BUILD)/$(1)
$(1)_RTL := $$(shell sed -e 's/[[:space:]]*\#.*//' $(2)) $(7)
$(1)_DIRS := $$(sort $$(abspath $$(dir $(4) $(5))))
$(1)_HDRS := $$(wildcard $$(addsuffix /*.h,$$($(1)_DIRS)) include/*.h) dv/coverage/coverage_write.h dv/wide_bits.h
$(1)_CFLAGS := $$(addprefix -I,$$($(1)_DIRS)) -I$$(abspath include) -DPRA_HARNESS_TOP=V$(1)

# A harness change recompiles only the harness and never verilates again.
$$($(1)_OBJ)/V$(1).mk: $$($(1)_RTL) $(2) $(3) $$(STAGE_OBJ)/pra_stage.sv $$(COVERAGE_BIND_$(1))
	@mkdir -p $$(@D)
	$$(VERILATOR) --cc --exe $$(HARNESS_VFLAGS) $(3) \
	  $$(filter-out rtl/pra_stage.sv,$$($(1)_RTL)) $$(STAGE_OBJ)/pra_stage.sv $$(COVERAGE_BIND_$(1)) \
	  --top-module $(1) --prefix V$(1) -Mdir $$($(1)_OBJ) -o $$(notdir $(6)) \
	  -CFLAGS "$$($(1)_CFLAGS)" $$(abspath $(4) $$(STAGE_OBJ)/libpra_stage_lib.a) \
	  > $$($(1)_OBJ)/verilate.log 2>&1 || { tail -30 $$($(1)_OBJ)/verilate.log; exit 1; }

$(6): $$($(1)_OBJ)/V$(1).mk $$(STAGE_OBJ)/libpra_stage_lib.a $(4) $(5) $$($(1)_HDRS)
	@$$(MAKE) --no-print-directory $$(NESTED_MAKE_JOBS) -C $$($(1)_OBJ) -f V$(1).mk \
	  VM_USER_CLASSES="$$(basename $$(notdir $(4) $(5)))" VM_USER_DIR="$$($(1)_DIRS)" \
	  $$(HARNESS_OPT) $$(notdir $(6)) > $$($(1)_OBJ)/build.log 2>&1 \
	  || { grep -m 20 -A6 'error' $$($(1)_OBJ)/build.log; exit 1; }
	@cp $$($(1)_OBJ)/$$(notdir $(6)) $$@
endef

# INLINE HARNESS
TOP_MAIN := dv/top/main.cpp
TOP_SRCS := $(filter-out $(TOP_MAIN),$(sort $(wildcard dv/top/*.cpp))) \
	model/pra_group_model.cpp model/pra_detect_model.cpp model/pra_qam.cpp model/pra_precode_model.cpp

$(eval $(call harness,pra_inline,rtl/pra_inline.f,dv/top/pra_sim.vlt,$(TOP_MAIN),$(TOP_SRCS),$(BUILD)/pra_sim))

# The reduced build (16 antennas, two engines) through its wrapper. It has
# its own folder and binary, so both builds can sit side by side.
$(eval $(call harness,pra_inline_reduced,rtl/pra_inline.f,dv/top/pra_sim.vlt,$(TOP_MAIN),$(TOP_SRCS),$(BUILD)/pra_sim_reduced,syn/wrappers/pra_inline_reduced.sv))

.PHONY: sim sim-reduced throughput precode-sqnr
sim: $(BUILD)/pra_sim
sim-reduced: $(BUILD)/pra_sim_reduced

# Throughput run of the requirements, outside the default test list, which
# fails above their cycles per vector per engine
throughput: $(BUILD)/pra_sim
	$(BUILD)/pra_sim --variant inline --rx 64 --layers 4 --qam 64,64,64,64 --k 32 \
	  --segments 16 --esn0 20 --vectors 4096 --seed 11 --max-cycles-per-vector 45

# Precoder SQNR of the requirements, with their 45 dB as the pass mark
precode-sqnr: $(BUILD)/pra_sim
	$(BUILD)/pra_sim --variant inline --dl --tx 64 --layers 8 --cond 100 --vectors 2048 --min-sqnr 45

# The NumPy checks run pra_sim, so they wait for the build
run-py-test_top_factor: sim
run-py-test_precode_weights: sim
