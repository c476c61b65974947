# Yuma-LDPC build and test targets

SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)

include tools/flow.mk
include tools/synth.mk
include dv/coverage.mk
include dv/bler/bler.mk

RTL_F := rtl/ym.f
MODELS_F := rtl/lib/macros/models.f
UNIT_TBS := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))
CASES := $(patsubst dv/tests/cases/%.yaml,%,$(wildcard dv/tests/cases/*.yaml))
RESULTS := $(BUILD)/results

# Parameters of the all-out build; the default build takes the top's defaults
ALLOUT_PARAMS := DEC_CORES=1 DUAL_ISSUE=0 HARQ_COMPAND=0

.PHONY: all lint test elab test-unit test-model test-top summary clean

all: lint test elab

# Lint of the default and the all-out build

lint: format-check
	@echo "lint: default build"
	verilator --lint-only -Wall --top-module ym_top rtl/lint.vlt -f $(RTL_F) -f $(MODELS_F)
	@echo "lint: all-out build"
	verilator --lint-only -Wall --top-module ym_top $(addprefix -G,$(ALLOUT_PARAMS)) rtl/lint.vlt -f $(RTL_F) -f $(MODELS_F)
	@echo "lint: slang, default and all-out builds"
	slang --top ym_top -f $(RTL_F) -f $(MODELS_F)
	slang --top ym_top $(addprefix -G ,$(ALLOUT_PARAMS)) -f $(RTL_F) -f $(MODELS_F)

# Structural elaboration of the whole design; both builds run before the result
elab:
	@mkdir -p $(BUILD)/elab
	@fail=0; \
	echo "elab: default build"; \
	( $(call elab_run,$(RTL_F),$(MODELS_F),$(BUILD)/elab/elab.log,) ) || fail=1; \
	echo "elab: all-out build"; \
	( $(call elab_run,$(RTL_F),$(MODELS_F),$(BUILD)/elab/elab_allout.log,$(ALLOUT_PARAMS)) ) || fail=1; \
	[ $$fail -eq 0 ]

# Unit testbenches
test-unit: $(addprefix $(RESULTS)/unit-,$(UNIT_TBS))

$(RESULTS)/unit-%: FORCE
	@mkdir -p $(RESULTS) $(BUILD)/unit/$*
	@echo "unit: $*"
	@if ( [ ! -f dv/unit/$*/gen_vectors.py ] || $(PYTHON) dv/unit/$*/gen_vectors.py $(BUILD)/unit/$* > $(BUILD)/unit/$*/gen.log 2>&1 ) \
	  && ( $(call sim_run,dv/unit/$*/files.f,$*_tb,$(BUILD)/unit/$*/sim.log,+vec_dir=$(BUILD)/unit/$*) ) \
	  && grep -q "PASS $*" $(BUILD)/unit/$*/sim.log; \
	  then echo pass > $@; else echo fail > $@; fi

# Reference-model tests
test-model:
	@mkdir -p $(RESULTS)
	@echo "model: pytest"
	@if $(PYTHON) -m pytest -q dv/model/tests rtl/gen 2>&1 | tee $(BUILD)/model-pytest.log | tail -n 5; \
	  then echo pass > $(RESULTS)/model; else echo fail > $(RESULTS)/model; fi

# Top-level cases against the reference model, each in the default and the all-out build.
# A case whose builds key leaves a build out gets the result skip there.
TOP_DEFAULT := $(addprefix $(RESULTS)/top-,$(CASES))
TOP_ALLOUT := $(addprefix $(RESULTS)/top-allout-,$(CASES))

test-top: $(TOP_DEFAULT) $(TOP_ALLOUT)

# Generate and run one case: $(call top_case,CASE,BUILD_NAME,RUN_NAME,SIMULATOR_PARAMETERS)
define top_case
@mkdir -p $(RESULTS) $(BUILD)/top/$(3)
@echo "top: $(3)"
@rm -f $(BUILD)/top/$(3)/skipped
@if ! $(PYTHON) dv/model/gen_case.py --build $(2) dv/tests/cases/$(1).yaml $(BUILD)/top/$(3) \
     > $(BUILD)/top/$(3)/gen.log 2>&1; then echo fail > $@; \
  elif [ -f $(BUILD)/top/$(3)/skipped ]; then echo skip > $@; \
  elif ( $(call sim_run,dv/tb/files.f,ym_tb,$(BUILD)/top/$(3)/sim.log,$(call sim_random_state,ym_top) \
         $(foreach p,$(4),-G $(p)) +case_dir=$(BUILD)/top/$(3) $$(cat $(BUILD)/top/$(3)/sim_args 2>/dev/null)) ) \
       && grep -q "^PASS $(3)$$" $(BUILD)/top/$(3)/sim.log; then echo pass > $@; \
  else echo fail > $@; fi
