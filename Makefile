# Yuma-LDPC build and test targets

SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)

RTL_F := rtl/ym.f
MODELS_F := rtl/lib/macros/models.f
UNIT_TBS := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))
UNIT_GEN := $(patsubst dv/unit/%/gen_vectors.py,%,$(wildcard dv/unit/*/gen_vectors.py))
CASES := $(patsubst dv/tests/cases/%.yaml,%,$(wildcard dv/tests/cases/*.yaml))
RESULTS := $(BUILD)/results

# Parameters of the all-out build; the default build takes the top's defaults
ALLOUT_PARAMS := DEC_CORES=1 DUAL_ISSUE=0 HARQ_COMPAND=0

include tools/flow.mk
include tools/synth.mk
include dv/coverage.mk
include dv/bler/bler.mk

.PHONY: all lint test elab test-unit test-model test-top summary clean

all: lint test elab

# Lint of the default and the all-out build

lint: format-check sequence-check
	@echo "lint: default build"
	verilator --lint-only -Wall --top-module ym_top rtl/lint.vlt -f $(RTL_F) -f $(MODELS_F)
	@echo "lint: all-out build"
	verilator --lint-only -Wall --top-module ym_top $(addprefix -G,$(ALLOUT_PARAMS)) rtl/lint.vlt -f $(RTL_F) -f $(MODELS_F)
	@echo "lint: slang, default and all-out builds"
	slang --top ym_top -f $(RTL_F) -f $(MODELS_F)
	slang --top ym_top $(addprefix -G ,$(ALLOUT_PARAMS)) -f $(RTL_F) -f $(MODELS_F)

# AXI port groups of ym_top. AXI allows no combinational path between the inputs
# and outputs of an interface (AMBA AXI protocol specification, Clock and reset),
# and elab refuses one from any input of these groups to any of their outputs.
AXI_PORTS := s_axil s_axis m_axi_host m_axi_harq

# Structural elaboration of the whole design; both builds run before the result
elab:
	@mkdir -p $(BUILD)/elab
	@fail=0; \
	echo "elab: default build"; \
	( $(call elab_run,$(RTL_F),$(MODELS_F),$(BUILD)/elab/elab.log,) ) || fail=1; \
	echo "elab: default build, AXI input-to-output paths"; \
	( $(call port_paths_run,$(RTL_F) $(MODELS_F),$(BUILD)/elab/axi_paths.log,,$(AXI_PORTS)) ) || fail=1; \
	echo "elab: all-out build"; \
	( $(call elab_run,$(RTL_F),$(MODELS_F),$(BUILD)/elab/elab_allout.log,$(ALLOUT_PARAMS)) ) || fail=1; \
	echo "elab: all-out build, AXI input-to-output paths"; \
	( $(call port_paths_run,$(RTL_F) $(MODELS_F),$(BUILD)/elab/axi_paths_allout.log,$(ALLOUT_PARAMS),$(AXI_PORTS)) ) || fail=1; \
	[ $$fail -eq 0 ]

# Inputs and expected values come from the reference model; these are the sources
# of every generator, so that a case or a vector set is written once and kept
GEN_SOURCES := $(wildcard dv/model/gen_case.py dv/model/ym_model/*.py dv/unit/*/gen_vectors.py rtl/gen/*.py)

# Unit testbenches, each reading its vectors from a folder that the mutants of its unit share
UNIT_VECTORS := $(patsubst %,$(BUILD)/unit/%/vectors.status,$(UNIT_GEN))

test-unit: $(addprefix $(RESULTS)/unit-,$(UNIT_TBS))

$(UNIT_VECTORS): $(BUILD)/unit/%/vectors.status: $(GEN_SOURCES)
	@rm -rf $(@D)/vectors
	@mkdir -p $(@D)/vectors
	@echo "unit: $* vectors"
	@if $(PYTHON) dv/unit/$*/gen_vectors.py $(@D)/vectors > $(@D)/gen.log 2>&1; \
	  then echo ok > $@; else echo "unit: $* vectors FAIL"; tail -n 3 $(@D)/gen.log; echo fail > $@; fi

$(addprefix $(RESULTS)/unit-,$(UNIT_GEN)): $(RESULTS)/unit-%: $(BUILD)/unit/%/vectors.status

$(RESULTS)/unit-%: FORCE
	@mkdir -p $(RESULTS) $(BUILD)/unit/$*
	@echo "unit: $*"
	@if ( [ ! -f dv/unit/$*/gen_vectors.py ] || [ "$$(cat $(BUILD)/unit/$*/vectors.status)" = ok ] ) \
	  && ( $(call sim_run,dv/unit/$*/files.f,$*_tb,$(BUILD)/unit/$*/sim.log,+vec_dir=$(BUILD)/unit/$*/vectors) ) \
	  && grep -q "PASS $*" $(BUILD)/unit/$*/sim.log; \
	  then echo pass > $@; else echo fail > $@; fi

# Reference-model tests
test-model:
	@mkdir -p $(RESULTS)
	@echo "model: pytest"
	@set -o pipefail; if $(PYTHON) -m pytest -q dv/model/tests rtl/gen 2>&1 | tee $(BUILD)/model-pytest.log | tail -n 5; \
	  then echo pass > $(RESULTS)/model; else echo fail > $(RESULTS)/model; fi

# Top-level cases against the reference model, each in the default and the all-out build.
# Each case is generated once per build into $(BUILD)/top/RUN, which every run of it reads
# (RUN is the case, or allout-CASE). A case whose builds key leaves a build out gets the
# result skip there.
TOP_DEFAULT := $(addprefix $(RESULTS)/top-,$(CASES))
TOP_ALLOUT := $(addprefix $(RESULTS)/top-allout-,$(CASES))
CASE_GEN_DEFAULT := $(patsubst %,$(BUILD)/top/%/gen.status,$(CASES))
CASE_GEN_ALLOUT := $(patsubst %,$(BUILD)/top/allout-%/gen.status,$(CASES))

test-top: $(TOP_DEFAULT) $(TOP_ALLOUT)

# Generate one case into its folder: $(call case_gen,CASE,BUILD_NAME,RUN)
define case_gen
@rm -rf $(@D)
@mkdir -p $(@D)
@echo "gen: $(3)"
@if ! $(PYTHON) dv/model/gen_case.py --build $(2) dv/tests/cases/$(1).yaml $(@D) > $(@D)/gen.log 2>&1; \
  then echo "gen: $(3) FAIL"; tail -n 3 $(@D)/gen.log; echo fail > $@; \
  elif [ -f $(@D)/skipped ]; then echo skip > $@; else echo ok > $@; fi
endef

$(CASE_GEN_DEFAULT): $(BUILD)/top/%/gen.status: dv/tests/cases/%.yaml $(GEN_SOURCES)
	$(call case_gen,$*,default,$*)

$(CASE_GEN_ALLOUT): $(BUILD)/top/allout-%/gen.status: dv/tests/cases/%.yaml $(GEN_SOURCES)
	$(call case_gen,$*,allout,allout-$*)

# Run one case in the simulator: $(call top_case,RUN,SIMULATOR_PARAMETERS)
define top_case
@mkdir -p $(RESULTS)
@echo "top: $(1)"
@if [ "$$(cat $(BUILD)/top/$(1)/gen.status)" = skip ]; then echo skip > $@; \
  elif [ "$$(cat $(BUILD)/top/$(1)/gen.status)" != ok ]; then echo fail > $@; \
  elif ( $(call sim_run,dv/tb/files.f,ym_tb,$(BUILD)/top/$(1)/sim.log,$(call sim_random_state,ym_top) \
         $(foreach p,$(2),-G $(p)) +case_dir=$(BUILD)/top/$(1) $$(cat $(BUILD)/top/$(1)/sim_args 2>/dev/null)) ) \
       && grep -q "^PASS $(1)$$" $(BUILD)/top/$(1)/sim.log; then echo pass > $@; \
  else echo fail > $@; fi
endef

$(TOP_DEFAULT): $(RESULTS)/top-%: $(BUILD)/top/%/gen.status FORCE
	$(call top_case,$*,)

$(TOP_ALLOUT): $(RESULTS)/top-allout-%: $(BUILD)/top/allout-%/gen.status FORCE
	$(call top_case,allout-$*,$(ALLOUT_PARAMS))

# Two cores against one at 12 fixed iterations, from the logs of both builds:
# $(call perf_ratio,DEFAULT_LOG,ALLOUT_LOG)
define perf_ratio
@echo "perf: throughput_iter12, default build against the all-out build"
@if $(PYTHON) dv/perf_ratio.py $(1) $(2) --max 0.55 --name throughput_iter12; \
  then echo pass > $@; else echo fail > $@; fi
endef

test-top: $(RESULTS)/perf-throughput_iter12

$(RESULTS)/perf-throughput_iter12: $(RESULTS)/top-throughput_iter12 $(RESULTS)/top-allout-throughput_iter12
	$(call perf_ratio,$(BUILD)/top/throughput_iter12/sim.log,$(BUILD)/top/allout-throughput_iter12/sim.log)

# Every case in both builds in Verilator, each from the one run of that case in the coverage
# build of make coverage (vlt-CASE and vlt-allout-CASE)
VLT_DEFAULT := $(addprefix $(RESULTS)/vlt-,$(CASES))
VLT_ALLOUT := $(addprefix $(RESULTS)/vlt-allout-,$(CASES))

.PHONY: test-vlt
test-vlt: $(VLT_DEFAULT) $(VLT_ALLOUT) $(RESULTS)/vlt-perf-throughput_iter12

# Record the outcome of a coverage run as a test result
define vlt_result
@mkdir -p $(RESULTS)
@case "$$(cat $<)" in pass|skip) cat $< > $@ ;; *) echo fail > $@ ;; esac
endef

