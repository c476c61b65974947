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

# Combinational paths from an input to an output of the named port groups (i_GROUP_*
# to o_GROUP_*), traced through the elaborated design and stopping at registers,
# macros included. Every path found fails the check, and so does a report that is
# missing or incomplete.
# $(call port_paths_run,FILELISTS,LOG,PARAMETERS,GROUPS)
define port_paths_run
rm -f $(basename $(2)).txt; \
$(ELAB_TOOL) tools/port_paths.tcl $(basename $(2)).txt '$(1)' '$(3)' '$(4)' > $(2) 2>&1; \
  status=$$?; \
  $(PYTHON) tools/elab_log.py $(2) $(basename $(2)).txt || status=1; exit $$status
endef

# Start the design from a random state of every variable: $(call sim_random_state,MODULE)
sim_random_state = --two-state=random:$(SIM_SEED) --two-state-module $(1)
