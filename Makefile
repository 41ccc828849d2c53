include tools/tools.mk

PYTHON  ?= python3
BUILD   ?= build
SEED    ?= 1

RTL_F   := rtl/top.f
SIM_F   := rtl/sim.f
MACROS  := $(shell cat $(SIM_F))
TOP     := cmb_top

.DEFAULT_GOAL := all

# JOBS
# A make under this one shares the caller's job slots when the caller was given -j, and takes its
# own count of jobs otherwise.
sub_jobs = $(if $(findstring --jobserver,$(MAKEFLAGS)),,-j $(1))

# PHASES
# The parts of the test command note when they begin and end, and .ci/run prints the times.
PHASES  = $(BUILD)/phases.txt
phase   = @mkdir -p $(BUILD) && echo "$(1) $(2) $$(date +%s)" >> $(PHASES)

phase-begin-%:
	$(call phase,$*,begin)

include dv/unit/dma/dma.mk
include dv/unit/merge/merge.mk
include dv/tests/top.mk
include dv/coverage/coverage.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk

.PHONY: all lint lint-verilator lint-slang elab test unit model top clean

all: lint elab test

# LINT
lint: phase-begin-lint lint-verilator lint-slang
	$(call phase,lint,end)

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -f $(SIM_F) -f $(RTL_F)
	verilator --lint-only -Wall --top-module $(TOP) -GNUM_PE_P=2 rtl/lint.vlt -f $(SIM_F) -f $(RTL_F)

lint-slang:
	slang --quiet --top $(TOP) -f $(SIM_F) -f $(RTL_F)
	slang --quiet --top $(TOP) -GNUM_PE_P=2 -f $(SIM_F) -f $(RTL_F)

# ELABORATION
elab:
	$(call phase,elab,begin)
	$(call elab_run,$(RTL_F),$(TOP),$(MACROS))
	$(call phase,elab,end)

# TESTS
# A test passes only when the simulator exits 0 and its log ends with a PASS line. A unit test
# ends at its UNIT_ERROR_LIMIT-th error, because a checker that fails once usually fails in every
# cycle after.
UNIT_ERROR_LIMIT := 20
UNIT_SIM_FLAGS    = $(call sim_error_limit,$(UNIT_ERROR_LIMIT))

define run_test
	@mkdir -p $(BUILD)/test
	@echo "test $(1)"
	@$(call sim_run,$(2),$(3),$(SEED),$(UNIT_SIM_FLAGS) $(4)) > $(BUILD)/test/$(1).log 2>&1 || { tail -40 $(BUILD)/test/$(1).log; echo "FAIL $(1)"; exit 1; }
	@grep -q "^PASS" $(BUILD)/test/$(1).log || { tail -40 $(BUILD)/test/$(1).log; echo "FAIL $(1): no PASS line"; exit 1; }
endef

UNIT_TESTS := unit-bfm unit-spad unit-spad-pe2 unit-spad-random unit-store \
              unit-cmdproc unit-cmdproc-random unit-dma \
              unit-acc unit-acc-pe2 unit-acc-small unit-acc-random unit-acc-stream unit-acc-stream-pe2 \
              unit-wstage unit-wstage-pe2 \
              unit-fire unit-fire-pe2 unit-fire-random \
              unit-dispatch unit-dispatch-pe2 unit-dispatch-random \
              unit-dispatch-dw unit-dispatch-dw-pe2 unit-dispatch-dw-random \
              unit-merge unit-merge-random unit-ingest unit-ingest-random

test: phase-begin-test unit model top
	$(call phase,test,end)

unit: phase-begin-unit $(UNIT_TESTS)
	$(call phase,unit,end)

# Both merge targets write the same case folders, so under make -j they take turns.
unit-merge-random: | unit-merge

unit-bfm:
	@mkdir -p $(BUILD)/bfm
	$(call run_test,$@,dv/tb/bfm.f,tb_bfm_selftest,+BFM_SCRATCH=$(BUILD)/bfm)

unit-spad:
	$(call run_test,$@,dv/unit/spad/spad.f,tb_spad,)

unit-spad-pe2:
	$(call run_test,$@,dv/unit/spad/spad.f,tb_spad,-GNUM_PE=2)

unit-spad-random:
	$(call run_test,$@,dv/unit/spad/spad.f,tb_spad,$(call sim_random_state,5,cmb_spad))

unit-cmdproc:
	$(call run_test,$@,dv/unit/cmdproc/cmdproc.f,tb_cmdproc,)

unit-cmdproc-random:
	$(call run_test,$@,dv/unit/cmdproc/cmdproc.f,tb_cmdproc,$(call sim_random_state,5,cmb_cmdproc))

