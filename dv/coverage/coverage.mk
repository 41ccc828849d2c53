# Line, branch and functional coverage from Verilator. Included by the Makefile after
# dv/tests/top.mk, which defines TOP_CASES, TOP_DIR and TOP_TB_F.

COV_DIR         = $(BUILD)/coverage
COV_BIN         = $(COV_DIR)/bin
COV_RUNS        = $(COV_DIR)/runs
COV_SCRIPT      := dv/coverage/report.py
COV_EXCLUDE     := dv/coverage/exclusions.txt
COV_BINS        := dv/coverage/bins.txt
COV_KNOWN       := dv/coverage/known.txt
COV_SEEDS       := 1 2

# A run that has not ended in this many seconds is stopped and fails.
COV_RUN_LIMIT   ?= 1800

# Builds and runs share COV_JOBS job slots, one per core unless a shared machine asks for fewer. Under
# make -j they take the caller's job slots instead.
COV_JOBS        ?= $(shell nproc)

# Lint is the job of make lint, so warnings do not stop a coverage build. The C++ of a build is compiled
# by a make under this one, so that it takes its job slots from the same pool as the runs.
COV_VERILATOR   := verilator --cc --exe --main --timing --assert -Wno-fatal --timescale 1ns/1ps \
                   --x-initial unique --x-assign unique --coverage-line --coverage-user dv/coverage/coverage.vlt

# The generated C++ of the top-level testbench is some 270 MB at 16 PEs, so its compile dominates the build.
# The code run every cycle is compiled with -O1, which takes about half the time of the default -Os, and
# the code run once at start-up without optimization.
COV_CXX_OPT     := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

.PHONY: coverage coverage-start coverage-build coverage-runs coverage-unit-runs coverage-report

# BUILDS
# $(call cov_sources,FILELIST): the sources of a file list and of the lists it names
cov_sources = $(foreach word,$(shell cat $(1)),$(if $(filter %.f,$(word)),$(word) $(call cov_sources,$(word)),\
              $(filter %.sv %.v %.vlt,$(word))))

# $(call cov_build,NAME,FILELIST,TOP,OPTIONS)
define cov_build
$(COV_BIN)/$(1): $(2) $$(call cov_sources,$(2)) dv/coverage/coverage.vlt
	@mkdir -p $(COV_DIR)/obj $(COV_BIN)
	@echo "coverage build $(1)"
	+@start=$$$$(date +%s); \
	{ $(COV_VERILATOR) --top-module $(3) $(4) -Mdir $(COV_DIR)/obj/$(1) -o ../../bin/$(1) -f $(2) && \
	  middle=$$$$(date +%s) && \
	  $(MAKE) --no-print-directory -C $(COV_DIR)/obj/$(1) -f V$(3).mk $$(COV_CXX_OPT); } > $(COV_DIR)/obj/$(1).log 2>&1 \
	|| { tail -40 $(COV_DIR)/obj/$(1).log; echo "FAIL coverage build $(1)"; exit 1; }; \
	echo "$$$$start $$$$(date +%s)" > $(COV_DIR)/obj/$(1).time; \
	echo "coverage build $(1): Verilator $$$$((middle - start)) s, C++ $$$$(($$$$(date +%s) - middle)) s"
COV_BUILDS += $(COV_BIN)/$(1)
endef

