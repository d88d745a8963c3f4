# MODEL TOOLS
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -pthread
MODEL_SRCS := model/pra_detect_model.cpp model/pra_ref_kbest.cpp model/pra_group_model.cpp model/pra_qam.cpp
MODEL_HDRS := $(wildcard model/*.h)

$(BUILD)/model/pra_ber: model/pra_ber.cpp $(MODEL_SRCS) $(MODEL_HDRS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -Imodel -o $@ model/pra_ber.cpp $(MODEL_SRCS)

# The client's command line names model/pra_ber, so the tool is copied there
# too; the copy is ignored by git.
model/pra_ber: $(BUILD)/model/pra_ber
	cp $< $@

.PHONY: model-tools ber-quick
model-tools: $(BUILD)/model/pra_ber model/pra_ber

# Reduced sweep for CI, about a minute on 8 cores
ber-quick: $(BUILD)/model/pra_ber
	$(BUILD)/model/pra_ber --k 32 --qam 64 --esn0 20:24:1 --vectors 20000 --seed 1 --max-gap 0.3

# Accuracy sweep of the requirements, outside the default test list
.PHONY: ber
ber: model/pra_ber
	model/pra_ber --k 32 --qam 64 --esn0 14:24:0.5 --vectors 200000