endef

$(TOP_DEFAULT): $(RESULTS)/top-%: FORCE
	$(call top_case,$*,default,$*,)

$(TOP_ALLOUT): $(RESULTS)/top-allout-%: FORCE
	$(call top_case,$*,allout,allout-$*,$(ALLOUT_PARAMS))

# Two cores against one at 12 fixed iterations, from the logs of both builds
test-top: $(RESULTS)/perf-throughput_iter12

$(RESULTS)/perf-throughput_iter12: $(RESULTS)/top-throughput_iter12 $(RESULTS)/top-allout-throughput_iter12
	@echo "perf: throughput_iter12, default build against the all-out build"
	@if $(PYTHON) dv/perf_ratio.py $(BUILD)/top/throughput_iter12/sim.log \
	     $(BUILD)/top/allout-throughput_iter12/sim.log --max 0.55 --name throughput_iter12; \
	  then echo pass > $@; else echo fail > $@; fi

# All-out cases in Verilator, on the all-out build of the coverage run
VLT_CASES := smoke_bg1 harq_retx_ndi
TOP_VLT := $(addprefix $(RESULTS)/vlt-allout-,$(VLT_CASES))

.PHONY: test-vlt
test-vlt: $(TOP_VLT)

# The coverage run builds the same testbench, so both take the one build of this make
$(RESULTS)/vlt-allout-build: $(COV_DIR)/obj-top-allout.status
	@mkdir -p $(RESULTS)
	@echo "vlt: all-out testbench $$(cat $<)"
	@cp $< $@

$(TOP_VLT): $(RESULTS)/vlt-allout-%: $(RESULTS)/vlt-allout-build FORCE
	@mkdir -p $(BUILD)/top/vlt-allout-$*
	@echo "top: vlt-allout-$*"
	@rm -f $(BUILD)/top/vlt-allout-$*/skipped
	@dir=$(BUILD)/top/vlt-allout-$*; \
	if [ "$$(cat $(RESULTS)/vlt-allout-build)" != pass ]; then echo fail > $@; \
	elif ! $(PYTHON) dv/model/gen_case.py --build allout dv/tests/cases/$*.yaml $$dir > $$dir/gen.log 2>&1 \
	     || [ -f $$dir/skipped ]; then echo fail > $@; \
	elif timeout -k 30 $(COV_TIMEOUT) $(COV_DIR)/obj-top-allout/Vcov +case_dir=$$dir \
	       $$(cat $$dir/sim_args 2>/dev/null) $(COV_RUN_FLAGS) +verilator+coverage+file+$$dir/coverage.dat \
	       > $$dir/sim.log 2>&1 && grep -q "^PASS vlt-allout-$*$$" $$dir/sim.log; then echo pass > $@; \
	else echo fail > $@; fi; \
	tail -n 3 $$dir/sim.log 2>/dev/null; true

test:
	@$(MAKE) --no-print-directory $(SUBMAKE_JOBS) test-model test-unit test-top test-vlt
	@$(MAKE) --no-print-directory summary

