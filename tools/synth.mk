# Synthesis, layout and equivalence targets, included by the top-level Makefile

SYN_BUILD ?= $(BUILD)/syn
SYN_FILELIST ?= rtl/ym.f
SYN_MODELS_F ?= rtl/lib/macros/models.f
SYN_SDC ?= syn/ym_top.sdc
SYN_CONFIG ?= syn/config.mk
SYN_THREADS ?= $(shell nproc)

# Full-size synthesis
SYN_TOP ?= ym_top
SYN_Z_MAX ?= 384
SYN_PARAMS ?=

# Layout at the reduced size, whole or one block at a time
PNR_BLOCKS ?= ym_top
PNR_Z_MAX ?= 96
PNR_PARAMS ?=
PNR_TIMEOUT ?= 3600
EQ_TIMEOUT ?= 1800
RESETX_CYCLES ?= 16
SYN_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

GATESYN ?= gatesyn
LAYPNR ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck
POPPY ?= poppy
FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7_DIR)/lib/NLDM

SYN_CELL_GROUPS := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACROS := fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_64x256 fakeram7_256x256
SYN_LIBS := $(foreach g,$(SYN_CELL_GROUPS),$(ASAP7_LIB)/asap7sc7p5t_$(g)) \
  $(foreach m,$(SYN_MACROS),$(ASAP7_LIB)/$(m).lib)
SYN_LEFS := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach m,$(SYN_MACROS),$(ASAP7_DIR)/lef/$(m).lef)
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
CELL_MODELS := $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v

# Synthesize one block: $(call syn_run,TOP,PARAMS,OUT)
define syn_run
mkdir -p $(3); \
SYN_TOP=$(1) SYN_PARAMS="$(2)" SYN_FILELIST=$(SYN_FILELIST) SYN_SDC=$(SYN_SDC) \
SYN_LIBS="$(SYN_LIBS)" SYN_LEFS="$(SYN_LEFS)" SYN_DONT_USE="$(SYN_DONT_USE)" \
SYN_THREADS=$(SYN_THREADS) SYN_OUT=$(3) \
/usr/bin/time -f "synth: %e s, %M kB" $(GATESYN) tools/synth.tcl > $(3)/synth.log 2>&1; \
status=$$?; grep -E "FLOW-04[06]|ERROR|synth: [0-9]" $(3)/synth.log; exit $$status
endef

.PHONY: synth pnr resetx

synth:
	@echo "synth: $(SYN_TOP) at Z_MAX $(SYN_Z_MAX)"
	@$(call syn_run,$(SYN_TOP),Z_MAX=$(SYN_Z_MAX) $(SYN_PARAMS),$(SYN_BUILD)/synth/$(SYN_TOP)_z$(SYN_Z_MAX))
	@tools/syn_summary.sh synth $(SYN_BUILD)/synth/$(SYN_TOP)_z$(SYN_Z_MAX) $(SYN_TOP)

# Layout of each block: synthesis, the stock flow under laypnr, sign-off checks
PNR_DIRS := $(foreach b,$(PNR_BLOCKS),$(SYN_BUILD)/pnr/$(b)_z$(PNR_Z_MAX))

pnr: $(addsuffix /pnr.result,$(PNR_DIRS))
	-@$(SYN_MAKE) resetx
	@tools/syn_summary.sh total $(RESETX_DIR) $(PNR_DIRS)

$(SYN_BUILD)/pnr/%/pnr.result: FORCE
	@$(SYN_MAKE) pnr-block PNR_TOP=$(patsubst %_z$(PNR_Z_MAX),%,$*) PNR_DIR=$(SYN_BUILD)/pnr/$*

.PHONY: pnr-block pnr-synth pnr-layout pnr-signoff pnr-eqcheck
PNR_WORK = $(abspath $(PNR_DIR))/flow
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
ORFS_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(SYN_CONFIG)) WORK_HOME=$(PNR_WORK) DESIGN_NAME=$(PNR_TOP) \
  SYN_NETLIST=$(abspath $(PNR_DIR))/synth/$(PNR_TOP).v OPENROAD_EXE=$(LAYPNR) \
  NUM_CORES=$(SYN_THREADS) PNR_ALIGN_VIRTUAL_CLOCKS=1 -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

