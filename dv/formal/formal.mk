# FORMAL
# Every proof runs from dv/formal with its work folder under build/formal.
# A proof passes only when sby reports PASS, so a failed, undecided or
# broken run fails the target.

# The DMA read proof runs as tasks of one file, named file.task here. Each
# task checks one group of invariants against all of them one cycle before.
DMA_READ_TASKS := properties stages table issue pair order $(addprefix slot,0 1 2 3 4 5 6 7) \
	$(addprefix entry,0 1 2 3 4 5 6 7)
FORMAL_PROOFS := pra_rob pra_rob_order pra_rob_cover pra_jobq pra_ctx_store pra_whiten_rr_arb \
	pra_asort pra_asort_walk pra_asort_walk_lane $(addprefix pra_dma_read.,$(DMA_READ_TASKS)) \
	pra_dma_read_cover pra_dma_write
FORMAL_DIR := $(abspath $(BUILD))/formal
SBY ?= sby
# Wall-clock limit of one proof. The slowest DMA read task takes under three
# minutes on a lightly loaded machine, and one took more than 900 s at a load
# average of 35 on 8 cores, so the limit leaves room for a shared machine.
FORMAL_TIMEOUT ?= 1800

.PHONY: formal formal-clean
formal: formal-clean
	@$(MAKE) --no-print-directory -j$(JOBS) -k $(addprefix formal-,$(FORMAL_PROOFS)); \
	  failed=$$(grep -L PASS $(FORMAL_DIR)/*.status 2>/dev/null | wc -l); \
	  ran=$$(ls $(FORMAL_DIR)/*.status 2>/dev/null | wc -l); \
	  echo "formal: $$ran proofs, $$failed failed"; \
	  [ $$ran = $(words $(FORMAL_PROOFS)) ] && [ $$failed = 0 ]

formal-clean:
	@rm -f $(FORMAL_DIR)/*.status

formal-%: formal-clean
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); file=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); \
	if (cd dv/formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$* $$file.sby $$task) \
	    >$(FORMAL_DIR)/$*.log 2>&1 && grep -q "DONE (PASS" $(FORMAL_DIR)/$*.log; then \
	  echo PASS >$(FORMAL_DIR)/$*.status; \
	  echo "formal $*: PASS ($$(( $$(date +%s) - start )) s)"; \
	else \
	  echo FAIL >$(FORMAL_DIR)/$*.status; \
	  echo "formal $*: FAIL"; \
	  grep -E "summary|ERROR|error" $(FORMAL_DIR)/$*.log | head -20; \
	fi