# Count results; a failure listed as a known issue does not fail the run
summary:
	@pass=0; fail=0; known=0; skipped=0; \
	for r in $(RESULTS)/*; do \
	  name=$$(basename $$r); \
	  if [ "$$(cat $$r)" = pass ]; then pass=$$((pass+1)); \
	  elif [ "$$(cat $$r)" = skip ]; then skipped=$$((skipped+1)); \
	  elif grep -qx "$$name" dv/known_failures.txt 2>/dev/null; then known=$$((known+1)); echo "known failure: $$name"; \
	  else fail=$$((fail+1)); echo "FAILED: $$name"; fi; \
	done; \
	echo "known failures (listed in README): $$known"; \
	echo "top-level runs skipped by build: $$skipped"; \
	echo "test: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

clean:
	rm -rf $(BUILD)

FORCE:

# Formal proofs, one job each; an undecided proof fails
FORMAL_SBY := $(shell cat formal/jobs.txt 2>/dev/null)
FORMAL_RESULTS := $(patsubst formal/%.sby,$(BUILD)/formal/%.result,$(FORMAL_SBY))

.PHONY: formal
formal: $(FORMAL_RESULTS)
	@[ -n "$(FORMAL_RESULTS)" ] || { echo "formal: no job in formal/jobs.txt"; exit 1; }
	@fail=0; for result in $(FORMAL_RESULTS); do \
	  [ "$$(cat $$result)" = pass ] || fail=$$((fail+1)); \
	done; echo "formal: $$(( $(words $(FORMAL_RESULTS)) - fail )) passed, $$fail failed"; [ $$fail -eq 0 ]

$(BUILD)/formal/%.result: FORCE
	@mkdir -p $(BUILD)/formal
	@echo "formal: $*"
	@rm -f $@
	@if sby -f --prefix $(BUILD)/formal/$* formal/$*.sby > $(BUILD)/formal/$*.log 2>&1 \
	     && grep -q "DONE (PASS" $(BUILD)/formal/$*.log \
	     && ! grep -qE "DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)" $(BUILD)/formal/$*.log; then \
	    echo "formal: $* PASS"; echo pass > $@; \
	  else echo "formal: $* FAIL"; tail -n 5 $(BUILD)/formal/$*.log; echo fail > $@; fi

# Checks run by continuous integration. Every part runs in one make, whose job server
# shares the cores among the jobs of all parts, and runs to its end. The jobs that take
# longest are listed first, so that the short ones fill the cores at the end.
CI_FIRST = $(COV_DIR)/obj-top.status $(COV_DIR)/obj-top-allout.status \
  $(filter %/ym_harq_bursts.result,$(FORMAL_RESULTS)) test-model $(filter $(CI_SLOW_RUNS),$(TOP_DEFAULT) $(TOP_ALLOUT))
CI_PARTS = $(CI_FIRST) mutants formal coverage test-top test-unit test-vlt lint elab

# Top-level runs that take longest
CI_SLOW_RUNS := $(addprefix $(RESULTS)/,top-budget_overload_one_block top-throughput_iter12 \
  top-cores_mixed_traffic top-allout-throughput_iter12)

.PHONY: ci ci-parts
ci:
	@echo "ci: lint, elab, formal, mutants, coverage and test on $(JOBS) job slots"
	@$(MAKE) --no-print-directory -j$(JOBS) -k ci-parts; status=$$?; \
	  $(MAKE) --no-print-directory summary || status=1; exit $$status

ci-parts: $(CI_PARTS)

# Protocol models of the HARQ buffer, run outside continuous integration
.PHONY: model
model:
	@mkdir -p $(BUILD)/model
	@for m in harq_msg harq_pipe harq_part; do \
	  echo "model: $$m"; \
	  rumur --deadlock-detection $$( [ $$m = harq_pipe ] && echo stuttering || echo stuck ) model/$$m.m -o $(BUILD)/model/$$m.c \
	  && cc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread \
	  && $(BUILD)/model/$$m > $(BUILD)/model/$$m.log 2>&1; \
	  tail -n 3 $(BUILD)/model/$$m.log; grep -q "No error found" $(BUILD)/model/$$m.log || exit 1; \
	done

# Planted one-line faults, each a job of its own against its own test. The outcomes of an
# earlier run are cleared first, so that the report reads this run's alone.
MUTANT_DIR := $(BUILD)/mutants
MUTANT_IDS := $(shell awk -F'\t' 'NR > 1 && NF {print $$1}' dv/mutants/mutants.tsv 2>/dev/null)
MUTANT_OUTCOMES := $(patsubst %,$(MUTANT_DIR)/%.outcome,$(MUTANT_IDS))

.PHONY: mutants mutants-run mutants-clear
mutants:
	@$(MAKE) --no-print-directory -k $(SUBMAKE_JOBS) mutants-run; status=$$?; \
	  $(PYTHON) dv/mutants/run.py --build $(MUTANT_DIR) --report || status=1; exit $$status

mutants-run: $(MUTANT_OUTCOMES)

mutants-clear:
	@mkdir -p $(MUTANT_DIR)
	@rm -f $(MUTANT_DIR)/*.outcome

$(MUTANT_OUTCOMES): $(MUTANT_DIR)/%.outcome: mutants-clear
	@$(PYTHON) dv/mutants/run.py --build $(MUTANT_DIR) --one $*

# Source formatting of the RTL, testbenches and proofs; fails on any file the formatter would
# change, and on any file it cannot parse, which the formatter itself passes unchanged
VERIBLE_FLAGS := rtl/verible.flags
.PHONY: format-check
format-check:
	@fail=0; total=0; for f in $$(find rtl dv formal syn -name '*.sv' | sort); do \
	  total=$$((total+1)); \
	  if ! verible-verilog-syntax $$f > /dev/null 2>&1; then \
	    echo "format-check: $$f does not parse"; fail=$$((fail+1)); \
	  elif ! verible-verilog-format --verify --flagfile=$(VERIBLE_FLAGS) $$f > /dev/null 2>&1; then \
	    echo "format-check: $$f is not formatted"; fail=$$((fail+1)); \
	  fi; \
	done; \
	echo "format-check: $$((total-fail)) passed, $$fail failed"; \
	[ $$fail -eq 0 ]
