MERGE_DIR   := dv/unit/merge
MERGE_TESTS := add_overlap add_disjoint add_empty add_saturate add_chan add_narrow add_wide_mult \
               add_dense gap_events gap_relu gap_dense gap_dense_odd gap_wide_mult \
               gap_few_words gap_few_words_stall gap_one_word gap_bank_clash gap_rate
MERGE_SEEDS := 1 2

.PHONY: unit-merge unit-merge-random

# $(call merge_run_all,LABEL,EXTRA): every case of every seed, each with its own log
define merge_run_all
	@for seed in $(MERGE_SEEDS); do \
	  $(PYTHON) $(MERGE_DIR)/gen.py --out $(BUILD)/merge/cases/$$seed --seed $$seed $(MERGE_TESTS) || exit 1; \
	done
	@pass=0; fail=0; \
	for seed in $(MERGE_SEEDS); do \
	  for t in $(MERGE_TESTS); do \
	    log=$(BUILD)/merge/$(1).$$t.$$seed.log; \
	    if ( $(call sim_run,$(MERGE_DIR)/merge.f,tb_merge,$$seed,$(UNIT_SIM_FLAGS) +DIR=$(BUILD)/merge/cases/$$seed/$$t $(2)) ) \
	         > $$log 2>&1 && grep -q "^PASS" $$log; then pass=$$((pass + 1)); \
	    else fail=$$((fail + 1)); echo "$(1): $$t seed $$seed failed, see $$log"; fi; \
	  done; \
	done; \
	echo "$(1): $$pass passed, $$fail failed"; \
	test $$fail -eq 0
endef

unit-merge:
	$(call merge_run_all,unit-merge,)

unit-merge-random:
	$(call merge_run_all,unit-merge-random,$(call sim_random_state,7,cmb_merge))
