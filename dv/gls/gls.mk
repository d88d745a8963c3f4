# GATE-LEVEL SIMULATION
# make gls UNIT=<unit> [CONFIG=reduced] [NETLIST=<file>] runs
# dv/gls/tb_<top>.sv on a synthesized netlist in Icarus, with the platform's
# ASAP7 cell models and the macro models of dv/gls/macros. The netlist
# defaults to the result of make synth for the same UNIT and CONFIG.
IVERILOG ?= iverilog
VVP ?= vvp
GLS_TOP = $(call synth_top,$(UNIT),$(CONFIG))
GLS_NETLIST = $(or $(NETLIST),$(SYNTH_DIR)/results/asap7/$(call synth_nick,$(or $(GLS_FROM_$(UNIT)),$(UNIT)),$(CONFIG))/base/1_2_yosys.v)

# A block of a unit synthesized with its hierarchy is taken from that netlist
GLS_FROM_pra_psk := pra_extend
GLS_DIR = $(BUILD)/gls/$(GLS_TOP)
GLS_MACROS := $(sort $(wildcard dv/gls/macros/*.sv))

# Units synthesized around black boxes get stubs that drive 0 on every
# output of those modules. Any other module missing from the netlist fails
# the compile.
GLS_BLACKBOXES = $(or $(SYNTH_BLACKBOXES_$(GLS_TOP)),$(SYNTH_BLACKBOXES_$(UNIT)))

# The AO, INVBUF, OA, SEQ and SIMPLE libraries. The platform's dff.v and
# empty.v redefine some of these cells for Verilator and are left out.
GLS_CELLS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v))

# Icarus prints one "sorry" per ifnone path of the SEQ library, because it
# does not time the cells. These lines are kept in the log and not shown.
GLS_QUIET := sorry: ifnone with an edge-sensitive path

.PHONY: gls
gls:
	@[ -n "$(UNIT)" ] || { echo "gls: FAIL, UNIT is not set"; exit 1; }
	@for file in $(GLS_NETLIST) dv/gls/tb_$(GLS_TOP).sv; do \
	  [ -f $$file ] || { echo "gls $(GLS_TOP): FAIL, $$file is missing"; exit 1; }; \
	done
	@[ $(words $(GLS_CELLS)) = 5 ] || \
	  { echo "gls $(GLS_TOP): FAIL, ASAP7 cell models not found under $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@echo "gls $(GLS_TOP): $(GLS_NETLIST)"
	@$(PYTHON) dv/gls/tie_off.py $(GLS_NETLIST) $(GLS_DIR)/tie_off.v $(GLS_BLACKBOXES)
	@/usr/bin/time -f "compile %e s, peak %M kB" -o $(GLS_DIR)/compile.time \
	  $(IVERILOG) -g2012 -Idv/gls -s tb_$(GLS_TOP) -o $(GLS_DIR)/tb.vvp dv/gls/tb_$(GLS_TOP).sv \
	  $(GLS_NETLIST) $(GLS_DIR)/tie_off.v $(GLS_CELLS) $(GLS_MACROS) >$(GLS_DIR)/compile.log 2>&1 || \
	  { grep -v "$(GLS_QUIET)" $(GLS_DIR)/compile.log | head -20; \
	    echo "gls $(GLS_TOP): FAIL, the netlist did not compile"; exit 1; }
	@! grep -E "expects [0-9]+ bits" $(GLS_DIR)/compile.log || \
	  { echo "gls $(GLS_TOP): FAIL, port widths differ"; exit 1; }
	@/usr/bin/time -f "run %e s, peak %M kB" -o $(GLS_DIR)/run.time \
	  $(VVP) -n $(GLS_DIR)/tb.vvp $(GLS_ARGS) >$(GLS_DIR)/run.log 2>&1; \
	  cat $(GLS_DIR)/compile.time $(GLS_DIR)/run.time; \
	  grep -E "^(ERROR|GLS)" $(GLS_DIR)/run.log | head -25; \
	  grep -q "^GLS $(GLS_TOP): PASS" $(GLS_DIR)/run.log && ! grep -q "^ERROR" $(GLS_DIR)/run.log || \
	  { echo "gls $(GLS_TOP): FAIL"; exit 1; }

# make gls-macros checks the macro models on their own
.PHONY: gls-macros
gls-macros:
	@mkdir -p $(BUILD)/gls
	@$(IVERILOG) -g2012 -s tb_gls_macros -o $(BUILD)/gls/macros.vvp dv/gls/tb_gls_macros.sv \
	  $(GLS_MACROS) && $(VVP) -n $(BUILD)/gls/macros.vvp | tee $(BUILD)/gls/macros.log | grep "^GLS"
	@grep -q "^GLS macros: PASS" $(BUILD)/gls/macros.log

# make gls-reconverge runs the cone of one pra_chol_matrix store bit through
# the cell models, to show the X that the reset check of that unit reports
.PHONY: gls-reconverge
gls-reconverge:
	@[ $(words $(GLS_CELLS)) = 5 ] || \
	  { echo "gls reconverge: FAIL, ASAP7 cell models not found under $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(BUILD)/gls
	@$(IVERILOG) -g2012 -s tb_gls_reconverge -o $(BUILD)/gls/reconverge.vvp dv/gls/tb_gls_reconverge.sv \
	  $(GLS_CELLS) > $(BUILD)/gls/reconverge_compile.log 2>&1 || \
	  { grep -v "$(GLS_QUIET)" $(BUILD)/gls/reconverge_compile.log | head -20; exit 1; }
	@$(VVP) -n $(BUILD)/gls/reconverge.vvp | tee $(BUILD)/gls/reconverge.log | grep -E "^(q=|ERROR|GLS)"
	@grep -q "^GLS reconverge: PASS" $(BUILD)/gls/reconverge.log

include dv/gls/top/top.mk
