# Commands of the simulator, synthesis and equivalence tools, kept here so the
# rest of the build names none of them.

SIM            ?= poppy
SIM_FLAGS      ?= --timescale 1ns/1ps
SYNTH          ?= gatesyn

# $(call sim_run,FILELIST,TOP,SEED,EXTRA)
# Every run builds with one thread, because the test command runs one simulation per core. With
# a build thread per core a top-level case took 40 % more processor time and a unit test three
# times as much, at the same wall time.
SIM_BUILD_THREADS ?= 1
sim_run         = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(SIM_FLAGS) --build-threads $(SIM_BUILD_THREADS) $(4)

# $(call sim_batch,FILELIST,TOP,SEED,LANES,NAMES,OUT_DIR,LOG_DIR,ROW_TIMEOUT): one run for every
# row of LANES, with the row's own options, one row at a time. Rows of equal options share one
# build. Every row named in NAMES then has its log and its exit status (none after a time-out or
# crash) in LOG_DIR as NAME.log and NAME.status. A failing row fails the batch, so the caller reads
# the statuses and ignores the batch's exit.
sim_batch       = rm -rf $(6) && \
                  $(SIM) batch --plain -f $(1) --top $(2) --seed $(3) $(SIM_FLAGS) \
                  --build-threads $(SIM_BUILD_THREADS) --lanes $(4) --out $(6) -j 1 \
                  --timeout $(8) > $(6).log 2>&1; \
                  tools/sim_rows.sh $(6) $(4) $(5) $(7)

# $(call gate_run,FILELIST,TOP,SEED,EXTRA): a netlist with the kit's cell models, from X and
# without the cells' timing, built with a thread per core, since it runs alone
gate_run        = $(call sim_run,$(1),$(2),$(3),-nospecify -DCMB_GATE --build-threads $(shell nproc) $(4))

# $(call sim_error_limit,N): the Nth error, of the testbench or of an assertion, ends the run
# with a failing exit
sim_error_limit = --stop-after-errors $(1)

# $(call sim_random_state,SEED,MODULE): start the named module from random state
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# $(call elab_run,FILELIST,TOP,MACRO_MODELS): no latch, loop, undriven or multiply driven
# net; the macro models are trusted and stay black boxes
elab_run        = TMPDIR=/tmp $(SYNTH) lint --top $(2) --rules chip --no-latches \
                  $(foreach model,$(3),--ours $(model) --blackbox $(basename $(notdir $(model)))) \
                  -f $(1)

tool_versions:
	@$(SIM) --version
	@$(SYNTH) --version

# $(call synth_run,FILELIST,TOP,OUT_DIR,PARAMETERS): synthesis at the slow corner, then the
# report of slack and area per unit in OUT_DIR/synth_report.txt
SYNTH_THREADS  ?= 2
synth_run       = mkdir -p $(3) && \
                  SYNTH_TOP='$(2)' SYNTH_FILES="$$(cat $(1))" SYNTH_PARAMS='$(4)' \
                  SYNTH_LIBS='$(WC_LIB_FILES)' SYNTH_MACRO_LIBS='$(MACRO_LIBS)' \
                  SYNTH_DONT_USE='$(DONT_USE_CELLS)' SYNTH_SDC='$(SDC_FILE) $(PRELAYOUT_SDC)' \
                  SYNTH_UNITS='$(SYNTH_UNITS)' SYNTH_OUT='$(3)' SYNTH_THREADS='$(SYNTH_THREADS)' \
                  TMPDIR=/tmp $(SYNTH) tools/synth.tcl > $(3)/synth.log 2>&1 \
                  || { tail -30 $(3)/synth.log; echo "FAIL synthesis, log in $(3)/synth.log"; exit 1; }

# $(call equiv_run,FILELIST,TOP,BUILD,PARAMETERS,NETLIST,DIR): the netlist of synthesis proved
# against the RTL in BUILD/DIR, every kept module alone with the others as boxes and with the
# parameters of its instance, and the top last. EQUIV_MODE=reset is the reset probe, EQUIV_ONLY
# proves the modules named. The modules of EQUIV_AFTER_RESET are compared after rst_n is held low
# for 4 clocks, because synthesis joined registers of theirs that are equal only from the reset on.
EQUIV_WALL     ?= 3000
EQUIV_JOBS     ?= 2
EQUIV_MODE     ?= replace
EQUIV_ONLY     ?=
EQUIV_AFTER_RESET ?= cmb_fire_merge
EQUIV_MEMORY   ?=
equiv_run       = EQUIV_LIBS='$(WC_LIB_FILES) $(MACRO_LIBS)' EQUIV_MACROS='$(MACROS)' \
                  EQUIV_WALL='$(EQUIV_WALL)' EQUIV_JOBS='$(EQUIV_JOBS)' \
                  EQUIV_MODE='$(EQUIV_MODE)' EQUIV_ONLY='$(EQUIV_ONLY)' EQUIV_MEMORY='$(EQUIV_MEMORY)' \
                  EQUIV_AFTER_RESET='$(EQUIV_AFTER_RESET)' EQUIV_NETLIST='$(5)' EQUIV_DIR='$(6)' \
                  TMPDIR=/tmp tools/equiv.sh $(3) $(2) '$(4)' $(1) $(SYNTH_UNITS)

# $(call equiv_routed_run,TOP,SYNTH_NETLIST,ROUTED_NETLIST,OUT_DIR): the routed netlist against
# the netlist of synthesis that layout started from, register by register, without the cells of
# EQUIV_EMPTY_CELLS
equiv_routed_run = EQUIV_LIBS='$(WC_LIB_FILES) $(MACRO_LIBS)' EQUIV_WALL='$(EQUIV_WALL)' \
                   EQUIV_MEMORY='$(EQUIV_MEMORY)' EQUIV_EMPTY_CELLS='$(EQUIV_EMPTY_CELLS)' TMPDIR=/tmp \
                   tools/equiv_routed.sh $(4) $(1) $(2) $(3)

# $(call pnr_run,CONFIG,WORK_DIR,NETLIST,CORES): the stock flow on laypnr from the synthesis
# netlist through detailed route and the final report, in WORK_DIR. The netlist and the SDC are
# put in place as the flow's own synthesis results, and -o keeps its make from redoing them.
# PNR_DEADLINE (seconds since 1970) has laypnr end its long steps early at that time, with a
# whole design and exit code 5, so the stage then fails.
PNR_EXE        ?= $(shell command -v laypnr)
PNR_DEADLINE   ?=
pnr_results     = $(abspath $(2))/results/asap7/$(TOP)/base
pnr_run         = mkdir -p $(pnr_results) && \
                  cp -p $(3) $(pnr_results)/1_2_yosys.v && \
                  cp -p $(SDC_FILE) $(pnr_results)/1_2_yosys.sdc && \
                  TMPDIR=/tmp $(if $(PNR_DEADLINE),PNR_DEADLINE=$(PNR_DEADLINE)) $(MAKE) -C $(2) -f $(FLOW_HOME)/Makefile \
                  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
                  SYNTH_NETLIST_FILES=$(abspath $(3)) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(4) \
                  -o $(pnr_results)/1_2_yosys.v -o $(pnr_results)/1_2_yosys.sdc \
                  $(abspath $(2))/logs/asap7/$(TOP)/base/6_report.log
