# Top-level tests. Included by the Makefile, which defines PYTHON, BUILD, SEED,
# sim_run and sim_random_state.

TOP_DIR      := $(BUILD)/top
TOP_TB_F     := dv/tb/top_tb.f
TOP_MODEL    := dv/model/cmb_model.py dv/model/gen_cases.py dv/model/gen_cases_more.py dv/model/gen_cases_dw.py \
		dv/model/gen_cases_st.py dv/model/gen_cases_pf.py dv/model/gen_cases_int4.py dv/model/gen_cases_ho.py \
		dv/model/gen_cases_lsb.py dv/model/gen_cases_net.py dv/model/gen_cases_err.py dv/model/cmb_reads.py
TOP_MEASURED := target_56x56 target_pw_64x160 target_dw target_dw_s2 target_dw_c16 target_reads_strips \
		pf_target_56x56_chain pf_target_pw_64x160_chain target_dw_c256 time_dw_c960 target_ingest target_merge \
		target_network
TOP_JOBS     ?= $(shell nproc)

# Known cases that fail in the testbench itself, not only on a measured target. Coverage leaves them out,
# because a failing run fails its report.
TOP_FAILING  :=

# Cases that fail against the model, an assertion or their target, each listed in the README under
# Known issues.
TOP_KNOWN    := target_dw_c256 $(TOP_FAILING)

# Cases run a second time four-state from X, as x_<case>, so that the known-value assertions act.
TOP_X_CASES  := conv3x3_s1_p1_relu pw_e3_g5 dw_c32_s1_carry random_fc_1 merge_gap_events dense_rgb \
		reset_mid_traffic pw_reset_mid_traffic dma_read_error

# Cases left out of top-regress and coverage for their run time alone, run by top-long and each by its
# own target for the README. The benchmark network's full frame takes about an hour in the coverage
# build, and the five other cases are among the longest measured targets. The 3x3 and 1x1 utilization targets
# (target_56x56, target_pw_64x160) are about as long but stay in top-regress, so that the test command
# fails when either figure misses.
TOP_LONG     := target_network pf_target_56x56_chain target_merge target_reads_strips \
		pf_target_pw_64x160_chain target_ingest

# The longest cases of the last runs, longest first, after the two utilization targets. They start ahead
# of the others in the simulator and in coverage, so that a phase does not end on one long case.
TOP_FIRST    := target_56x56 target_pw_64x160 target_network $(addprefix random_setting_,1 2 3 4 5 6 7 8) \
		pf_target_56x56_chain st_conv_256 int4_dw_random_1 target_merge int4_dw_random_3 network_smoke \
		target_reads_strips int4_dw_random_4 ahead_conv_halo_strips st_abort_mid_layer \
		pf_target_pw_64x160_chain st_param_error target_ingest ahead_chain_conv \
		dw_random_8 int4_dw_random_2 dw_random_again ho_dw_int4 dw_random_2 ahead_chain_skip \
		reset_compute time_dw_c960 x_pw_reset_mid_traffic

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
	abort_halted \
	abort_idle \
	cmd_descriptor_slverr \
	cmd_slot_decerr \
	ptr_read_decerr \
	ptr_write_slverr \
	pf_bad_opcode \
	abort_fetch \
	abort_compute \
	reset_fetch \
	reset_compute \
	reset_idle_halted \
	registers \
	$(addprefix random_conv_,1 2 3 4 5 6 7 8 9 10 11 12) \
	target_56x56 \
	pw_s1 \
	pw_s2 \
	pw_e1_g16 \
	pw_e1_g3 \
	pw_e2_g7 \
	pw_e3_g5 \
	pw_e3_g2 \
	pw_e4_g4 \
	pw_e4_g1 \
	pw_slices \
	pw_wide_1280 \
	$(addprefix random_pw_,1 2 3 4 5 6 7 8) \
	fc_unequal \
	fc_scales \
	fc_chan_major \
	$(addprefix random_fc_,1 2 3 4 5 6) \
	int4_conv \
	int4_pw \
	int4_pw_s2 \
	pw_dma_error \
	pw_reset_mid_traffic \
	conv_then_pw \
	desc_error_pw_groups \
	desc_error_pw_acc \
	desc_error_fc_int4 \
	desc_error_fc_pointers \
	desc_error_dw_words \
	target_pw_64x160 \
	pool_max2x2_conv \
	pool_avg2x2_conv \
	pool_avg2x2_signed \
	pool_max2x2_carry \
	pool_max3x3_conv \
	pool_max3x3_negative \
	pool_avg3x3_conv \
	pool_avg3x3_stride2 \
	pool_max2x2_pw_e1 \
	pool_avg3x3_pw_e1 \
	pool_max3x3_pw_e1 \
	pool_max3x3_pw_strips \
	pool_max2x2_pw_e3 \
	pool_avg2x2_pw_e3 \
	pool_eventless_bias \
	$(addprefix pool_random_,1 2 3 4 5 6 7 8) \
	$(addprefix random_setting_,1 2 3 4 5 6 7 8) \
	desc_error_pool_odd \
	desc_error_pool3x3_pw_e3 \
	desc_error_chan_major_e2 \
	desc_error_carry_pool3x3 \
	chan_major_slices \
	chan_major_chain \
	chan_major_pw \
	dense_rgb \
	dense_gray \
	dense_padded_channels \
	dense_zero_tile \
	dense_ibuf_overflow \
	dense_overflow_bank_wait \
	dense_one_bank \
	merge_add_relu \
	merge_add_saturate \
	merge_add_relu6 \
	merge_add_empty \
	merge_add_both_empty \
	merge_add_narrow_strip \
	merge_gap_events \
	merge_gap_dense \
	merge_gap_chan_major \
	desc_error_merge \
	merge_out_overflow \
	merge_ibuf_overflow \
	dma_error_dense_load \
	dma_error_dense_store \
	dma_error_merge \
	dma_error_merge_write \
	reset_merge_traffic \
	abort_merge \
	abort_gap_dense_backpressure \
	target_ingest \
	target_merge \
	$(addprefix merge_random_,1 2 3 4 5 6) \
	dw_c16_s1 \
	dw_c32_s1_carry \
	dw_c64_s2 \
	dw_c64_s2_carry \
	dw_c960_s1 \
	dw_c960_s2 \
	dw_multistrip_halo \
	dw_join2_carry \
	dw_wide_band_halo_s2 \
	dw_padded_border \
	dw_pad2_edges \
	dw_s2_p0_edges \
	dw_s2_carry_drops \
	dw_eventless_tile \
	dw_forwarding \
	dw_chan_major \
	dw_run_ahead_carry \
	dw_run_ahead_halo \
	dw_pool_max2x2 \
	dw_pool_avg2x2_carry \
	dw_pool_max3x3 \
	dw_pool_avg3x3 \
	dw_bank_full \
	dw_bank_overflow \
	dw_desc_error_ring \
	dw_desc_error_acc \
	dw_desc_error_kernel \
	dw_desc_error_int4 \
	dw_desc_error_dense \
	dw_desc_error_channels \
	dw_param_error \
	dw_out_overflow \
	dw_dma_read_error \
	dw_dma_write_error \
	dw_reset_mid_traffic \
	dw_abort_mid_layer \
	dw_between_pw_conv \
	dw_after_dw \
	dw_c1200_s1 \
	dw_c1200_s2 \
	dw_region_overflow \
	dw_narrow_list_join \
	dw_narrow_list_carry \
	dw_counter_after_pool \
	$(addprefix dw_random_,1 2 3 4 5 6 7 8) \
	dw_random_again \
	target_dw \
	target_dw_s2 \
	target_dw_c16 \
	target_dw_c256 \
	time_dw_c960 \
	st_conv_256 \
	st_pw_320_1280 \
	$(addprefix st_random_,1 2 3) \
	st_pool_max3x3 \
	st_pool_avg2x2_pw \
	st_dense \
	st_then_resident \
	st_error_weights \
	st_one_block \
	st_abort_mid_layer \
	st_param_error \
	desc_error_st_mode_dw \
	desc_error_st_mode_fc \
	desc_error_st_carry \
	desc_error_st_no_channels \
	desc_error_st_int4_odd \
	desc_error_st_short \
	desc_error_st_extra_block \
	pf_chain_modes \
	pf_chain_same_sub \
	pf_weight_error \
	pf_desc_error \
	pf_desc_error_mode \
	pf_desc_error_shape \
	pf_desc_error_tile \
	pf_desc_error_carry \
	pf_desc_error_strip \
	pf_desc_error_weights \
	pf_desc_error_buffer \
	pf_desc_error_order \
	pf_desc_error_groups \
	pf_slot_error \
	pf_descriptor_read_error \
	pf_abort \
	pf_disable \
	pf_barrier \
	pf_interrupt \
	target_reads_strips \
	pf_target_56x56_chain \
	int4_dw_s1 \
	int4_dw_s2 \
	int4_dw_s2_pool \
	int4_dw_desc_error_dense \
	$(addprefix int4_dw_random_,1 2 3 4) \
	int4_fc_unequal \
	int4_fc_wide \
	int4_fc_desc_error_neurons \
	$(addprefix int4_fc_random_,1 2 3 4) \
	int4_ring_mixed \
	ho_conv \
	ho_pw \
	ho_dw \
	ho_fc \
	ho_dw_int4 \
	ho_fc_int4 \
	lsb_conv \
	lsb_int4_conv \
	lsb_pw \
	lsb_dw \
	lsb_int4_dw \
	lsb_fc \
	lsb_int4_fc \
	lsb_pool_max2x2 \
	lsb_pool_avg2x2_pw \
	lsb_merge \
	lsb_int4_pw \
	lsb_st_conv \
	lsb_pool_max3x3_dw \
	pf_target_pw_64x160_chain \
	network_smoke \
	target_network

# DEPTHWISE TARGET ON OTHER LAYERS
# The depthwise bound on a layer with dense outputs, on one with 70 % of its outputs nonzero and on two layers
# of 16 channels with stride 2, each with an output ring of two output rows of a slice. Each log also notes the
# layer's floors on the read and write ports.
TOP_DW_LAYERS := target_dw_dense target_dw_p30 target_dw_c16_s2 target_dw_84_c16_s2
TOP_CASES     += $(TOP_DW_LAYERS)
TOP_MEASURED  += $(TOP_DW_LAYERS)

# All four miss their bound. The dense layer must write more beats than its bound allows, and the 56x56 layer at
# stride 2 must read more.
TOP_KNOWN     += $(TOP_DW_LAYERS)

# POINTER READ-AHEAD
# Chains over stale pointer tables, tile shapes, errors and aborts with pointer reads in flight, and the
# activation read ratio of DW layers of several strips.
TOP_MODEL    += dv/model/gen_cases_ahead.py
TOP_AHEAD    := ahead_chain_dw ahead_chain_conv ahead_chain_pw ahead_chain_merge ahead_chain_skip \
		ahead_chain_dw_slices ahead_dw_empty_tiles ahead_dw_chan_major_join ahead_dw_two_slices \
		ahead_dw_one_slice_rows ahead_conv_halo_strips ahead_pw_strips_chan_major ahead_ptr_error_late_tile \
		ahead_ptr_error_strip_start ahead_ptr_error_dw_strip_start ahead_ptr_error_in_flight \
		ahead_packet_error_strip_end ahead_overflow_late_tile ahead_abort_dw_strips ahead_error_then_chain \
		ahead_abort_table_rewrite ahead_error_table_rewrite ahead_reads_dw_strips ahead_reads_dw_s2
TOP_CASES    += $(TOP_AHEAD)
TOP_MEASURED += ahead_reads_dw_strips ahead_reads_dw_s2
TOP_AHEAD_PE2 := pe2_ahead_chain_dw pe2_ahead_chain_conv pe2_ahead_dw_slices pe2_ahead_dw_empty_tiles \
		pe2_ahead_ptr_error pe2_ahead_abort_table_rewrite

# CARRY RELEASE
# Carry tiling with updates into a half while the tile before it is fired: dense carry rows or dense first
# rows, tile heights 3 to 30, both strides, 2x2 pooling, slow and fast fires, INT4, eventless tiles and chains.
TOP_MODEL            += dv/model/gen_cases_carry.py
TOP_CARRY_CASES      := carry_s1_late_h3 carry_s1_late_h6 carry_s1_late_h9 carry_s1_early_h9 carry_s1_early_h3 \
			carry_s1_p0_late_h6 carry_s1_h12_short carry_s1_h15_short carry_s1_h30_tall carry_s2_p0_late_h3 \
			carry_s2_late_h6 carry_s2_h9_strips carry_s2_early_h6 carry_pool_max2x2_h6 carry_pool_avg2x2_h12 \
			carry_pool_avg2x2_h6_early carry_slow_fire_c576 carry_slow_fire_c128_h9 carry_fast_fire_c16 \
			carry_int4_h6 carry_int4_s2_h9 carry_eventless_between carry_one_tile carry_chain \
			carry_run_ahead_h6 carry_conv5x5_late_h6 carry_conv7x7_late_h9 carry_layers_three \
			carry_pool_max2x2_odd_strips
TOP_CARRY_PE2_CASES  := pe2_carry_s1_late_h9 pe2_carry_s1_early_h6 pe2_carry_s2_p0_late_h6 \
			pe2_carry_pool_avg2x2_h6 pe2_carry_pool_max2x2_h12 pe2_carry_slow_fire_c72 \
			pe2_carry_eventless_between pe2_carry_int4_h9 pe2_carry_h15_short pe2_carry_pool_avg2x2_odd_strips
TOP_CASES            += $(TOP_CARRY_CASES)
TOP_X_CASES          += carry_s1_late_h9
TOP_RELEASE_CASES    := carry_abort_in_release carry_error_in_release carry_write_error_in_release
TOP_CASES            += $(TOP_RELEASE_CASES)
TOP_CARRY_PE2_CASES  += pe2_carry_abort_in_release pe2_carry_error_in_release pe2_carry_write_error_in_release

.PHONY: top-model-carry
top-model: top-model-carry
top-model-carry:
	$(PYTHON) dv/model/test_model_carry.py

# PORT-LEVEL FAULTS
# Scratchpad reads held until granted in global average pooling and in an FC layer whose parameters still
# load, a reset of one cycle under traffic, strip checks on the halos a layer loads, and the registered irq.
TOP_MODEL      += dv/model/gen_cases_port.py
TOP_PORT_CASES := gap_dense_hold gap_events_hold int4_fc_param_load int4_fc_param_load_dense reset_one_cycle \
		  conv5x5_p0_band3 conv7x7_p0_band3 conv3x3_p1_band0 desc_error_strip_left desc_error_strip_right \
		  irq_registered
TOP_CASES      += $(TOP_PORT_CASES)

VERILATOR_TOP := $(TOP_DIR)/verilator/Vtb_top

.PHONY: top-model top-all top-regress top-long top-verilator top-verilator-all $(addprefix top-,$(TOP_CASES)) \
	$(addprefix top-x_,$(TOP_X_CASES))

# MODEL
top-model:
	$(PYTHON) dv/model/test_model.py
	$(PYTHON) dv/model/test_model_more.py
	$(PYTHON) dv/model/test_model_st.py
	$(PYTHON) dv/model/test_model_int4.py
	$(PYTHON) dv/model/test_model_lsb.py

$(TOP_DIR)/cases/%/case.txt: $(TOP_MODEL)
	@mkdir -p $(TOP_DIR)/cases
	$(PYTHON) dv/model/gen_cases.py --out $(TOP_DIR)/cases $*

# SIMULATION
# Options of a run: 16 PEs from random state, the same four-state from X (x_<case>), or 2 PEs.
top_options     = +CASE=$(TOP_DIR)/cases/$(1) $(call sim_random_state,$(SEED),cmb_top)
top_x_options   = +CASE=$(TOP_DIR)/cases/$(1)
top_pe2_options = -GNUM_PE_P=2 $(call top_options,$(1))

