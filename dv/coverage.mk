# Line, branch and cover-bin coverage in Verilator, on the default build

COV_MK := $(lastword $(MAKEFILE_LIST))

BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)

COV_DIR := $(BUILD)/coverage
COV_MIN ?= 90
COV_TIMEOUT ?= 900
COV_UNITS ?= ym_front_small ym_harq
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

# Build, run, merge and report
coverage:
	@rm -rf $(COV_DIR)/runs $(COV_DIR)/annotated
	@mkdir -p $(COV_DIR)/runs $(COV_DIR)/top $(COV_DIR)/unit
	@$(PYTHON) $(COV_REPORT) cases dv/tests/cases > $(COV_DIR)/cases.txt
	@echo "coverage: $$(wc -l < $(COV_DIR)/cases.txt) top-level cases, unit testbenches $(COV_UNITS)"
	@$(MAKE) --no-print-directory -f $(COV_MK) -j$(JOBS) BUILD=$(BUILD) PYTHON=$(PYTHON) \
	  COV_CASES="$$(cat $(COV_DIR)/cases.txt)" coverage-runs
	@echo "coverage: merging $$(ls $(COV_DIR)/runs/*.dat | wc -l) coverage files"
	@verilator_coverage -write $(COV_DIR)/merged.dat $(COV_DIR)/runs/*.dat
	@verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 \
	  $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log 2>&1 || { cat $(COV_DIR)/annotate.log; exit 1; }
	@echo "coverage: annotated sources in $(COV_DIR)/annotated"
	@$(PYTHON) $(COV_REPORT) report $(COV_DIR)/merged.dat --waivers $(COV_WAIVERS) \
	  --testplan $(COV_TESTPLAN) --out $(COV_DIR) --runs $(COV_DIR)/runs --min $(COV_MIN)

coverage-runs: $(patsubst %,$(COV_DIR)/runs/unit-%.status,$(COV_UNITS)) \
               $(patsubst %,$(COV_DIR)/runs/top-%.status,$(COV_CASES))

# Verilate a testbench; Vcov__ver.d lists its sources for the next run, and the
# touch marks the build current when Verilator found its output unchanged
$(COV_DIR)/obj-top/Vcov.mk: $(COV_MAIN) dv/tb/files.f rtl/ym.f rtl/lib/macros/models.f $(COV_MK)
	@mkdir -p $(@D)
	@echo "coverage: verilating ym_tb"
	@verilator $(COV_VERILATOR_FLAGS) $(COV_MAIN) -f dv/tb/files.f --top-module ym_tb \
	  -Mdir $(@D) > $(COV_DIR)/obj-top.log 2>&1 || { tail -n 30 $(COV_DIR)/obj-top.log; exit 1; }
	@touch $@

$(COV_DIR)/obj-unit-%/Vcov.mk: $(COV_MAIN) dv/unit/%/files.f $(COV_MK)
	@mkdir -p $(@D)
	@echo "coverage: verilating $*_tb"
	@verilator $(COV_VERILATOR_FLAGS) $(COV_MAIN) -f dv/unit/$*/files.f --top-module $*_tb \
	  -Mdir $(@D) > $(COV_DIR)/obj-unit-$*.log 2>&1 || { tail -n 30 $(COV_DIR)/obj-unit-$*.log; exit 1; }
	@touch $@

-include $(wildcard $(COV_DIR)/obj-*/Vcov__ver.d)

# Keep builds and generated cases for the next run
.PRECIOUS: $(COV_DIR)/obj-unit-%/Vcov.mk $(COV_DIR)/obj-%/Vcov $(COV_DIR)/top/%.gen

# Compile the C++ inside the job slots of this make
$(COV_DIR)/obj-%/Vcov: $(COV_DIR)/obj-%/Vcov.mk
	@echo "coverage: compiling $*"
	+@$(MAKE) --no-print-directory -C $(@D) -f Vcov.mk $(COV_CXX_FLAGS) Vcov \
	  > $(COV_DIR)/obj-$*.make.log 2>&1 || { tail -n 30 $(COV_DIR)/obj-$*.make.log; exit 1; }

# Generate a case from the reference model; a failure is recorded for the run
$(COV_DIR)/top/%.gen: dv/tests/cases/%.yaml $(COV_MODEL)
	@rm -rf $(COV_DIR)/top/$*
	@mkdir -p $(COV_DIR)/top/$*
	@if $(PYTHON) dv/model/gen_case.py --build default $< $(COV_DIR)/top/$* > $(COV_DIR)/top/$*.gen.log 2>&1; \
	  then echo ok > $@; else echo fail > $@; fi

# Run one case; its coverage counts whatever the result
$(COV_DIR)/runs/top-%.status: $(COV_DIR)/obj-top/Vcov $(COV_DIR)/top/%.gen
	@mkdir -p $(COV_DIR)/runs
	@if [ "$$(cat $(COV_DIR)/top/$*.gen)" != ok ]; then \
	  rm -f $(COV_DIR)/top/$*.gen; echo "fail (case generation)" > $@; \
	  echo "coverage: top $* FAIL (case generation, see $(COV_DIR)/top/$*.gen.log)"; exit 0; fi; \
	timeout -k 30 $(COV_TIMEOUT) $(COV_DIR)/obj-top/Vcov +case_dir=$(COV_DIR)/top/$* \
	  $$(cat $(COV_DIR)/top/$*/sim_args 2>/dev/null) $(COV_RUN_FLAGS) \
	  +verilator+coverage+file+$(COV_DIR)/runs/top-$*.dat > $(COV_DIR)/runs/top-$*.log 2>&1; \
	rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "^PASS $*$$" $(COV_DIR)/runs/top-$*.log; then result=pass; \
	elif [ $$rc -eq 124 ]; then result="fail (time-out)"; else result=fail; fi; \
	[ -f $(COV_DIR)/runs/top-$*.dat ] || result="$$result (no coverage file)"; \
	echo "$$result" > $@; echo "coverage: top $* $$result"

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
