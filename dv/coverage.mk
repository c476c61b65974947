# Line, branch and cover-bin coverage in Verilator, on the default and the all-out build

COV_MK := $(lastword $(MAKEFILE_LIST))

# A sub-make joins the job server of a parallel make, or starts one of JOBS slots
SUBMAKE_JOBS = $(if $(findstring --jobserver-auth,$(MAKEFLAGS)),,-j$(JOBS))

COV_DIR := $(BUILD)/coverage
COV_MIN ?= 90
COV_TIMEOUT ?= 900
COV_SEED ?= 1
COV_GROUPS ?= 4
COV_UNITS ?= ym_front_small ym_harq ym_part
COV_CASES ?= $(CASES)
COV_MAIN := dv/coverage_main.cpp
COV_REPORT := dv/coverage_report.py
COV_WAIVERS := dv/coverage_waivers.txt
COV_TESTPLAN := doc/testplan.rst

# Testbench options as for the simulator, with coverage and a main that keeps
# the coverage of failing runs. The C++ is built at -O1, which compiles several
# times faster than the default and still runs every case in seconds. The
# output goes into a fixed number of files, so that the build does the same
# work on any number of cores.
COV_VERILATOR_FLAGS := --cc --exe --timing --assert --timescale 1ns/1ps \
  -Wno-fatal -Wno-lint -Wno-style --coverage-line --coverage-user \
  --x-initial unique --prefix Vcov -j $(JOBS) --output-groups $(COV_GROUPS)
COV_CXX_FLAGS := OPT_FAST=-O1
COV_RUN_FLAGS := +verilator+error+limit+1000

# Top-level runs start from a random value of every variable that has no initializer
COV_TOP_FLAGS := $(COV_RUN_FLAGS) +verilator+rand+reset+2 +verilator+seed+$(COV_SEED)

COV_TOP_RUNS := $(patsubst %,$(COV_DIR)/runs/top-%.status,$(COV_CASES))
COV_ALLOUT_RUNS := $(patsubst %,$(COV_DIR)/runs-allout/top-%.status,$(COV_CASES))
COV_UNIT_RUNS := $(patsubst %,$(COV_DIR)/runs/unit-%.status,$(COV_UNITS))

.PHONY: coverage coverage-runs

# Merge the coverage files of one build and annotate the sources:
# $(call cov_merge,BUILD_NAME,SUFFIX,FILES)
define cov_merge
echo "coverage: merging $(words $(3)) coverage files of the $(1) build"; \
rm -rf $(COV_DIR)/annotated$(2); \
verilator_coverage -write $(COV_DIR)/merged$(2).dat $(3) || exit 1; \
verilator_coverage --annotate $(COV_DIR)/annotated$(2) --annotate-min 1 $(COV_DIR)/merged$(2).dat \
  > $(COV_DIR)/annotate$(2).log 2>&1 || { cat $(COV_DIR)/annotate$(2).log; exit 1; }; \
echo "coverage: annotated sources in $(COV_DIR)/annotated$(2)"
endef

# Merge and report both builds, from the coverage files of these runs alone. The unit
# testbenches count towards the default build only.
coverage: coverage-runs
	@echo "coverage: default build, $(words $(COV_TOP_RUNS)) top-level cases and unit testbenches $(COV_UNITS)"
	@echo "coverage: all-out build ($(ALLOUT_PARAMS)), $(words $(COV_ALLOUT_RUNS)) top-level cases"
	@$(call cov_merge,default,,$(wildcard $(patsubst %.status,%.dat,$(COV_UNIT_RUNS) $(COV_TOP_RUNS))))
	@$(call cov_merge,allout,-allout,$(wildcard $(patsubst %.status,%.dat,$(COV_ALLOUT_RUNS))))
	@$(PYTHON) $(COV_REPORT) report default=$(COV_DIR)/merged.dat allout=$(COV_DIR)/merged-allout.dat \
	  --waivers $(COV_WAIVERS) --testplan $(COV_TESTPLAN) --out $(COV_DIR) \
	  --runs default=$(COV_DIR)/runs --runs allout=$(COV_DIR)/runs-allout --min $(COV_MIN)

coverage-runs: $(COV_UNIT_RUNS) $(COV_TOP_RUNS) $(COV_ALLOUT_RUNS)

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

# Build a testbench in its own make, and record whether it built, so that its
# runs record a failure instead of being left out. Every run of a testbench
# waits for its one build.
$(COV_DIR)/obj-%.status: FORCE
	@mkdir -p $(COV_DIR)
	@if $(MAKE) --no-print-directory $(SUBMAKE_JOBS) $(COV_DIR)/obj-$*/Vcov; then echo pass > $@; \
	  else echo fail > $@; fi

