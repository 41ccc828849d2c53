# Commands of the simulator, synthesis and equivalence tools, kept here so the
# rest of the build names none of them.

SIM            ?= poppy
SIM_FLAGS      ?= --timescale 1ns/1ps
SYNTH          ?= gatesyn

# $(call sim_run,FILELIST,TOP,SEED,EXTRA)
sim_run         = $(SIM) sim -f $(1) --top $(2) --seed $(3) $(SIM_FLAGS) $(4)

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