$(eval $(call cov_build,top,$(TOP_TB_F),tb_top,rtl/lint.vlt dv/tb/tb_top.vlt +define+CMB_COVERAGE dv/tb/cmb_cov.sv))
$(COV_BIN)/top: dv/tb/cmb_cov.sv
# The accumulator and stream testbenches are built at 2 PEs only: at 16 PEs each is nearly as much C++ as
# the top-level testbench, whose cases run the 16-PE array.
$(eval $(call cov_build,spad,dv/unit/spad/spad.f,tb_spad,))
$(eval $(call cov_build,spad_pe2,dv/unit/spad/spad.f,tb_spad,-GNUM_PE=2))
$(eval $(call cov_build,cmdproc,dv/unit/cmdproc/cmdproc.f,tb_cmdproc,))
$(eval $(call cov_build,acc_pe2,dv/unit/acc/acc.f,cmb_acc_tb,-GNUM_PE=2))
$(eval $(call cov_build,acc_small,dv/unit/acc/acc.f,cmb_acc_tb,-GNUM_PE=2 -GACC_DEPTH=4))
$(eval $(call cov_build,stream_pe2,dv/unit/acc/acc.f,cmb_stream_tb,-GNUM_PE=2))
$(eval $(call cov_build,wstage,dv/unit/acc/acc.f,cmb_wstage_tb,))
$(eval $(call cov_build,wstage_pe2,dv/unit/acc/acc.f,cmb_wstage_tb,-GNUM_PE=2))
$(eval $(call cov_build,fire,dv/unit/fire/fire.f,tb_fire,))
$(eval $(call cov_build,fire_pe2,dv/unit/fire/fire.f,tb_fire,-GNUM_PE=2))
$(eval $(call cov_build,dispatch,dv/unit/dispatch/dispatch.f,cmb_dispatch_tb,))
$(eval $(call cov_build,dispatch_pe2,dv/unit/dispatch/dispatch.f,cmb_dispatch_tb,-GNUM_PE=2))
$(eval $(call cov_build,dispatch_dw,dv/unit/dispatch/dispatch_dw.f,cmb_dispatch_dw_tb,))
$(eval $(call cov_build,ingest,dv/unit/ingest/ingest.f,tb_ingest,))
$(eval $(call cov_build,merge,dv/unit/merge/merge.f,tb_merge,))
$(eval $(call cov_build,dma,dv/unit/dma/dma.f,tb_dma,))
$(eval $(call cov_build,dma_pe2,dv/unit/dma/dma.f,tb_dma_pe2,))
$(eval $(call cov_build,store,dv/unit/store/store.f,tb_store,))

# The unit builds are compiled without optimization, because their compile outweighs their runs. The unit
# builds and runs together took 2,430 s of processor time at -O0 and 3,770 s at -O1, although the runs
# took about twice as long. The command processor testbench's sequence, one coroutine of some 13 MB of
# C++, takes GCC more than 25 minutes at -O1 and under 2 minutes at -O0.
$(filter-out $(COV_BIN)/top,$(COV_BUILDS)): COV_CXX_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

coverage-build: $(COV_BUILDS)

# CASES
$(COV_DIR)/cases/.done: dv/unit/merge/gen.py dv/unit/dma/gen.py dv/unit/store/gen_store.py
	@mkdir -p $(COV_DIR)/cases
	@for seed in $(COV_SEEDS); do \
		$(PYTHON) dv/unit/merge/gen.py --out $(COV_DIR)/cases/merge/$$seed --seed $$seed $(MERGE_TESTS) > /dev/null && \
		$(PYTHON) dv/unit/dma/gen.py --out $(COV_DIR)/cases/dma/$$seed --seed $$seed $(DMA_TESTS) > /dev/null && \
		$(PYTHON) dv/unit/dma/gen.py --out $(COV_DIR)/cases/dma_pe2/$$seed --seed $$seed --num-pe 2 \
			$(DMA_PE2_TESTS) > /dev/null && \
		$(PYTHON) dv/unit/store/gen_store.py --out $(COV_DIR)/cases/store/$$seed --seed $$seed > /dev/null \
		|| { echo "FAIL coverage case generation"; exit 1; }; \
	done
	@touch $@

# RUNS
# $(call cov_run,RUN,BINARY,ARGUMENTS,PASS_PATTERN,PREREQUISITES): a run passes when the binary exits 0 and
# its log has the pass line. Its coverage data counts either way, as long as the run wrote it.
define cov_run
$(COV_RUNS)/$(1).pass: $(COV_BIN)/$(2) $(5)
	@mkdir -p $(COV_RUNS)
	@rm -f $(COV_RUNS)/$(1).pass $(COV_RUNS)/$(1).dat
	@start=$$$$(date +%s); \
	timeout $(COV_RUN_LIMIT) $(COV_BIN)/$(2) $(3) +verilator+coverage+file+$(COV_RUNS)/$(1).dat \
		> $(COV_RUNS)/$(1).log 2>&1; status=$$$$?; \
	echo "$$$$start $$$$(date +%s)" > $(COV_RUNS)/$(1).time; \
	[ $$$$status -eq 0 ] && grep -q '$(4)' $(COV_RUNS)/$(1).log \
		|| { echo "FAIL coverage run $(1), log in $(COV_RUNS)/$(1).log"; exit 1; }
	@touch $$@