# Keep builds and their status for the next run
.PRECIOUS: $(COV_DIR)/obj-%/Vcov.mk $(COV_DIR)/obj-%/Vcov $(COV_DIR)/obj-%.status

# Compile the C++ inside the job slots of this make
$(COV_DIR)/obj-%/Vcov: $(COV_DIR)/obj-%/Vcov.mk
	@echo "coverage: compiling $*"
	+@$(MAKE) --no-print-directory -C $(@D) -f Vcov.mk $(COV_CXX_FLAGS) Vcov \
	  > $(COV_DIR)/obj-$*.make.log 2>&1 || { tail -n 30 $(COV_DIR)/obj-$*.make.log; exit 1; }

# Run one case from the folder that make test generates for it; its coverage counts
# whatever the result. A case that its builds key leaves out of the build is skipped.
# $(call cov_top_run,CASE,RUN,OBJ_DIR,RUN_DIR,LABEL)
define cov_top_run
@mkdir -p $(4)
@rm -f $(4)/top-$(1).dat
@if [ "$$(cat $(BUILD)/top/$(2)/gen.status)" = skip ]; then echo skip > $@; exit 0; fi; \
if [ "$$(cat $(3).status)" != pass ]; then result="fail (build)"; \
elif [ "$$(cat $(BUILD)/top/$(2)/gen.status)" != ok ]; then result="fail (case generation)"; \
else \
  timeout -k 30 $(COV_TIMEOUT) $(3)/Vcov +case_dir=$(BUILD)/top/$(2) \
    $$(cat $(BUILD)/top/$(2)/sim_args 2>/dev/null) $(COV_TOP_FLAGS) \
    +verilator+coverage+file+$(4)/top-$(1).dat > $(4)/top-$(1).log 2>&1; \
  rc=$$?; \
  if [ $$rc -eq 0 ] && grep -q "^PASS $(2)$$" $(4)/top-$(1).log; then result=pass; \
  elif [ $$rc -eq 124 ]; then result="fail (time-out)"; else result=fail; fi; \
  [ -f $(4)/top-$(1).dat ] || result="$$result (no coverage file)"; \
fi; \
echo "$$result" > $@; echo "coverage: $(5) $(1) $$result"
endef

$(COV_TOP_RUNS): $(COV_DIR)/runs/top-%.status: $(COV_DIR)/obj-top.status $(BUILD)/top/%/gen.status
	$(call cov_top_run,$*,$*,$(COV_DIR)/obj-top,$(COV_DIR)/runs,top)

$(COV_ALLOUT_RUNS): $(COV_DIR)/runs-allout/top-%.status: $(COV_DIR)/obj-top-allout.status \
                                                         $(BUILD)/top/allout-%/gen.status
	$(call cov_top_run,$*,allout-$*,$(COV_DIR)/obj-top-allout,$(COV_DIR)/runs-allout,top-allout)

# Run one unit testbench, on the vectors of make test where it has a generator
$(addprefix $(COV_DIR)/runs/unit-,$(addsuffix .status,$(filter $(UNIT_GEN),$(COV_UNITS)))): \
  $(COV_DIR)/runs/unit-%.status: $(BUILD)/unit/%/vectors.status

$(COV_DIR)/runs/unit-%.status: $(COV_DIR)/obj-unit-%.status
	@rm -rf $(COV_DIR)/unit/$*
	@mkdir -p $(COV_DIR)/unit/$* $(COV_DIR)/runs
	@rm -f $(COV_DIR)/runs/unit-$*.dat
	@if [ "$$(cat $<)" != pass ]; then result="fail (build)"; \
	elif [ -f dv/unit/$*/gen_vectors.py ] && [ "$$(cat $(BUILD)/unit/$*/vectors.status)" != ok ]; then \
	  result="fail (vector generation)"; \
	else \
	  timeout -k 30 $(COV_TIMEOUT) $(COV_DIR)/obj-unit-$*/Vcov +vec_dir=$(BUILD)/unit/$*/vectors \
	    +scratch=$(COV_DIR)/unit/$* $(COV_RUN_FLAGS) \
	    +verilator+coverage+file+$(COV_DIR)/runs/unit-$*.dat > $(COV_DIR)/runs/unit-$*.log 2>&1; \
	  rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "PASS $*" $(COV_DIR)/runs/unit-$*.log; then result=pass; \
	  elif [ $$rc -eq 124 ]; then result="fail (time-out)"; else result=fail; fi; \
	  [ -f $(COV_DIR)/runs/unit-$*.dat ] || result="$$result (no coverage file)"; \
	fi; \
	echo "$$result" > $@; echo "coverage: unit $* $$result"

FORCE:
