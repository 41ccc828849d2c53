FORMAL_DIR     := dv/formal
FORMAL_BUILD    = $(BUILD)/formal
FORMAL_TIMEOUT ?= 240
SBY            ?= sby

FORMAL_PROOFS  := fifo fifo_pow2 rr_arb acc_slice acc_slice_full hazard hazard_issue hazard_issue_dw apb dma_rd \
                  dma_burst dma_burst_run32 dma_dense_wr dma_store_wr dma_dense_wr_aw_held

# Proofs that find a fault not yet fixed in the RTL
FORMAL_KNOWN   :=

# Proofs that need longer than FORMAL_TIMEOUT, each with its own limit in seconds
FORMAL_TIMEOUT_hazard_issue_dw := 900

# Sizes at which each proof runs, printed with its result
FORMAL_SIZE_fifo := WIDTH 4, DEPTH 3
FORMAL_SIZE_fifo_pow2 := WIDTH 4, DEPTH 4
FORMAL_SIZE_rr_arb := 5 requesters
FORMAL_SIZE_acc_slice := DEPTH 3
FORMAL_SIZE_acc_slice_full := DEPTH 28
FORMAL_SIZE_hazard := NUM_PE 2
FORMAL_SIZE_hazard_issue := NUM_PE 2, CONV, FC and PW pipelines
FORMAL_SIZE_hazard_issue_dw := NUM_PE 2, depthwise streams, one slice, tiles of up to 6 x 6 outputs, event words and load ends left free
FORMAL_SIZE_apb := full register map
FORMAL_SIZE_dma_rd := 5 read channels, 16 bursts
FORMAL_SIZE_dma_burst := RUN_W 6
FORMAL_SIZE_dma_burst_run32 := RUN_W 32
FORMAL_SIZE_dma_dense_wr := 16 bursts
FORMAL_SIZE_dma_store_wr := 4 bursts, 2 job slots
FORMAL_SIZE_dma_dense_wr_aw_held := 16 bursts

.PHONY: formal formal-all $(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_KNOWN))

# The test command runs the proofs too.
test: formal

formal: phase-begin-formal $(addprefix formal-,$(FORMAL_PROOFS))
	@echo "PASS formal: $(words $(FORMAL_PROOFS)) proofs"
	$(call phase,formal,end)

formal-all: formal $(addprefix formal-,$(FORMAL_KNOWN))

# A proof passes only when the solver says PASS. A failure, an undecided induction, an error or
# the time limit fails the target.
$(addprefix formal-,$(FORMAL_PROOFS) $(FORMAL_KNOWN)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$*
	@start=$$(date +%s); \
	timeout $(or $(FORMAL_TIMEOUT_$*),$(FORMAL_TIMEOUT)) $(SBY) -f -d $(FORMAL_BUILD)/$* $(FORMAL_DIR)/$*.sby \
	  > $(FORMAL_BUILD)/$*.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -ne 0 ] || ! grep -q "DONE (PASS, rc=0)" $(FORMAL_BUILD)/$*.log; then \
	  tail -20 $(FORMAL_BUILD)/$*.log; \
	  echo "FAIL formal-$* ($(FORMAL_SIZE_$*)) after $${seconds} s, log in $(FORMAL_BUILD)/$*.log"; \
	  exit 1; \
	fi; \
	if grep -q "successful proof by k-induction" $(FORMAL_BUILD)/$*.log; then \
	  result="full proof by k-induction, depth $$(sed -n 's/^depth *//p' $(FORMAL_DIR)/$*.sby)"; \
	elif grep -q "(abc pdr) returned PASS" $(FORMAL_BUILD)/$*.log; then \
	  result="full proof by pdr"; \
	else \
	  result="bounded to depth $$(sed -n 's/^depth *//p' $(FORMAL_DIR)/$*.sby), no full proof"; \
	fi; \
	echo "PASS formal-$* ($(FORMAL_SIZE_$*)): $$result, $${seconds} s"