COV_RUN_NAMES += $(1)
endef

# Seed 1 starts from zeros, as the unit targets do, and seed 2 from a random state.
COV_RANDOM = +verilator+rand+reset+$(if $(filter 1,$(1)),0,2) +verilator+seed+$(1)

# The long cases of TOP_LONG are left out. The benchmark network's 1.2 million cycles would take about an
# hour in the coverage build, more than a CI run allows, and network_smoke runs the same layers on a 128x96
# frame. The other long cases are measured targets of shapes that shorter cases also run. The known cases
# that fail in the testbench are left out too, and so are the carry release and pointer read-ahead cases,
# which were written for the order and timing of updates and reads rather than for lines, and whose 53 runs
# would take the test command past its hour.
# The 3x3 and 1x1 utilization targets run in top-regress for their figures. Coverage leaves them out for
# their run time, because shorter cases run the same shapes.
COVERAGE_LEAVE_OUT := target_56x56 target_pw_64x160
COV_TOP_SKIP    := $(TOP_LONG) $(COVERAGE_LEAVE_OUT) $(TOP_FAILING) $(TOP_CARRY_CASES) $(TOP_AHEAD)

# The longest cases start first.
COV_TOP_ORDER   := $(filter-out $(COV_TOP_SKIP),$(filter $(TOP_CASES),$(TOP_FIRST)) $(filter-out $(TOP_FIRST),$(TOP_CASES)))
$(foreach case,$(COV_TOP_ORDER),\
	$(eval $(call cov_run,top-$(case),top,\
	+CASE=$(TOP_DIR)/cases/$(case) +verilator+rand+reset+2 +verilator+seed+$(SEED) +verilator+error+limit+100,^PASS $(case)$$$$,\
	$(TOP_DIR)/cases/$(case)/case.txt)))

$(foreach seed,$(COV_SEEDS),$(eval $(call cov_run,spad-$(seed),spad,$(call COV_RANDOM,$(seed)),^PASS)))
$(foreach seed,$(COV_SEEDS),$(eval $(call cov_run,spad_pe2-$(seed),spad_pe2,$(call COV_RANDOM,$(seed)),^PASS)))
$(foreach seed,$(COV_SEEDS),$(eval $(call cov_run,cmdproc-$(seed),cmdproc,$(call COV_RANDOM,$(seed)),^PASS)))
$(foreach build,acc_pe2 acc_small stream_pe2 wstage wstage_pe2 fire fire_pe2 dispatch dispatch_pe2 \
	dispatch_dw ingest,$(foreach seed,$(COV_SEEDS),$(eval $(call cov_run,$(build)-$(seed),$(build),\
	$(call COV_RANDOM,$(seed)),^PASS))))

$(foreach seed,$(COV_SEEDS),$(foreach test,$(MERGE_TESTS),$(eval $(call cov_run,merge-$(test)-$(seed),merge,\
	+DIR=$(COV_DIR)/cases/merge/$(seed)/$(test) $(call COV_RANDOM,$(seed)),^PASS,$(COV_DIR)/cases/.done))))
$(foreach seed,$(COV_SEEDS),$(foreach test,$(DMA_TESTS),$(eval $(call cov_run,dma-$(test)-$(seed),dma,\
	+DIR=$(COV_DIR)/cases/dma/$(seed)/$(test) $(call COV_RANDOM,$(seed)),script checks passed,$(COV_DIR)/cases/.done))))
$(foreach seed,$(COV_SEEDS),$(foreach test,$(DMA_PE2_TESTS),$(eval $(call cov_run,dma_pe2-$(test)-$(seed),dma_pe2,\
	+DIR=$(COV_DIR)/cases/dma_pe2/$(seed)/$(test) $(call COV_RANDOM,$(seed)),script checks passed,$(COV_DIR)/cases/.done))))

# The store cases are listed by their generator, so one run per seed takes them all, each with its own data file.
define cov_store_run
$(COV_RUNS)/store-$(1).pass: $(COV_BIN)/store $(COV_DIR)/cases/.done
	@mkdir -p $(COV_RUNS)
	@rm -f $$@ $(COV_RUNS)/store-$(1)-*.dat
	@start=$$$$(date +%s); failed=0; for dir in $(COV_DIR)/cases/store/$(1)/*/; do \
		name=$$$$(basename $$$$dir); \
		timeout $(COV_RUN_LIMIT) $(COV_BIN)/store +CASE=$$$${dir%/} $$$$(cat $$$$dir/plusargs) $(call COV_RANDOM,$(1)) \
			+verilator+coverage+file+$(COV_RUNS)/store-$(1)-$$$$name.dat > $(COV_RUNS)/store-$(1)-$$$$name.log 2>&1 \
			&& grep -q '^PASS' $(COV_RUNS)/store-$(1)-$$$$name.log \
			&& [ -f $(COV_RUNS)/store-$(1)-$$$$name.dat ] \
			|| { echo "FAIL coverage run store-$(1)-$$$$name"; failed=1; }; \
	done; echo "$$$$start $$$$(date +%s)" > $(COV_RUNS)/store-$(1).time; [ $$$$failed -eq 0 ]
	@touch $$@
COV_RUN_NAMES += store-$(1)
endef

$(foreach seed,$(COV_SEEDS),$(eval $(call cov_store_run,$(seed))))

# REPORT
# Every run is tried, then the report names the runs that failed and fails with them.
coverage-runs: $(addprefix $(COV_RUNS)/,$(addsuffix .pass,$(COV_RUN_NAMES)))

# The unit runs alone, which need no top-level build.
coverage-unit-runs: $(addprefix $(COV_RUNS)/,$(addsuffix .pass,$(filter-out top-%,$(COV_RUN_NAMES))))
	@echo $(filter-out top-%,$(COV_RUN_NAMES)) > $(COV_DIR)/unit_runs.txt

# Under make -j the builds start with the rest of the test command, and the runs wait for the tests,
# whose top-level case folders they read. A build that fails is left to the runs, which name it.
coverage-start:
	$(call phase,coverage-build,begin)
	@mkdir -p $(COV_DIR)/obj
	@rm -f $(COV_DIR)/obj/*.time
	@date +%s > $(COV_DIR)/started
	-@$(MAKE) --no-print-directory -k $(call sub_jobs,$(COV_JOBS)) coverage-build
	$(call phase,coverage-build,end)

# Case generation is left to the runs that need it, so that it shares their job slots.
coverage: | coverage-start $(filter test top top-regress,$(MAKECMDGOALS))
	$(call phase,coverage,begin)
	@mkdir -p $(COV_RUNS)
	@rm -f $(COV_RUNS)/*.pass $(COV_RUNS)/*.dat $(COV_RUNS)/*.time
	@echo $(COV_RUN_NAMES) > $(COV_DIR)/runs.txt
	@echo "coverage leaves out the top-level cases $(COV_TOP_SKIP)"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(call sub_jobs,$(COV_JOBS)) coverage-runs; \
	echo "coverage builds and runs: $$(($$(date +%s) - $$(cat $(COV_DIR)/started))) s, the runs $$(($$(date +%s) - start)) s"
	@start=$$(date +%s); \
	$(PYTHON) $(COV_SCRIPT) --runs $(COV_DIR)/runs.txt --data $(COV_RUNS) --files $(RTL_F) \
		--exclude $(COV_EXCLUDE) --bins $(COV_BINS) --known $(COV_KNOWN) --out $(COV_DIR) \
		--builds $(COV_DIR)/obj --started $(COV_DIR)/started; \
	status=$$?; echo "coverage report: $$(($$(date +%s) - start)) s"; \
	echo "coverage end $$(date +%s)" >> $(PHASES); exit $$status

coverage-report:
	@$(PYTHON) $(COV_SCRIPT) --runs $(COV_DIR)/runs.txt --data $(COV_RUNS) --files $(RTL_F) \
		--exclude $(COV_EXCLUDE) --bins $(COV_BINS) --known $(COV_KNOWN) --out $(COV_DIR)
