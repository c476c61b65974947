# Line, branch and cover-bin coverage in Verilator, on the default and the all-out build

COV_MK := $(lastword $(MAKEFILE_LIST))

BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)

# A sub-make joins the job server of a parallel make, or starts one of JOBS slots
SUBMAKE_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))

COV_DIR := $(BUILD)/coverage
COV_MIN ?= 90
COV_TIMEOUT ?= 900
COV_UNITS ?= ym_front_small ym_harq ym_part
COV_MAIN := dv/coverage_main.cpp
COV_REPORT := dv/coverage_report.py
COV_WAIVERS := dv/coverage_waivers.txt
COV_TESTPLAN := doc/testplan.rst

# Testbench options as for the simulator, with coverage and a main that keeps
# the coverage of failing runs. The C++ is built at -O1, which compiles several
# times faster than the default and still runs every case in seconds.
COV_VERILATOR_FLAGS := --cc --exe --timing --assert --timescale 1ns/1ps \
  -Wno-fatal -Wno-lint -Wno-style --coverage-line --coverage-user \
  --prefix Vcov -j $(JOBS)
COV_CXX_FLAGS := OPT_FAST=-O1
COV_RUN_FLAGS := +verilator+error+limit+1000
COV_MODEL := dv/model/gen_case.py $(wildcard dv/model/ym_model/*.py)

.PHONY: coverage coverage-runs

# Build, run, merge and report both builds. The unit testbenches count
# towards the default build only.
coverage: $(COV_DIR)/obj-top.status $(COV_DIR)/obj-top-allout.status
	@rm -rf $(COV_DIR)/runs $(COV_DIR)/runs-allout $(COV_DIR)/annotated $(COV_DIR)/annotated-allout
	@mkdir -p $(COV_DIR)/runs $(COV_DIR)/runs-allout $(COV_DIR)/top $(COV_DIR)/top-allout $(COV_DIR)/unit
	@$(PYTHON) $(COV_REPORT) cases dv/tests/cases > $(COV_DIR)/cases.txt
	@$(PYTHON) $(COV_REPORT) cases --build allout dv/tests/cases > $(COV_DIR)/cases-allout.txt
	@echo "coverage: default build, $$(wc -l < $(COV_DIR)/cases.txt) top-level cases and unit testbenches $(COV_UNITS)"
	@echo "coverage: all-out build ($(ALLOUT_PARAMS)), $$(wc -l < $(COV_DIR)/cases-allout.txt) top-level cases"
	@$(MAKE) --no-print-directory -f $(COV_MK) $(SUBMAKE_JOBS) BUILD=$(BUILD) PYTHON=$(PYTHON) \
	  ALLOUT_PARAMS="$(ALLOUT_PARAMS)" COV_CASES="$$(cat $(COV_DIR)/cases.txt)" \
	  COV_ALLOUT_CASES="$$(cat $(COV_DIR)/cases-allout.txt)" coverage-runs
	@for build in default allout; do \
	  suffix=$$( [ $$build = default ] || echo -$$build ); \
	  echo "coverage: merging $$(ls $(COV_DIR)/runs$$suffix/*.dat | wc -l) coverage files of the $$build build"; \
	  verilator_coverage -write $(COV_DIR)/merged$$suffix.dat $(COV_DIR)/runs$$suffix/*.dat || exit 1; \
	  verilator_coverage --annotate $(COV_DIR)/annotated$$suffix --annotate-min 1 $(COV_DIR)/merged$$suffix.dat \
	    > $(COV_DIR)/annotate$$suffix.log 2>&1 || { cat $(COV_DIR)/annotate$$suffix.log; exit 1; }; \
	  echo "coverage: annotated sources in $(COV_DIR)/annotated$$suffix"; \
	done
	@$(PYTHON) $(COV_REPORT) report default=$(COV_DIR)/merged.dat allout=$(COV_DIR)/merged-allout.dat \
	  --waivers $(COV_WAIVERS) --testplan $(COV_TESTPLAN) --out $(COV_DIR) \
	  --runs default=$(COV_DIR)/runs --runs allout=$(COV_DIR)/runs-allout --min $(COV_MIN)

coverage-runs: $(patsubst %,$(COV_DIR)/runs/unit-%.status,$(COV_UNITS)) \
               $(patsubst %,$(COV_DIR)/runs/top-%.status,$(COV_CASES)) \
               $(patsubst %,$(COV_DIR)/runs-allout/top-%.status,$(COV_ALLOUT_CASES))

# Verilate a testbench; Vcov__ver.d lists its sources for the next run, and the
# touch marks the build current when Verilator found its output unchanged
$(COV_DIR)/obj-top/Vcov.mk: $(COV_MAIN) dv/tb/files.f rtl/ym.f rtl/lib/macros/models.f $(COV_MK)
	@mkdir -p $(@D)
	@echo "coverage: verilating ym_tb, default build"
	@verilator $(COV_VERILATOR_FLAGS) $(COV_MAIN) -f dv/tb/files.f --top-module ym_tb \
	  -Mdir $(@D) > $(COV_DIR)/obj-top.log 2>&1 || { tail -n 30 $(COV_DIR)/obj-top.log; exit 1; }
	@touch $@

# The parameter file changes only with the parameters, so a new value rebuilds
$(COV_DIR)/allout.params: FORCE
	@mkdir -p $(@D)
	@[ -n "$(ALLOUT_PARAMS)" ] || { echo "coverage: ALLOUT_PARAMS is not set"; exit 1; }
	@echo "$(ALLOUT_PARAMS)" | cmp -s - $@ || echo "$(ALLOUT_PARAMS)" > $@

$(COV_DIR)/obj-top-allout/Vcov.mk: $(COV_MAIN) dv/tb/files.f rtl/ym.f rtl/lib/macros/models.f $(COV_MK) \
                                   $(COV_DIR)/allout.params
	@mkdir -p $(@D)
	@echo "coverage: verilating ym_tb, all-out build"
	@verilator $(COV_VERILATOR_FLAGS) $(COV_MAIN) -f dv/tb/files.f --top-module ym_tb \
	  $(addprefix -G,$(ALLOUT_PARAMS)) \
	  -Mdir $(@D) > $(COV_DIR)/obj-top-allout.log 2>&1 || { tail -n 30 $(COV_DIR)/obj-top-allout.log; exit 1; }
	@touch $@

$(COV_DIR)/obj-unit-%/Vcov.mk: $(COV_MAIN) dv/unit/%/files.f $(COV_MK)
	@mkdir -p $(@D)
	@echo "coverage: verilating $*_tb"
	@verilator $(COV_VERILATOR_FLAGS) $(COV_MAIN) -f dv/unit/$*/files.f --top-module $*_tb \
	  -Mdir $(@D) > $(COV_DIR)/obj-unit-$*.log 2>&1 || { tail -n 30 $(COV_DIR)/obj-unit-$*.log; exit 1; }
	@touch $@

-include $(wildcard $(COV_DIR)/obj-*/Vcov__ver.d)

# Build a top-level testbench in its own make, and record whether it built. The coverage
# run and the Verilator cases of make test need the same builds, and one make that runs
# both builds each of them once, ahead of the runs.
$(COV_DIR)/obj-%.status: FORCE
	@mkdir -p $(COV_DIR)
	@if $(MAKE) --no-print-directory $(SUBMAKE_JOBS) $(COV_DIR)/obj-$*/Vcov; then echo pass > $@; \
	  else echo fail > $@; fi

# Keep builds and generated cases for the next run
.PRECIOUS: $(COV_DIR)/obj-unit-%/Vcov.mk $(COV_DIR)/obj-%/Vcov $(COV_DIR)/top/%.gen $(COV_DIR)/top-allout/%.gen

# Compile the C++ inside the job slots of this make
$(COV_DIR)/obj-%/Vcov: $(COV_DIR)/obj-%/Vcov.mk
	@echo "coverage: compiling $*"
	+@$(MAKE) --no-print-directory -C $(@D) -f Vcov.mk $(COV_CXX_FLAGS) Vcov \
	  > $(COV_DIR)/obj-$*.make.log 2>&1 || { tail -n 30 $(COV_DIR)/obj-$*.make.log; exit 1; }

# Generate a case from the reference model; a failure is recorded for the run.
# A case whose builds key leaves the build out is a failure too, because the
# case list already holds only the cases of that build.
# $(call cov_gen,CASE_FILE,OUTPUT_DIR,BUILD_NAME)
define cov_gen
@rm -rf $(2)
@mkdir -p $(2)
@if $(PYTHON) dv/model/gen_case.py --build $(3) $(1) $(2) > $(2).gen.log 2>&1 && [ ! -f $(2)/skipped ]; \
  then echo ok > $@; else echo fail > $@; fi
endef

$(COV_DIR)/top/%.gen: dv/tests/cases/%.yaml $(COV_MODEL)
	$(call cov_gen,$<,$(COV_DIR)/top/$*,default)

$(COV_DIR)/top-allout/%.gen: dv/tests/cases/%.yaml $(COV_MODEL)
	$(call cov_gen,$<,$(COV_DIR)/top-allout/$*,allout)

# Run one case; its coverage counts whatever the result
# $(call cov_top_run,CASE,OBJ_DIR,CASE_DIR,RUN_DIR,LABEL)
define cov_top_run
@mkdir -p $(4)
@if [ "$$(cat $(3).gen)" != ok ]; then \
  rm -f $(3).gen; echo "fail (case generation)" > $@; \
  echo "coverage: $(5) $(1) FAIL (case generation, see $(3).gen.log)"; exit 0; fi; \
timeout -k 30 $(COV_TIMEOUT) $(2)/Vcov +case_dir=$(3) \
  $$(cat $(3)/sim_args 2>/dev/null) $(COV_RUN_FLAGS) \
  +verilator+coverage+file+$(4)/top-$(1).dat > $(4)/top-$(1).log 2>&1; \
rc=$$?; \
if [ $$rc -eq 0 ] && grep -q "^PASS $(1)$$" $(4)/top-$(1).log; then result=pass; \
elif [ $$rc -eq 124 ]; then result="fail (time-out)"; else result=fail; fi; \
[ -f $(4)/top-$(1).dat ] || result="$$result (no coverage file)"; \
echo "$$result" > $@; echo "coverage: $(5) $(1) $$result"
endef

$(COV_DIR)/runs/top-%.status: $(COV_DIR)/obj-top/Vcov $(COV_DIR)/top/%.gen
	$(call cov_top_run,$*,$(COV_DIR)/obj-top,$(COV_DIR)/top/$*,$(COV_DIR)/runs,top)

$(COV_DIR)/runs-allout/top-%.status: $(COV_DIR)/obj-top-allout/Vcov $(COV_DIR)/top-allout/%.gen
	$(call cov_top_run,$*,$(COV_DIR)/obj-top-allout,$(COV_DIR)/top-allout/$*,$(COV_DIR)/runs-allout,top-allout)

# Run one unit testbench, after its vectors where it has a generator
$(COV_DIR)/runs/unit-%.status: $(COV_DIR)/obj-unit-%/Vcov
	@rm -rf $(COV_DIR)/unit/$*
	@mkdir -p $(COV_DIR)/unit/$* $(COV_DIR)/runs
	@if [ -f dv/unit/$*/gen_vectors.py ] && \
	  ! $(PYTHON) dv/unit/$*/gen_vectors.py $(COV_DIR)/unit/$* > $(COV_DIR)/unit/$*/gen.log 2>&1; then \
	  echo "fail (vector generation)" > $@; echo "coverage: unit $* FAIL (vector generation)"; exit 0; fi; \
	timeout -k 30 $(COV_TIMEOUT) $(COV_DIR)/obj-unit-$*/Vcov +vec_dir=$(COV_DIR)/unit/$* \
	  +scratch=$(COV_DIR)/unit/$* $(COV_RUN_FLAGS) \
	  +verilator+coverage+file+$(COV_DIR)/runs/unit-$*.dat > $(COV_DIR)/runs/unit-$*.log 2>&1; \
	rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "PASS $*" $(COV_DIR)/runs/unit-$*.log; then result=pass; \
	elif [ $$rc -eq 124 ]; then result="fail (time-out)"; else result=fail; fi; \
	[ -f $(COV_DIR)/runs/unit-$*.dat ] || result="$$result (no coverage file)"; \
	echo "$$result" > $@; echo "coverage: unit $* $$result"

FORCE:
