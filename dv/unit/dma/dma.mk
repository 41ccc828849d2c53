DMA_DIR        := dv/unit/dma
DMA_BUILD      = $(BUILD)/dma
DMA_TESTS      := fetch_4k outstanding density_row density_chan halo slices dr10 multicast overflow error stop_held wgt_stop_held rate \
                  reset pw_tile \
                  dense_load dense_zero dense_rate dense_stop_held dense_overflow dense_error dense_store dense_store_error dense_store_stop dense_store_starved \
                  dw_channels dw_skew dw_overflow dw_error dw_rate \
                  two_tiles dw_two_tiles dw_two_error dw_two_overflow dw_two_reset dw_stop_plain dw_stop_release dw_regions \
                  dw_region_full \
                  dw_region_overflow ahead dw_ring
DMA_PE2_TESTS  := multicast error
DMA_SEEDS      := 1 2
DMA_SOURCES    := $(shell cat rtl/dma.f) $(wildcard $(DMA_DIR)/*.sv) $(wildcard $(DMA_DIR)/*.f) \
                  rtl/chk/cmb_dma_chk.sv rtl/chk/cmb_dma_eload_chk.sv rtl/chk/cmb_dma_scatter_chk.sv rtl/chk/cmb_dma_scatter_bank_chk.sv dv/tb/cmb_axi_mem.sv \
                  dv/tb/cmb_axi_checker.sv
DMA_LINT_SRC   := rtl/cmb_pkg.sv rtl/if/cmb_axi_if.sv rtl/if/cmb_dma_ctl_if.sv rtl/if/cmb_ebank_if.sv \
                  rtl/if/cmb_wbank_if.sv rtl/if/cmb_seg_if.sv rtl/if/cmb_dense_if.sv \
                  rtl/if/cmb_merge_if.sv rtl/if/cmb_pebank_if.sv -f rtl/dma.f
PYTHON         ?= python3
VERILATOR      ?= verilator
SLANG          ?= slang

.PHONY: dma-test dma-cases dma-sim dma-verilator dma-lint dma-elab

dma-test: dma-sim dma-verilator

# Every case directory holds the DRAM image, the job script and the expected results.
dma-cases:
	@for seed in $(DMA_SEEDS); do \
	  $(PYTHON) $(DMA_DIR)/gen.py --out $(DMA_BUILD)/cases/$$seed --seed $$seed $(DMA_TESTS) && \
	  $(PYTHON) $(DMA_DIR)/gen.py --out $(DMA_BUILD)/cases_pe2/$$seed --seed $$seed --num-pe 2 \
	    $(DMA_PE2_TESTS) || exit 1; \
	done

# $(call dma_run_all,LABEL,COMMAND): COMMAND gets TOP, SEED and CASE in the environment
define dma_run_all
	@pass=0; fail=0; \
	for seed in $(DMA_SEEDS); do \
	  for run in $(foreach t,$(DMA_TESTS),tb_dma:cases:$(t)) $(foreach t,$(DMA_PE2_TESTS),tb_dma_pe2:cases_pe2:$(t)); do \
	    TOP=$${run%%:*}; rest=$${run#*:}; CASE=$(DMA_BUILD)/$${rest%%:*}/$$seed/$${rest#*:}; SEED=$$seed; \
	    log=$(DMA_BUILD)/$(1).$$TOP.$${rest#*:}.$$seed.log; \
	    if ( $(2) ) > $$log 2>&1; then pass=$$((pass + 1)); \
	    else fail=$$((fail + 1)); echo "$(1): $$TOP $${rest#*:} seed $$seed failed, see $$log"; fi; \
	  done; \
	done; \
	echo "$(1): $$pass passed, $$fail failed"; \
	test $$fail -eq 0
endef

# sim_run and elab_run come from tools/tools.mk, included ahead of this file.
dma-sim: dma-cases
	$(call dma_run_all,dma-sim,$(call sim_run,$(DMA_DIR)/dma.f,$$TOP,$$SEED,$(UNIT_SIM_FLAGS) +DIR=$$CASE))

$(DMA_BUILD)/vl/%: $(DMA_SOURCES) $(DMA_DIR)/dma.vlt
	@mkdir -p $(DMA_BUILD)/vl
	$(VERILATOR) --binary --timing --assert -Wall --timescale 1ns/1ps -j 0 $(DMA_DIR)/dma.vlt \
	  -f $(DMA_DIR)/dma.f --top-module $* -Mdir $(DMA_BUILD)/vl/obj_$* -o ../$*

dma-verilator: dma-cases $(DMA_BUILD)/vl/tb_dma $(DMA_BUILD)/vl/tb_dma_pe2
	$(call dma_run_all,dma-verilator,$(DMA_BUILD)/vl/$$TOP +verilator+seed+$$SEED +DIR=$$CASE)

dma-lint:
	$(VERILATOR) --lint-only -Wall $(DMA_DIR)/dma.vlt $(DMA_LINT_SRC) rtl/chk/cmb_fifo_chk.sv \
	  rtl/chk/cmb_dma_chk.sv rtl/chk/cmb_dma_eload_chk.sv rtl/chk/cmb_dma_scatter_chk.sv rtl/chk/cmb_dma_scatter_bank_chk.sv --top-module cmb_dma
	$(SLANG) --allow-toplevel-iface-ports $(DMA_LINT_SRC) rtl/chk/cmb_fifo_chk.sv rtl/chk/cmb_dma_chk.sv \
	  rtl/chk/cmb_dma_eload_chk.sv rtl/chk/cmb_dma_scatter_chk.sv rtl/chk/cmb_dma_scatter_bank_chk.sv --top cmb_dma

dma-elab:
	$(call elab_run,$(DMA_DIR)/dma_rtl.f,cmb_dma)
