# LOOKASIDE HARNESS
LA_OBJ := $(BUILD)/lookaside
LA_MAIN := dv/lookaside/lookaside.cpp
LA_TEST := dv/lookaside/axi_memory_test.cpp
LA_SRCS := $(filter-out $(LA_MAIN) $(LA_TEST),$(sort $(wildcard dv/lookaside/*.cpp))) \
	dv/top/bus.cpp dv/top/apb.cpp dv/top/options.cpp dv/top/scoreboard.cpp dv/top/stimulus.cpp dv/top/bound.cpp dv/top/engine_probe.cpp \
	dv/top/register_check.cpp \
	model/pra_group_model.cpp model/pra_detect_model.cpp model/pra_qam.cpp model/pra_precode_model.cpp

.PHONY: sim-lookaside throughput-lookaside lookaside-memory-test
sim-lookaside: $(BUILD)/pra_sim_lookaside

$(eval $(call harness,pra_lookaside,rtl/pra_lookaside.f,dv/lookaside/pra_sim_lookaside.vlt,$(LA_MAIN),$(LA_SRCS),$(BUILD)/pra_sim_lookaside))

# The memory model and its checks on their own, without the RTL
$(LA_OBJ)/axi_memory_test: $(LA_TEST) dv/lookaside/axi_memory.cpp dv/lookaside/axi_memory.h
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O1 -Wall -Idv/lookaside $(LA_TEST) dv/lookaside/axi_memory.cpp -o $@

lookaside-memory-test: $(LA_OBJ)/axi_memory_test
	@$<

# Throughput run of the requirements through the DMA, with a memory read
# latency of 100 cycles (222 ns at 450 MHz), outside the default test list.
# It fails above the cycles per vector per engine of the requirements.
throughput-lookaside: $(BUILD)/pra_sim_lookaside
	$(BUILD)/pra_sim_lookaside --variant lookaside --rx 64 --layers 4 --qam 64,64,64,64 --k 32 \
	  --segments 16 --esn0 20 --group 16 --jobs 256 --ring 256 --seed 11 --mem-latency 100 \
	  --bus-error none --max-cycles-per-vector 45
