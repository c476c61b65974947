# Tool commands of the flow, included by the top-level Makefile

SIM ?= poppy
SIM_SEED ?= 1
# Run each simulation on one thread, because make already runs one job per core
# and the extra threads of a run only add CPU time
SIM_FLAGS ?= --timescale 1ns/1ps --threads 1 --build-threads 1

# With SIM_STOP_AT_ERROR set, the first error ends a run. The mutants set it, because
# they only ask whether their test fails.
SIM_STOP_AT_ERROR ?=
sim_stop = $(if $(SIM_STOP_AT_ERROR),--stop-after-errors 1)

# Compile and run one testbench: $(call sim_run,FILELIST,TOP,LOG,EXTRA)
define sim_run
$(SIM) sim $(SIM_FLAGS) $(sim_stop) -f $(1) --top $(2) --seed $(SIM_SEED) $(4) > $(3) 2>&1; \
  status=$$?; tail -n 3 $(3); exit $$status
endef

# Structural checks of the whole design: no latch, loop, undriven or multiply driven net,
# and no read past the end of an array, which the tool only warns of.
# $(call elab_run,FILELIST,MODEL_FILELIST,LOG,PARAMETERS) with PARAMETERS as NAME=VALUE words
ELAB_TOOL ?= gatesyn
define elab_run
$(ELAB_TOOL) lint --top ym_top --rules chip --no-latches \
  $(foreach m,$(shell cat $(2)),--ours $(m)) $(foreach p,$(4),-G $(p)) -f $(1) > $(3) 2>&1; \
  status=$$?; tail -n 5 $(3); \
  $(PYTHON) tools/elab_log.py $(3) || status=1; exit $$status
endef

# Start the design from a random state of every variable: $(call sim_random_state,MODULE)
sim_random_state = --two-state=random:$(SIM_SEED) --two-state-module $(1)