# $(call top_checks,RUN,CASE): the checks of a run's log once the simulator has exited 0. The log
# must have the case's PASS line, and a measured case must print its figure, which is kept beside
# the logs, and fails when the figure misses its target.
define top_checks
@grep -q "^PASS $(2)$$" $(TOP_DIR)/$(1).log || { tail -40 $(TOP_DIR)/$(1).log; echo "FAIL top-$(1): no PASS line"; exit 1; }
@grep "^UTILIZATION\|^ACT_READS\|^RATE\|^PREFETCH\|^COUNTERS" $(TOP_DIR)/$(1).log || true
$(if $(filter $(1),$(TOP_MEASURED)),@grep "^UTILIZATION\|^ACT_READS\|^RATE" $(TOP_DIR)/$(1).log > $(TOP_DIR)/$(1).utilization \
	|| { echo "FAIL top-$(1): no measured figure"; exit 1; })
$(if $(filter $(1),$(TOP_MEASURED)),@! grep -q "^UTILIZATION .* misses \|^ACT_READS .* misses \|^RATE .* misses " $(TOP_DIR)/$(1).log \
	|| { echo "FAIL top-$(1): target missed"; exit 1; })
@touch $(TOP_DIR)/$(1).pass
endef

# A case passes only when the simulator exits 0 and the log passes top_checks.
define top_case_rule
top-$(1): $(TOP_DIR)/cases/$(1)/case.txt
	@echo "top $(1)"
	@rm -f $(TOP_DIR)/$(1).pass
	@$(call sim_run,$(TOP_TB_F),tb_top,$(SEED),$(call top_options,$(1))) \
		> $(TOP_DIR)/$(1).log 2>&1 || { tail -40 $(TOP_DIR)/$(1).log; echo "FAIL top-$(1)"; exit 1; }
	$$(call top_checks,$(1),$(1))
endef

$(foreach case,$(TOP_CASES),$(eval $(call top_case_rule,$(case))))

# Without the random start state every register begins at X, and only rst_n may make it known.
define top_x_case_rule
top-x_$(1): $(TOP_DIR)/cases/$(1)/case.txt
	@echo "top x_$(1)"
	@rm -f $(TOP_DIR)/x_$(1).pass
	@$(call sim_run,$(TOP_TB_F),tb_top,$(SEED),$(call top_x_options,$(1))) \
		> $(TOP_DIR)/x_$(1).log 2>&1 || { tail -40 $(TOP_DIR)/x_$(1).log; echo "FAIL top-x_$(1)"; exit 1; }
	$$(call top_checks,x_$(1),$(1))
endef

$(foreach case,$(TOP_X_CASES),$(eval $(call top_x_case_rule,$(case))))

# Every case runs as a row of a simulator batch, which builds the testbench once for each set of
# options in it, and top-row-<case> then applies the checks of the single run to the row's log and
# exit status. A batch runs its rows one at a time, so it takes one job of make like a single run.
# The cases are dealt round the batches in turn, those of TOP_FIRST first, so that the longest
# open the batches. A row that runs past TOP_ROW_TIMEOUT seconds fails its case. One summary line follows.
# top-regress leaves out the known failures and the long cases.
TOP_BATCH_ROWS  ?= 12
TOP_ROW_TIMEOUT ?= 3600
TOP_BATCH_DIR   := $(TOP_DIR)/batch

top_row_options = $(if $(filter x_%,$(1)),$(call top_x_options,$(1:x_%=%)),$(if $(filter pe2_%,$(1)),$(call top_pe2_options,$(1)),$(call top_options,$(1))))
top_order       = $(filter $(1),$(TOP_FIRST)) $(filter-out $(TOP_FIRST),$(1))

top-batch-%:
	@$(call sim_batch,$(TOP_TB_F),tb_top,$(SEED),$(TOP_BATCH_DIR)/$*.lanes,$(TOP_BATCH_DIR)/$*.names,$(TOP_BATCH_DIR)/$*,$(TOP_DIR),$(TOP_ROW_TIMEOUT))

top-row-%:
	@test "$$(cat $(TOP_DIR)/$*.status 2>/dev/null)" = 0 || { tail -40 $(TOP_DIR)/$*.log; echo "FAIL top-$*"; exit 1; }
	$(call top_checks,$*,$(*:x_%=%))

.PHONY: top-case-files
top-case-files: $(TOP_CASE_FILES)
	@:

# $(call top_summary,CASES) in the recipe of target $@, whose batches are named after it
define top_summary
	@mkdir -p $(TOP_BATCH_DIR)
	@rm -rf $(foreach case,$(1),$(TOP_DIR)/$(case).pass $(TOP_DIR)/$(case).status $(TOP_DIR)/$(case).log) \
		$(TOP_BATCH_DIR)/$@-*
	-@$(MAKE) --no-print-directory -k $(call sub_jobs,$(TOP_JOBS)) top-case-files \
		TOP_CASE_FILES="$(sort $(foreach case,$(1),$(TOP_DIR)/cases/$(case:x_%=%)/case.txt))"
	@printf '%s\n' $(call top_order,$(1)) > $(TOP_BATCH_DIR)/$@.names
	@printf '%s\n' $(foreach case,$(call top_order,$(1)),'$(call top_row_options,$(case))') > $(TOP_BATCH_DIR)/$@.lanes
	@batches=$$(( ($(words $(1)) + $(TOP_BATCH_ROWS) - 1) / $(TOP_BATCH_ROWS) )); \
	for kind in names lanes; do \
		awk -v batches=$$batches -v prefix=$(TOP_BATCH_DIR)/$@- -v kind=$$kind \
			'{ print > (prefix sprintf("%03d", (NR - 1) % batches) "." kind) }' $(TOP_BATCH_DIR)/$@.$$kind; \
	done; \
	echo "top: $(words $(1)) cases in $$batches batches, logs in $(TOP_BATCH_DIR)"
	-@$(MAKE) --no-print-directory -k $(call sub_jobs,$(TOP_JOBS)) \
		$$(cd $(TOP_BATCH_DIR) && ls $@-*.names | sed 's/^/top-batch-/; s/\.names$$//')
	-@$(MAKE) --no-print-directory -k $(call sub_jobs,$(TOP_JOBS)) $(addprefix top-row-,$(1))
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
	$(call top_summary,$(TOP_CASES) $(addprefix x_,$(TOP_X_CASES)))

top-regress:
	$(call top_summary,$(filter-out $(TOP_KNOWN) $(TOP_LONG),$(TOP_CASES) $(addprefix x_,$(TOP_X_CASES))))

top-long:
	$(call top_summary,$(filter-out $(TOP_KNOWN),$(TOP_LONG)))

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

# REDUCED ARRAY
# Cases that the model writes for 2 PEs, run on the testbench built at that size. They stay out of
# TOP_CASES, whose other users build 16 PEs.
TOP_PE2_CASES := pe2_dw_s1_carry pe2_dw_s2_carry pe2_dw_halo_strips pe2_dw_slices pe2_dw_pool_max2x2 \
		pe2_dw_pool_avg3x3 pe2_int4_dw_s1 pe2_conv pe2_pw pe2_fc pe2_merge pe2_fc_20 pe2_fc_150 \
		pe2_int4_fc pe2_fc_2016 pe2_desc_error_fc_shape pe2_desc_error_groups pe2_desc_error_dw_words
TOP_PE2_CASES += $(TOP_AHEAD_PE2)
TOP_PE2_CASES += $(TOP_CARRY_PE2_CASES)

.PRECIOUS: $(TOP_DIR)/cases/pe2_%/case.txt
$(TOP_DIR)/cases/pe2_%/case.txt: $(TOP_MODEL) dv/model/gen_cases_pe2.py
	@mkdir -p $(TOP_DIR)/cases
	$(PYTHON) dv/model/gen_cases_pe2.py --out $(TOP_DIR)/cases pe2_$*

top-pe2_%: $(TOP_DIR)/cases/pe2_%/case.txt
	@echo "top pe2_$*"
	@rm -f $(TOP_DIR)/pe2_$*.pass
	@$(call sim_run,$(TOP_TB_F),tb_top,$(SEED),$(call top_pe2_options,pe2_$*)) > $(TOP_DIR)/pe2_$*.log 2>&1 \
		|| { tail -40 $(TOP_DIR)/pe2_$*.log; echo "FAIL top-pe2_$*"; exit 1; }
	$(call top_checks,pe2_$*,pe2_$*)

.PHONY: top-pe2
top-pe2:
	$(call top_summary,$(filter-out $(TOP_KNOWN),$(TOP_PE2_CASES)))

top: top-pe2