$(VLT_DEFAULT): $(RESULTS)/vlt-%: $(COV_DIR)/runs/top-%.status
	$(vlt_result)

$(VLT_ALLOUT): $(RESULTS)/vlt-allout-%: $(COV_DIR)/runs-allout/top-%.status
	$(vlt_result)

$(RESULTS)/vlt-perf-throughput_iter12: $(RESULTS)/vlt-throughput_iter12 $(RESULTS)/vlt-allout-throughput_iter12
	$(call perf_ratio,$(COV_DIR)/runs/top-throughput_iter12.log,$(COV_DIR)/runs-allout/top-throughput_iter12.log)

test:
	@$(MAKE) --no-print-directory $(SUBMAKE_JOBS) test-model test-unit test-top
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

# Planted one-line faults, each a job of its own against its own test. The copy of each
# mutant takes the vectors or the case folder of its test from this build. The report
# reads the outcomes that these jobs recorded.
MUTANT_DIR := $(BUILD)/mutants
MUTANT_IDS := $(shell awk -F'\t' 'NR > 1 && NF {print $$1}' dv/mutants/mutants.tsv 2>/dev/null)
MUTANT_TESTS := $(sort $(shell awk -F'\t' 'NR > 1 && NF {print $$7}' dv/mutants/mutants.tsv 2>/dev/null))
MUTANT_CASES := $(addprefix $(RESULTS)/,$(filter top-%,$(MUTANT_TESTS)))
MUTANT_OUTCOMES := $(patsubst %,$(MUTANT_DIR)/%.outcome,$(MUTANT_IDS))
MUTANT_INPUTS := $(UNIT_VECTORS) $(patsubst $(RESULTS)/top-%,$(BUILD)/top/%/gen.status,$(MUTANT_CASES))

.PHONY: mutants mutants-run
mutants: $(MUTANT_OUTCOMES)
	@$(PYTHON) dv/mutants/run.py --build $(MUTANT_DIR) --report

mutants-run: $(MUTANT_OUTCOMES)

$(MUTANT_OUTCOMES): $(MUTANT_DIR)/%.outcome: $(MUTANT_INPUTS) FORCE
	@$(PYTHON) dv/mutants/run.py --build $(MUTANT_DIR) --inputs $(BUILD) --one $*

# Sequence operators of the RTL and the top-level testbench. The top-level cases of make ci
# run in Verilator alone, which accepts or, within and [->N] in a property without checking
# them, so that a property using them would pass unchecked.
.PHONY: sequence-check
sequence-check:
	@awk '{ text = $$0; sub(/\/\/.*/, "", text); gsub(/"[^"]*"/, "", text); gsub(/\/\*[^*]*\*\//, "", text); \
	  if (text ~ /\[->|(^|[^A-Za-z0-9_$$])(or|within)([^A-Za-z0-9_$$]|$$)/) { print "sequence-check: " FILENAME ":" FNR ": " $$0; found++ } } \
	  END { print "sequence-check: " (found + 0) " uses of or, within or [->N]"; exit found > 0 }' \
	  $$(find rtl dv/tb -name '*.sv' -o -name '*.svh' | sort)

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

# Checks run by continuous integration. Every part runs in one make, whose job server
# shares the cores among the jobs of all parts, and runs to its end. The jobs that take
# longest are listed first, so that the short ones fill the cores at the end. The top-level
# cases run once per build, in the coverage build, and the simulator runs the unit
# testbenches, the mutants and, unchanged, the top-level cases that a mutant is run against.
CI_FIRST = $(COV_DIR)/obj-top.status $(COV_DIR)/obj-top-allout.status \
  $(filter %/ym_front_order.result %/ym_harq_bursts.result,$(FORMAL_RESULTS)) \
  $(addprefix $(RESULTS)/unit-,ym_dec_dual ym_dec) test-model
CI_PARTS = $(CI_FIRST) mutants formal test-vlt coverage $(MUTANT_CASES) test-unit lint elab

.PHONY: ci ci-parts
ci:
	@echo "ci: lint, elab, formal, mutants, coverage and test on $(JOBS) job slots"
	@$(MAKE) --no-print-directory -j$(JOBS) -k ci-parts; status=$$?; \
	  $(MAKE) --no-print-directory summary || status=1; exit $$status

ci-parts: $(CI_PARTS)