# Scripted unit tests get the simulator command as a template.
SIM_TEMPLATE   = SIM_RUN='$(call sim_run,{files},{top},{seed},$(UNIT_SIM_FLAGS))' SIM_RANDOM_STATE='$(call sim_random_state,{seed},{module})'

unit-dma: dma-sim

unit-acc:
	$(call run_test,$@,dv/unit/acc/acc.f,cmb_acc_tb,)

unit-acc-pe2:
	$(call run_test,$@,dv/unit/acc/acc.f,cmb_acc_tb,-GNUM_PE=2)

unit-acc-small:
	$(call run_test,$@,dv/unit/acc/acc.f,cmb_acc_tb,-GNUM_PE=2 -GACC_DEPTH=4)

unit-acc-random:
	$(call run_test,$@,dv/unit/acc/acc.f,cmb_acc_tb,-GNUM_PE=2 $(call sim_random_state,5,cmb_pe_array))

unit-acc-stream:
	$(call run_test,$@,dv/unit/acc/acc.f,cmb_stream_tb,)

unit-acc-stream-pe2:
	$(call run_test,$@,dv/unit/acc/acc.f,cmb_stream_tb,-GNUM_PE=2)

unit-wstage:
	$(call run_test,$@,dv/unit/acc/acc.f,cmb_wstage_tb,)

unit-wstage-pe2:
	$(call run_test,$@,dv/unit/acc/acc.f,cmb_wstage_tb,-GNUM_PE=2)

unit-fire:
	$(call run_test,$@,dv/unit/fire/fire.f,tb_fire,)

unit-fire-pe2:
	$(call run_test,$@,dv/unit/fire/fire.f,tb_fire,-GNUM_PE=2)

unit-fire-random:
	$(call run_test,$@,dv/unit/fire/fire.f,tb_fire,$(call sim_random_state,11,cmb_fire))

unit-dispatch:
	$(call run_test,$@,dv/unit/dispatch/dispatch.f,cmb_dispatch_tb,)

unit-dispatch-pe2:
	$(call run_test,$@,dv/unit/dispatch/dispatch.f,cmb_dispatch_tb,-GNUM_PE=2)

unit-dispatch-random:
	$(call run_test,$@,dv/unit/dispatch/dispatch.f,cmb_dispatch_tb,$(call sim_random_state,3,cmb_dispatch))

unit-dispatch-dw:
	$(call run_test,$@,dv/unit/dispatch/dispatch_dw.f,cmb_dispatch_dw_tb,)

unit-dispatch-dw-pe2:
	$(call run_test,$@,dv/unit/dispatch/dispatch_dw.f,cmb_dispatch_dw_tb,-GNUM_PE=2)

unit-dispatch-dw-random:
	$(call run_test,$@,dv/unit/dispatch/dispatch_dw.f,cmb_dispatch_dw_tb,$(call sim_random_state,7,cmb_dispatch))

unit-ingest:
	$(call run_test,$@,dv/unit/ingest/ingest.f,tb_ingest,)

unit-ingest-random:
	$(call run_test,$@,dv/unit/ingest/ingest.f,tb_ingest,$(call sim_random_state,9,cmb_ingest))

unit-store:
	$(SIM_TEMPLATE) $(PYTHON) dv/unit/store/run_store.py --sim team --seeds 1,2 --build $(BUILD)/store

model: phase-begin-model top-model
	$(PYTHON) dv/model/test_reads.py
	$(call phase,model,end)

top: phase-begin-top top-regress
	$(call phase,top,end)

# SYNTHESIS
# NUM_PE=2 is the reduced size that layout takes too.
include syn/config.mk
NUM_PE ?= 16

.PHONY: synth
synth:
	$(call synth_run,$(RTL_F),$(TOP),$(BUILD)/synth,NUM_PE_P=$(NUM_PE))
	@cat $(BUILD)/synth/synth_report.txt

# GATE LEVEL
# One small case of each mode on the netlist of the last synthesis run at NUM_PE, with the cell
# models. The netlist starts from X and only rst_n may bring it to a known state.
GATE_CASES   := conv3x3_s1_p1_relu pw_s1 dw_c16_s1 random_fc_1 merge_add_relu6
GATE_DIR     := $(BUILD)/gate
GATE_NETLIST := $(BUILD)/synth/$(TOP).v
CELL_MODELS   = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) $(PLATFORM_DIR)/verilog/stdcell/empty.v

