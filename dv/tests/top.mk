# Top-level tests. Included by the Makefile, which defines PYTHON, BUILD, SEED,
# sim_run and sim_random_state.

TOP_DIR      := $(BUILD)/top
TOP_TB_F     := dv/tb/top_tb.f
TOP_MODEL    := dv/model/cmb_model.py dv/model/gen_cases.py
TOP_MEASURED := target_56x56
TOP_JOBS     ?= 4

# Cases that fail against the model, each listed in the README under Known issues.
TOP_KNOWN    :=

TOP_CASES := \
	conv3x3_s1_p1_relu \
	conv3x3_s1_p0_relu6 \
	conv3x3_s2_p1_carry \
	conv3x3_s2_p0_edges \
	conv3x3_two_groups \
	conv3x3_two_slices \
	conv5x5_passes \
	conv5x5_carry \
	conv7x7_passes \
	multistrip_bands \
	join2 \
	eventless_tile \
	forwarding_dense \
	padded_border \
	zero_chain \
	requant_saturation \
	dma_read_error \
	dma_write_error \
	desc_error_carry \
	desc_error_acc \
	desc_error_tile \
	desc_error_strip \
	ibuf_overflow \
	out_overflow \
	bad_opcode \
	barrier_wrap \
	interrupt_between \
	reset_mid_traffic \
	input_two_slices \
	wide_band_drop \
	param_error \
	abort_mid_layer \
	registers \
	$(addprefix random_conv_,1 2 3 4 5 6 7 8 9 10 11 12) \
	target_56x56

VERILATOR_TOP := $(TOP_DIR)/verilator/Vtb_top

.PHONY: top-model top-all top-regress top-verilator top-verilator-all $(addprefix top-,$(TOP_CASES))

# MODEL
top-model:
	$(PYTHON) dv/model/test_model.py

$(TOP_DIR)/cases/%/case.txt: $(TOP_MODEL)
	@mkdir -p $(TOP_DIR)/cases
	$(PYTHON) dv/model/gen_cases.py --out $(TOP_DIR)/cases $*

# SIMULATION
# A case passes only when the simulator exits 0 and the log has its PASS line.
define top_case_rule
top-$(1): $(TOP_DIR)/cases/$(1)/case.txt
	@echo "top $(1)"
	@rm -f $(TOP_DIR)/$(1).pass
	@$(call sim_run,$(TOP_TB_F),tb_top,$(SEED),+CASE=$(TOP_DIR)/cases/$(1) $(call sim_random_state,$(SEED),cmb_top)) \
		> $(TOP_DIR)/$(1).log 2>&1 || { tail -40 $(TOP_DIR)/$(1).log; echo "FAIL top-$(1)"; exit 1; }
	@grep -q "^PASS $(1)$$$$" $(TOP_DIR)/$(1).log || { tail -40 $(TOP_DIR)/$(1).log; echo "FAIL top-$(1): no PASS line"; exit 1; }
	@grep "^UTILIZATION\|^COUNTERS" $(TOP_DIR)/$(1).log || true
	$(if $(filter $(1),$(TOP_MEASURED)),@grep "^UTILIZATION" $(TOP_DIR)/$(1).log > $(TOP_DIR)/$(1).utilization \
		|| { echo "FAIL top-$(1): no utilization figure"; exit 1; })
	@touch $(TOP_DIR)/$(1).pass
endef

# The measured cases must print their figure, which is kept beside the logs.
$(foreach case,$(TOP_CASES),$(eval $(call top_case_rule,$(case))))

# Every case, in parallel, then one summary line. top-regress leaves out the
# known failures.
define top_summary
	@mkdir -p $(TOP_DIR)
	@rm -f $(foreach case,$(1),$(TOP_DIR)/$(case).pass)
	-@$(MAKE) --no-print-directory -k -j $(TOP_JOBS) $(addprefix top-,$(1))
	@passed=0; failed=0; failing=""; \
	for case in $(1); do \
		if [ -f $(TOP_DIR)/$$case.pass ]; then passed=$$((passed + 1)); \
		else failed=$$((failed + 1)); failing="$$failing $$case"; fi; \
	done; \
	[ -z "$$failing" ] || echo "failing:$$failing"; \
	echo "top: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
endef

top-all:
	$(call top_summary,$(TOP_CASES))

top-regress:
	$(call top_summary,$(filter-out $(TOP_KNOWN),$(TOP_CASES)))

# VERILATOR
# The same testbench built by Verilator, which later measures coverage.
$(VERILATOR_TOP): $(TOP_TB_F) dv/tb/tb_top.sv dv/tb/tb_top.vlt \
		$(filter %.sv %.v,$(shell cat rtl/top.f rtl/chk.f rtl/sim.f 2>/dev/null))
	@mkdir -p $(TOP_DIR)/verilator
	verilator --binary --timing --assert -Wall --timescale 1ns/1ps --x-initial unique --x-assign unique \
		-j 0 --top-module tb_top -Mdir $(TOP_DIR)/verilator $(wildcard rtl/lint.vlt) dv/tb/tb_top.vlt \
		-f $(TOP_TB_F) > $(TOP_DIR)/verilator.log 2>&1 || { tail -40 $(TOP_DIR)/verilator.log; exit 1; }

top-verilator: $(VERILATOR_TOP)

top-verilator-all: $(VERILATOR_TOP) $(foreach case,$(TOP_CASES),$(TOP_DIR)/cases/$(case)/case.txt)
	@passed=0; failed=0; failing=""; \
	for case in $(TOP_CASES); do \
		log=$(TOP_DIR)/verilator-$$case.log; \
		if $(VERILATOR_TOP) +CASE=$(TOP_DIR)/cases/$$case +verilator+seed+$(SEED) +verilator+rand+reset+2 \
			+verilator+error+limit+100 > $$log 2>&1 && grep -q "^PASS $$case$$" $$log; \
		then passed=$$((passed + 1)); else failed=$$((failed + 1)); failing="$$failing $$case"; fi; \
	done; \
	[ -z "$$failing" ] || echo "failing:$$failing"; \
	echo "top-verilator: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