pnr-block:
	@echo "pnr: $(PNR_TOP) at Z_MAX $(PNR_Z_MAX)"
	@rm -rf $(PNR_DIR)/*.status $(PNR_DIR)/*.log $(PNR_DIR)/eq
	-@$(SYN_MAKE) pnr-synth && echo pass > $(PNR_DIR)/synth.status
	-@[ -f $(PNR_DIR)/synth.status ] && $(SYN_MAKE) pnr-layout && echo pass > $(PNR_DIR)/layout.status
	-@[ -f $(PNR_DIR)/layout.status ] && $(SYN_MAKE) pnr-signoff && echo pass > $(PNR_DIR)/signoff.status
	-@[ -f $(PNR_DIR)/layout.status ] && $(SYN_MAKE) pnr-eqcheck && echo pass > $(PNR_DIR)/eqcheck.status
	@tools/syn_summary.sh pnr $(PNR_DIR) $(PNR_TOP) > $(PNR_DIR)/pnr.result; cat $(PNR_DIR)/pnr.result

pnr-synth:
	@$(call syn_run,$(PNR_TOP),Z_MAX=$(PNR_Z_MAX) $(PNR_PARAMS),$(PNR_DIR)/synth)

# Start the stock flow from the netlist; -o keeps it from resynthesizing
pnr-layout:
	@rm -rf $(PNR_WORK); mkdir -p $(PNR_RESULTS)
	@cp $(PNR_DIR)/synth/$(PNR_TOP).v $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYN_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr: layout in $(PNR_WORK)"
	@/usr/bin/time -f "layout: %e s, %M kB" timeout $(PNR_TIMEOUT) $(ORFS_MAKE) finish > $(PNR_DIR)/layout.log 2>&1; \
	  status=$$?; tail -n 3 $(PNR_DIR)/layout.log; exit $$status

pnr-signoff:
	@$(ORFS_MAKE) run RUN_SCRIPT=$(abspath syn/signoff.tcl) RUN_LOG_NAME_STEM=signoff > $(PNR_DIR)/signoff.log 2>&1; \
	  status=$$?; grep "^signoff" $(PNR_DIR)/signoff.log; exit $$status

# Prove the routed netlist equal to its RTL; eqcheck wants its inputs one folder below
pnr-eqcheck:
	@rm -rf $(PNR_DIR)/eq; mkdir -p $(PNR_DIR)/eq/in
	@cp $(PNR_DIR)/synth/ref.v $(PNR_DIR)/synth/ref.v.boxes $(PNR_DIR)/eq/in/
	@cp -r $(PNR_DIR)/synth/stages $(PNR_DIR)/eq/in/stages
	@cp $(PNR_RESULTS)/6_final.v $(PNR_DIR)/eq/in/routed.v
	@tools/eq_job.sh $(PNR_TOP) "$(SYN_LIBS)" $(EQ_TIMEOUT) > $(PNR_DIR)/eq/job.yaml
	@echo "eqcheck: $(PNR_TOP) routed netlist against RTL"
	@cd $(PNR_DIR)/eq && /usr/bin/time -f "eqcheck: %e s, %M kB" $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	  status=$$?; tail -n 4 eqcheck.log; exit $$status

# Run the top's synthesized netlist from X through reset in the simulator
RESETX_DIR = $(SYN_BUILD)/pnr/ym_top_z$(PNR_Z_MAX)

resetx:
	@rm -f $(RESETX_DIR)/resetx.status
	@$(if $(filter ym_top,$(PNR_BLOCKS)),[ -f $(RESETX_DIR)/synth.status ] ||) { $(SYN_MAKE) pnr-synth PNR_TOP=ym_top PNR_DIR=$(RESETX_DIR) \
	  && echo pass > $(RESETX_DIR)/synth.status; }
	@mkdir -p $(RESETX_DIR)/resetx
	@echo "resetx: ym_top netlist from X, $(RESETX_CYCLES) reset cycles"
	@( printf '%s\n' $(abspath $(CELL_MODELS)); sed 's#^#$(CURDIR)/#' $(SYN_MODELS_F); \
	   echo $(CURDIR)/rtl/ym_pkg.sv; echo $(abspath $(RESETX_DIR))/synth/ym_top.v; \
	   echo $(CURDIR)/syn/ym_top_resetx_tb.sv ) > $(RESETX_DIR)/resetx/files.f
	@$(POPPY) sim -f $(RESETX_DIR)/resetx/files.f --top ym_top_resetx_tb --seed 1 -nospecify \
	  +cycles=$(RESETX_CYCLES) > $(RESETX_DIR)/resetx/sim.log 2>&1; status=$$?; \
	  tail -n 3 $(RESETX_DIR)/resetx/sim.log; [ $$status -eq 0 ] && grep -q "^PASS" $(RESETX_DIR)/resetx/sim.log \
	  && echo pass > $(RESETX_DIR)/resetx.status