# The same on the routed netlist of 2 PEs, with cases that the model writes for that size. Layout
# writes the netlist flat, with its buffers and with tap, fill and decap cells, which empty.v
# models. GATE_ROUTED_NETLIST can name another netlist of 2 PEs, such as that of synthesis in
# the layout folder. The FC case has 150 neurons, so that fire steps through several banks and words.
GATE_ROUTED_PES     := 2
GATE_ROUTED_CASES   := pe2_conv pe2_pw pe2_dw_s1_carry pe2_fc_150 pe2_merge
GATE_ROUTED_DIR     := $(BUILD)/gate_routed
GATE_ROUTED_NETLIST ?= $(call pnr_results,,$(BUILD)/pnr_pe$(GATE_ROUTED_PES))/6_final.v

.PHONY: gate gate-netlist $(addprefix gate-,$(GATE_CASES))
.PHONY: gate-routed gate-routed-netlist $(addprefix gate-routed-,$(GATE_ROUTED_CASES))

# $(call gate_netlist_check,NETLIST,PES,DIR,HINT)
# A netlist of synthesis keeps cmb_pe as a module, and a flat one names every PE in its paths.
# Every cell of the kit that the netlist uses must have a model, or the run would stop later
# with a less plain message.
define gate_netlist_check
	@[ -f $(1) ] || { echo "FAIL gate: no netlist $(1), $(4)"; exit 1; }
	@[ -z "$$(find $$(cat $(RTL_F)) -newer $(1))" ] || { echo "FAIL gate: the RTL is newer than the netlist $(1)"; exit 1; }
	@kept=$$(grep -c '^  cmb_pe ' $(1)); \
	placed=$$(grep -oE 'u_pe_array[/.]\\?g_pe\\?\[[0-9]+' $(1) | sed 's/.*\[//' | sort -u | wc -l); \
	[ "$$kept" -gt 0 ] && pes=$$kept || pes=$$placed; \
	[ "$$pes" = $(2) ] || { echo "FAIL gate: the netlist $(1) is not of $(2) PEs ($$pes found)"; exit 1; }
	@[ -n "$(word 6,$(CELL_MODELS))" ] || { echo "FAIL gate: cell models missing"; exit 1; }
	@mkdir -p $(3)
	@sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $(CELL_MODELS) | sort -u > $(3)/models.txt; \
	grep -oE '^ *[A-Za-z0-9_]+_ASAP7_75t_[A-Z]+ ' $(1) | tr -d ' ' | sort -u > $(3)/cells.txt; \
	missing=$$(comm -23 $(3)/cells.txt $(3)/models.txt | paste -sd ' '); \
	[ -z "$$missing" ] || { echo "FAIL gate: no model for the cells $$missing"; exit 1; }
endef

# $(call gate_case_rule,RUN,CASE,NETLIST,DIR,PARAMETERS): the target RUN-CASE
define gate_case_rule
$(1)-$(2): $(1)-netlist $(TOP_DIR)/cases/$(2)/case.txt
	@mkdir -p $(4)
	@rm -f $(4)/$(2).pass
	@start=$$$$(date +%s); \
	$(call gate_run,dv/tb/gate_tb.f,tb_top,$(SEED),$(5)$(3) $(CELL_MODELS) +CASE=$(TOP_DIR)/cases/$(2)) \
		> $(4)/$(2).log 2>&1 || { tail -40 $(4)/$(2).log; echo "FAIL $(1)-$(2)"; exit 1; }; \
	grep -q "^PASS $(2)$$$$" $(4)/$(2).log || { tail -40 $(4)/$(2).log; echo "FAIL $(1)-$(2): no PASS line"; exit 1; }; \
	echo "$(1) $(2): PASS in $$$$(($$$$(date +%s) - start)) s"
	@touch $(4)/$(2).pass
endef

# $(call gate_summary,RUN,CASES,DIR): the count of passes and fails
define gate_summary
	@failed=0; for case in $(2); do [ -f $(3)/$$case.pass ] || { echo "FAIL $(1)-$$case"; failed=$$((failed + 1)); }; done; \
	echo "$(1): $$(($(words $(2)) - failed)) passed, $$failed failed"; [ $$failed -eq 0 ]
endef

gate-netlist:
	$(call gate_netlist_check,$(GATE_NETLIST),$(NUM_PE),$(GATE_DIR),run make synth NUM_PE=$(NUM_PE))

gate-routed-netlist:
	$(call gate_netlist_check,$(GATE_ROUTED_NETLIST),$(GATE_ROUTED_PES),$(GATE_ROUTED_DIR),run make pnr)

$(foreach case,$(GATE_CASES),$(eval $(call gate_case_rule,gate,$(case),$(GATE_NETLIST),$(GATE_DIR),)))
$(foreach case,$(GATE_ROUTED_CASES),$(eval $(call gate_case_rule,gate-routed,$(case),$(GATE_ROUTED_NETLIST),$(GATE_ROUTED_DIR),-GNUM_PE_P=$(GATE_ROUTED_PES) )))

gate: gate-netlist
	@rm -f $(foreach case,$(GATE_CASES),$(GATE_DIR)/$(case).pass)
	-@$(MAKE) --no-print-directory -k $(addprefix gate-,$(GATE_CASES))
	$(call gate_summary,gate,$(GATE_CASES),$(GATE_DIR))

gate-routed: gate-routed-netlist
	@rm -f $(foreach case,$(GATE_ROUTED_CASES),$(GATE_ROUTED_DIR)/$(case).pass)
	-@$(MAKE) --no-print-directory -k $(addprefix gate-routed-,$(GATE_ROUTED_CASES))
	$(call gate_summary,gate-routed,$(GATE_ROUTED_CASES),$(GATE_ROUTED_DIR))

# LAYOUT
# Layout takes the reduced array by default, because the full one does not fit the build
# machine's memory. The netlist is synthesized into the layout's own folder and reused while the
# RTL and the synthesis settings stay the same.
PNR_NUM_PE  ?= 2
PNR_CORES   ?= $(shell nproc)
PNR_BUILD    = $(BUILD)/pnr_pe$(PNR_NUM_PE)
PNR_NETLIST  = $(PNR_BUILD)/synth/$(TOP).v

$(BUILD)/pnr_pe%/synth/$(TOP).v: $(shell cat $(RTL_F)) $(SDC_FILE) $(PRELAYOUT_SDC) $(SYNTH_UNITS) syn/config.mk
	$(call synth_run,$(RTL_F),$(TOP),$(@D),NUM_PE_P=$*)

.PHONY: pnr
pnr: $(PNR_NETLIST)
	$(call pnr_run,syn/pnr/config.mk,$(PNR_BUILD),$(PNR_NETLIST),$(PNR_CORES))
	@# The stage databases before the final one take over 20 GB at 2 PEs, and only it is read later.
	rm -f $(call pnr_results,,$(PNR_BUILD))/[1-5]_*.odb $(call pnr_results,,$(PNR_BUILD))/6_1_fill.odb
	$(PYTHON) syn/pnr_report.py $(PNR_BUILD)/reports/asap7/$(TOP)/base $(PNR_BUILD)/logs/asap7/$(TOP)/base

# EQUIVALENCE
# Proves the netlist of the last synthesis run at NUM_PE, or the one that EQUIV_NETLIST names, such
# as the layout's own (make equiv NUM_PE=2 EQUIV_NETLIST=build/pnr_pe2/synth/cmb_top.v). A run at
# another size than 16 PEs writes its own folder, so the full-size report stays.
EQUIV_NETLIST ?= $(BUILD)/synth/$(TOP).v
EQUIV_DIR     ?= equiv$(if $(filter-out 16,$(NUM_PE)),_pe$(NUM_PE))

.PHONY: equiv
equiv:
	@[ -s $(EQUIV_NETLIST) ] || { echo "FAIL equivalence: no netlist $(EQUIV_NETLIST), run make synth NUM_PE=$(NUM_PE)"; exit 1; }
	@pes=$$(grep -c '^  cmb_pe ' $(EQUIV_NETLIST)); [ "$$pes" = $(NUM_PE) ] || \
		{ echo "FAIL equivalence: the netlist $(EQUIV_NETLIST) holds $$pes PEs, not $(NUM_PE)"; exit 1; }
	$(call equiv_run,$(RTL_F),$(TOP),$(BUILD),NUM_PE_P=$(NUM_PE),$(EQUIV_NETLIST),$(EQUIV_DIR))

# The routed netlist against the netlist of synthesis that layout started from. Tap, fill and decap
# cells hold no logic and are left out.
EQUIV_ROUTED_NETLIST ?= $(call pnr_results,,$(PNR_BUILD))/6_final.v
EQUIV_ROUTED_SYNTH   ?= $(PNR_NETLIST)
EQUIV_EMPTY_CELLS    := TAPCELL FILLER DECAP

.PHONY: equiv-routed
equiv-routed:
	$(call equiv_routed_run,$(TOP),$(EQUIV_ROUTED_SYNTH),$(EQUIV_ROUTED_NETLIST),$(BUILD)/equiv_routed)

clean:
	rm -rf $(BUILD)
