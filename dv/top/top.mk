# TOP-LEVEL HARNESS
TOP_OBJ := $(BUILD)/top
TOP_RTL := $(shell sed -e 's/[[:space:]]*\#.*//' rtl/pra_inline.f)
TOP_SRCS := $(sort $(wildcard dv/top/*.cpp)) \
	model/pra_group_model.cpp model/pra_detect_model.cpp model/pra_qam.cpp model/pra_precode_model.cpp
TOP_HDRS := $(wildcard dv/top/*.h model/*.h include/*.h)
TOP_CLASSES := $(basename $(notdir $(TOP_SRCS)))
TOP_DIRS := $(abspath dv/top model)
TOP_CFLAGS := -O2 -I$(abspath dv/top) -I$(abspath model) -I$(abspath include)

.PHONY: sim throughput precode-sqnr
sim: $(BUILD)/pra_sim

# The harness sources are handed to the generated makefile at build time, so
# a harness change recompiles only the harness and never verilates again.
$(TOP_OBJ)/Vpra_inline.mk: $(TOP_RTL) rtl/pra_inline.f dv/top/pra_sim.vlt
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Irtl dv/top/pra_sim.vlt -f rtl/pra_inline.f \
	  --top-module pra_inline --prefix Vpra_inline -Mdir $(TOP_OBJ) -o pra_sim \
	  -CFLAGS "$(TOP_CFLAGS)" $(abspath dv/top/main.cpp) > $(TOP_OBJ)/verilate.log 2>&1 \
	  || { tail -30 $(TOP_OBJ)/verilate.log; exit 1; }

$(BUILD)/pra_sim: $(TOP_OBJ)/Vpra_inline.mk $(TOP_SRCS) $(TOP_HDRS)
	@$(MAKE) --no-print-directory -j$(JOBS) -C $(TOP_OBJ) -f Vpra_inline.mk \
	  VM_USER_CLASSES="$(TOP_CLASSES)" VM_USER_DIR="$(TOP_DIRS)" \
	  OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2 pra_sim > $(TOP_OBJ)/build.log 2>&1 \
	  || { grep -m 20 -A6 'error' $(TOP_OBJ)/build.log; exit 1; }
	@cp $(TOP_OBJ)/pra_sim $@

# Throughput run of the requirements, outside the default test list
throughput: $(BUILD)/pra_sim
	$(BUILD)/pra_sim --variant inline --rx 64 --layers 4 --qam 64,64,64,64 --k 32 \
	  --segments 16 --esn0 20 --vectors 4096 --seed 11

# Precoder SQNR of the requirements, with their 45 dB as the pass mark
precode-sqnr: $(BUILD)/pra_sim
	$(BUILD)/pra_sim --variant inline --dl --tx 64 --layers 8 --cond 100 --vectors 2048 --min-sqnr 45

# The NumPy checks run pra_sim, so they wait for the build
run-py-test_top_factor: sim
run-py-test_precode_weights: sim
