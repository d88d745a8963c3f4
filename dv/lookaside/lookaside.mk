# LOOKASIDE HARNESS
LA_OBJ := $(BUILD)/lookaside
LA_RTL := $(shell sed -e 's/[[:space:]]*\#.*//' rtl/pra_lookaside.f 2>/dev/null)
LA_MAIN := dv/lookaside/lookaside.cpp
LA_TEST := dv/lookaside/axi_memory_test.cpp
LA_SRCS := $(filter-out $(LA_MAIN) $(LA_TEST),$(sort $(wildcard dv/lookaside/*.cpp))) \
	dv/top/bus.cpp dv/top/apb.cpp dv/top/options.cpp dv/top/scoreboard.cpp dv/top/stimulus.cpp \
	model/pra_group_model.cpp model/pra_detect_model.cpp model/pra_qam.cpp
LA_HDRS := $(wildcard dv/lookaside/*.h dv/top/*.h model/*.h include/*.h)
LA_CLASSES := $(basename $(notdir $(LA_SRCS) $(LA_MAIN)))
LA_DIRS := $(abspath dv/lookaside dv/top model)
LA_CFLAGS := -O2 -I$(abspath dv/lookaside) -I$(abspath dv/top) -I$(abspath model) -I$(abspath include)

.PHONY: sim-lookaside throughput-lookaside lookaside-memory-test
sim-lookaside: $(BUILD)/pra_sim_lookaside

# As for the inline harness, a harness change recompiles only the harness
$(LA_OBJ)/Vpra_lookaside.mk: rtl/pra_lookaside.f $(LA_RTL) dv/lookaside/pra_sim_lookaside.vlt
	@mkdir -p $(@D)
	$(VERILATOR) --cc --exe --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style -Irtl dv/lookaside/pra_sim_lookaside.vlt -f rtl/pra_lookaside.f \
	  --top-module pra_lookaside --prefix Vpra_lookaside -Mdir $(LA_OBJ) -o pra_sim_lookaside \
	  -CFLAGS "$(LA_CFLAGS)" $(abspath $(LA_MAIN)) > $(LA_OBJ)/verilate.log 2>&1 \
	  || { tail -30 $(LA_OBJ)/verilate.log; exit 1; }

$(BUILD)/pra_sim_lookaside: $(LA_OBJ)/Vpra_lookaside.mk $(LA_MAIN) $(LA_SRCS) $(LA_HDRS)
	@$(MAKE) --no-print-directory -j$(JOBS) -C $(LA_OBJ) -f Vpra_lookaside.mk \
	  VM_USER_CLASSES="$(LA_CLASSES)" VM_USER_DIR="$(LA_DIRS)" \
	  OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2 pra_sim_lookaside > $(LA_OBJ)/build.log 2>&1 \
	  || { grep -m 20 -A6 'error' $(LA_OBJ)/build.log; exit 1; }
	@cp $(LA_OBJ)/pra_sim_lookaside $@

# The memory model and its checks on their own, without the RTL
$(LA_OBJ)/axi_memory_test: $(LA_TEST) dv/lookaside/axi_memory.cpp dv/lookaside/axi_memory.h
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O1 -Wall -Idv/lookaside $(LA_TEST) dv/lookaside/axi_memory.cpp -o $@

lookaside-memory-test: $(LA_OBJ)/axi_memory_test
	@$<

# Throughput run of the requirements through the DMA, with a memory read
# latency of 100 cycles (222 ns at 450 MHz), outside the default test list
throughput-lookaside: $(BUILD)/pra_sim_lookaside
	$(BUILD)/pra_sim_lookaside --variant lookaside --rx 64 --layers 4 --qam 64,64,64,64 --k 32 \
	  --segments 16 --esn0 20 --group 16 --jobs 256 --ring 256 --seed 11 --mem-latency 100 \
	  --bus-error none
