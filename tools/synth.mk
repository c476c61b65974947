# Synthesis, layout and equivalence targets, included by the top-level Makefile

SYN_BUILD ?= $(BUILD)/syn
SYN_FILELIST ?= rtl/ym.f
SYN_MODELS_F ?= rtl/lib/macros/models.f
SYN_SDC ?= syn/ym_top.sdc
SYN_CONFIG ?= syn/config.mk
SYN_THREADS ?= $(shell nproc)

# Full-size synthesis of each unit in turn, because ym_top at Z_MAX 384 does not fit
# the memory of a shared build machine; SYN_TOPS=ym_top synthesizes the whole top.
# One whole decoder core (ym_dec, about 9 GB) times the paths between its units.
SYN_UNITS := ym_sched ym_shift ym_cnu ym_app ym_term ym_crc_wide \
  ym_front ym_part ym_ingress ym_rrec ym_harq ym_chbuf ym_out ym_budget ym_soft ym_drain ym_dec \
  ym_enc_front ym_enc_in ym_enc_core ym_enc_rm ym_enc_out ym_host_rd_arb ym_host_wr_arb
SYN_TOPS ?= $(SYN_UNITS)
SYN_Z_MAX ?= 384
SYN_PARAMS ?=

# Build parameters of each unit as its parent sets them in the default build
SYN_UNIT_PARAMS_ym_sched := DUAL_ISSUE=1
SYN_UNIT_PARAMS_ym_app := Z_MAX=$(SYN_Z_MAX) NUM_SLOTS=4 DUAL_ISSUE=1
SYN_UNIT_PARAMS_ym_cnu := Z_MAX=$(SYN_Z_MAX) NUM_SLOTS=4 DUAL_ISSUE=1
SYN_UNIT_PARAMS_ym_chbuf := Z_MAX=$(SYN_Z_MAX) DEC_CORES=2
SYN_UNIT_PARAMS_ym_out := Z_MAX=$(SYN_Z_MAX) DEC_CORES=2
SYN_UNIT_PARAMS_ym_budget := DEC_CORES=2
SYN_UNIT_PARAMS_ym_soft := Z_MAX=$(SYN_Z_MAX) DEC_CORES=2
SYN_UNIT_PARAMS_ym_dec := Z_MAX=$(SYN_Z_MAX) DUAL_ISSUE=1
SYN_UNIT_PARAMS_ym_enc_out :=
SYN_UNIT_PARAMS_ym_host_rd_arb :=
SYN_UNIT_PARAMS_ym_part := HARQ_CELLS=8
# Host write sources of ym_top: output, completions, soft output, encoder output and completions
HOST_WR_PARAMS := SOURCES=5 SOURCE_IDS='{1,2,3,6,7}
SYN_UNIT_PARAMS_ym_host_wr_arb := $(HOST_WR_PARAMS)
syn_params = $(if $(filter undefined,$(origin SYN_UNIT_PARAMS_$(1))),Z_MAX=$(SYN_Z_MAX),$(SYN_UNIT_PARAMS_$(1))) $(SYN_PARAMS)

# Layout at the reduced size one unit at a time, the decoder's units apart and
# the two host arbiters as the top level's own logic
PNR_BLOCKS ?= ym_front ym_part ym_ingress ym_rrec ym_harq ym_chbuf ym_sched ym_app ym_cnu ym_term ym_out \
  ym_host_wr_arb ym_budget ym_soft ym_drain ym_enc_front ym_enc_in ym_enc_core ym_enc_rm ym_enc_out \
  ym_host_rd_arb
PNR_Z_MAX ?= 96
PNR_PARAMS ?=

# Build parameters of each layout block as its parent sets them in the default build
PNR_BLOCK_PARAMS_ym_sched = DUAL_ISSUE=1
PNR_BLOCK_PARAMS_ym_app = Z_MAX=$(PNR_Z_MAX) NUM_SLOTS=4 DUAL_ISSUE=1
PNR_BLOCK_PARAMS_ym_cnu = Z_MAX=$(PNR_Z_MAX) NUM_SLOTS=4 DUAL_ISSUE=1
PNR_BLOCK_PARAMS_ym_chbuf = Z_MAX=$(PNR_Z_MAX) DEC_CORES=2
PNR_BLOCK_PARAMS_ym_out = Z_MAX=$(PNR_Z_MAX) DEC_CORES=2
PNR_BLOCK_PARAMS_ym_budget = DEC_CORES=2
PNR_BLOCK_PARAMS_ym_soft = Z_MAX=$(PNR_Z_MAX) DEC_CORES=2
PNR_BLOCK_PARAMS_ym_host_wr_arb = $(HOST_WR_PARAMS)
PNR_BLOCK_PARAMS_ym_host_rd_arb =
PNR_BLOCK_PARAMS_ym_part = HARQ_CELLS=8
PNR_BLOCK_PARAMS_ym_enc_out =
pnr_params = $(if $(filter undefined,$(origin PNR_BLOCK_PARAMS_$(1))),Z_MAX=$(PNR_Z_MAX),$(PNR_BLOCK_PARAMS_$(1))) $(PNR_PARAMS)
PNR_TIMEOUT ?= 7200
EQ_TIMEOUT ?= 3600
# Tables that a block keeps as modules of their own through synthesis and
# layout. The block is proved with them as black boxes, and each table is
# simulated against its RTL at every address.
SYN_KEEP_ym_sched := ym_sched_rom ym_sched_layer_rom
# The encoder's circulant generator reads the same table in plain order and
# leaves its slot and sign address unconnected
SYN_KEEP_ym_enc_core := ym_sched_rom
SYN_KEEP_PARAMS_ym_enc_core := READ_ORDER=0 CHECK_SLOT_SIGN=0
# A whole decoder core and the whole top keep the same tables apart, so that
# their timing reports see the scheduler as the layout builds it
SYN_KEEP_ym_dec := $(SYN_KEEP_ym_sched)
SYN_KEEP_ym_top := $(SYN_KEEP_ym_sched)
syn_keep = $(SYN_KEEP_$(1))
RESETX_CYCLES ?= 16
SYN_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

GATESYN ?= gatesyn
LAYPNR ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck
POPPY ?= poppy
# The environment of OpenROAD-flow-scripts names its flow folder
FLOW_HOME ?=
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

# Synthesize one block from a copy of its sources, which the equivalence
# checks read too, so that an edit during a run reaches none of its steps:
# $(call syn_run,TOP,PARAMS,OUT)
define syn_run
rm -rf $(3)/src; mkdir -p $(3)/src; \
for file in $$(grep -v '^\s*\(#\|//\|$$\)' $(SYN_FILELIST)); do \
  cp --parents $$file $(3)/src/ && echo $(abspath $(3))/src/$$file || exit 1; \
done > $(3)/files.f; \
(cd $(3)/src && find . -type f | sort | xargs sha256sum) > $(3)/sources.sha256; \
SYN_TOP=$(1) SYN_PARAMS="$(2)" SYN_KEEP="$(call syn_keep,$(1))" SYN_FILELIST=$(3)/files.f SYN_SDC=$(SYN_SDC) \
SYN_LIBS="$(SYN_LIBS)" SYN_LEFS="$(SYN_LEFS)" SYN_DONT_USE="$(SYN_DONT_USE)" \
SYN_THREADS=$(SYN_THREADS) SYN_OUT=$(3) \
/usr/bin/time -f "synth: %e s, %M kB" $(GATESYN) tools/synth.tcl > $(3)/synth.log 2>&1; \
status=$$?; grep -E "FLOW-04[06]|ERROR|synth: [0-9]" $(3)/synth.log; exit $$status
endef

.PHONY: synth pnr resetx gls

# Synthesize each module of SYN_TOPS in turn, then list the figures of all
SYN_DIRS = $(foreach t,$(SYN_TOPS),$(SYN_BUILD)/synth/$(t)_z$(SYN_Z_MAX))

synth: $(addsuffix /synth.result,$(SYN_DIRS))
	@tools/syn_summary.sh synth-total $(SYN_DIRS)

$(SYN_BUILD)/synth/%/synth.result: FORCE
	@$(SYN_MAKE) synth-block SYN_TOP=$(patsubst %_z$(SYN_Z_MAX),%,$*) SYN_DIR=$(SYN_BUILD)/synth/$*

.PHONY: synth-block
synth-block:
	@echo "synth: $(SYN_TOP) at Z_MAX $(SYN_Z_MAX) with $(strip $(call syn_params,$(SYN_TOP)))"
	@rm -f $(SYN_DIR)/synth.result $(SYN_DIR)/wns.rpt $(SYN_DIR)/area.rpt $(SYN_DIR)/cells.rpt
	-@$(call syn_run,$(SYN_TOP),$(call syn_params,$(SYN_TOP)),$(SYN_DIR))
	@tools/syn_summary.sh synth $(SYN_DIR) $(SYN_TOP) > $(SYN_DIR)/synth.result; cat $(SYN_DIR)/synth.result

# Layout of each block: synthesis, the stock flow under laypnr, sign-off checks
PNR_DIRS := $(foreach b,$(PNR_BLOCKS),$(SYN_BUILD)/pnr/$(b)_z$(PNR_Z_MAX))

pnr: $(addsuffix /pnr.result,$(PNR_DIRS))
	-@$(SYN_MAKE) resetx
	-@$(SYN_MAKE) gls GLS_START=random
	-@$(SYN_MAKE) gls GLS_START=x
	@tools/syn_summary.sh total $(RESETX_DIR) $(PNR_DIRS); status=$$?; \
	  for start in random x; do \
	    if [ -f $(RESETX_DIR)/gls/$(GLS_CASE)_$$start/gls.status ]; then echo "gls pass ym_top $(GLS_CASE) $$start"; \
	    else echo "gls FAIL ym_top $(GLS_CASE) $$start"; status=1; fi; \
	  done; exit $$status

$(SYN_BUILD)/pnr/%/pnr.result: FORCE
	@$(SYN_MAKE) pnr-block PNR_TOP=$(patsubst %_z$(PNR_Z_MAX),%,$*) PNR_DIR=$(SYN_BUILD)/pnr/$*

.PHONY: pnr-block pnr-synth pnr-layout pnr-signoff pnr-eqcheck
PNR_WORK = $(abspath $(PNR_DIR))/flow
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_TOP)/base
# Align the port clock with the tree from the floorplan on, through the flow's step hooks
PNR_CLOCK_HOOK = $(abspath tools/pnr_clocks.tcl)
# Keep the modules of a block with kept tables from the first step on
PNR_MODULES_HOOK = $(abspath tools/pnr_modules.tcl)
ORFS_MAKE = env PRE_FLOORPLAN_TCL=$(PNR_CLOCK_HOOK) PRE_CTS_TCL=$(PNR_CLOCK_HOOK) PRE_DETAIL_ROUTE_TCL=$(PNR_CLOCK_HOOK) \
  $(if $(call syn_keep,$(PNR_TOP)),PRE_SYNTH_TCL=$(PNR_MODULES_HOOK)) \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(SYN_CONFIG)) WORK_HOME=$(PNR_WORK) DESIGN_NAME=$(PNR_TOP) \
  SYN_NETLIST=$(abspath $(PNR_DIR))/synth/$(PNR_TOP).v OPENROAD_EXE=$(LAYPNR) \
  NUM_CORES=$(SYN_THREADS) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

pnr-block:
	@echo "pnr: $(PNR_TOP) at Z_MAX $(PNR_Z_MAX)"
	@rm -rf $(PNR_DIR)/*.status $(PNR_DIR)/*.log $(PNR_DIR)/eq
	-@$(SYN_MAKE) pnr-synth && echo pass > $(PNR_DIR)/synth.status
	-@[ -f $(PNR_DIR)/synth.status ] && $(SYN_MAKE) pnr-layout && echo pass > $(PNR_DIR)/layout.status
	-@[ -f $(PNR_DIR)/layout.status ] && $(SYN_MAKE) pnr-signoff && echo pass > $(PNR_DIR)/signoff.status
	-@[ -f $(PNR_DIR)/layout.status ] && $(SYN_MAKE) pnr-eqcheck && echo pass > $(PNR_DIR)/eqcheck.status
	@tools/syn_summary.sh pnr $(PNR_DIR) $(PNR_TOP) > $(PNR_DIR)/pnr.result; cat $(PNR_DIR)/pnr.result

pnr-synth:
	@$(call syn_run,$(PNR_TOP),$(call pnr_params,$(PNR_TOP)),$(PNR_DIR)/synth)

# Start the stock flow from the netlist; -o keeps it from resynthesizing
pnr-layout:
	@rm -rf $(PNR_WORK); mkdir -p $(PNR_RESULTS)
	@cp $(PNR_DIR)/synth/$(PNR_TOP).v $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYN_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr: layout in $(PNR_WORK)"
	@/usr/bin/time -f "layout: %e s, %M kB" timeout $(PNR_TIMEOUT) $(ORFS_MAKE) finish > $(PNR_DIR)/layout.log 2>&1; \
	  status=$$?; tail -n 3 $(PNR_DIR)/layout.log; exit $$status

pnr-signoff:
	@SIGNOFF_CLOCK_TCL=$(abspath tools/signoff_clocks.tcl) $(ORFS_MAKE) run RUN_SCRIPT=$(abspath syn/signoff.tcl) \
	  RUN_LOG_NAME_STEM=signoff > $(PNR_DIR)/signoff.log 2>&1; \
	  status=$$?; grep "^signoff" $(PNR_DIR)/signoff.log; exit $$status

# Prove the routed netlist equal to its RTL; eqcheck wants its inputs one folder below
pnr-eqcheck:
	@rm -rf $(PNR_DIR)/eq; mkdir -p $(PNR_DIR)/eq/in
ifneq ($(call syn_keep,$(PNR_TOP)),)
	@GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) POPPY=$(POPPY) tools/eq_tables.sh $(PNR_TOP) "$(call pnr_params,$(PNR_TOP))" \
	  "$(call syn_keep,$(PNR_TOP))" $(PNR_DIR)/synth/files.f $(PNR_DIR)/synth/$(PNR_TOP).v $(PNR_RESULTS)/6_final.v \
	  "$(SYN_LIBS)" "$(CELL_MODELS)" $(PNR_DIR)/eq $(EQ_TIMEOUT) $(SYN_THREADS) "$(SYN_KEEP_PARAMS_$(PNR_TOP))" \
	  > $(PNR_DIR)/eq.log 2>&1; \
	  status=$$?; grep -E "^(eqcheck:|table |tables:|eq_tables:)|Verdict" $(PNR_DIR)/eq.log; exit $$status
else
	@cp $(PNR_DIR)/synth/ref.v $(PNR_DIR)/synth/ref.v.boxes $(PNR_DIR)/eq/in/
	@cp -r $(PNR_DIR)/synth/stages $(PNR_DIR)/eq/in/stages
	@cp $(PNR_RESULTS)/6_final.v $(PNR_DIR)/eq/in/routed.v
	@tools/eq_job.sh $(PNR_TOP) "$(SYN_LIBS)" $(EQ_TIMEOUT) $(PNR_DIR)/synth/ref.findings $(SYN_THREADS) \
	  > $(PNR_DIR)/eq/job.yaml
	@echo "eqcheck: $(PNR_TOP) routed netlist against RTL"
	@cd $(PNR_DIR)/eq && /usr/bin/time -f "eqcheck: %e s, %M kB" $(EQCHECK) --config job.yaml > eqcheck.log 2>&1; \
	  status=$$?; tail -n 4 eqcheck.log; exit $$status
endif

# Synthesize the top at the layout size for the netlist tests, again whenever a source changes
RESETX_DIR = $(SYN_BUILD)/pnr/ym_top_z$(PNR_Z_MAX)
TOP_NETLIST = $(RESETX_DIR)/synth/ym_top.v
NETLIST_SOURCES := $(shell grep -v '^\s*\(#\|//\|$$\)' $(SYN_FILELIST)) $(SYN_SDC) tools/synth.tcl

# The netlist takes the time of its source copy, so that an edit made during the run
# is seen as newer and synthesized again.
$(TOP_NETLIST): $(NETLIST_SOURCES)
	@rm -f $(RESETX_DIR)/synth.status
	@$(SYN_MAKE) pnr-synth PNR_TOP=ym_top PNR_DIR=$(RESETX_DIR) && echo pass > $(RESETX_DIR)/synth.status \
	  && touch -r $(RESETX_DIR)/synth/sources.sha256 $@ || { rm -f $@; exit 1; }

# List the cell models, macro models, packages and netlist that a netlist test compiles:
# $(call netlist_files,NETLIST)
define netlist_files
printf '%s\n' $(abspath $(CELL_MODELS)); sed 's#^#$(CURDIR)/#' $(SYN_MODELS_F); \
grep '_pkg\.sv$$' $(SYN_FILELIST) | sed 's#^#$(CURDIR)/#'; echo $(abspath $(1))
endef

# Run the top's netlist from X through reset in the simulator
resetx: $(TOP_NETLIST)
	@rm -f $(RESETX_DIR)/resetx.status
	@mkdir -p $(RESETX_DIR)/resetx
	@echo "resetx: ym_top netlist from X, $(RESETX_CYCLES) reset cycles"
	@( $(call netlist_files,$(TOP_NETLIST)); echo $(CURDIR)/syn/ym_top_resetx_tb.sv ) > $(RESETX_DIR)/resetx/files.f
	@$(POPPY) sim -f $(RESETX_DIR)/resetx/files.f --top ym_top_resetx_tb --seed 1 -nospecify \
	  +cycles=$(RESETX_CYCLES) > $(RESETX_DIR)/resetx/sim.log 2>&1; status=$$?; \
	  tail -n 3 $(RESETX_DIR)/resetx/sim.log; [ $$status -eq 0 ] && grep -q "^PASS" $(RESETX_DIR)/resetx/sim.log \
	  && echo pass > $(RESETX_DIR)/resetx.status

# Run one top-level case on the top's netlist, from a random state of every
# register as make test starts the RTL, or from X with GLS_START=x. The
# testbench's build parameters are declared on a copy of the netlist, and its
# cover points, which probe inside the units, are left out.
GLS_CASE ?= smoke_bg1
GLS_START ?= random
GLS_DIR = $(RESETX_DIR)/gls/$(GLS_CASE)_$(GLS_START)
GLS_TIMEOUT ?= 4800
gls_start = $(if $(filter random,$(GLS_START)),$(call sim_random_state,ym_top))
GLS_PARAMETERS = parameter int unsigned Z_MAX = $(PNR_Z_MAX), parameter bit DUAL_ISSUE = 1, parameter bit HARQ_COMPAND = 1, \
  parameter int unsigned DEC_CORES = 2

gls: $(TOP_NETLIST)
	@rm -f $(GLS_DIR)/gls.status
	@mkdir -p $(GLS_DIR)
	@echo "gls: ym_top netlist, case $(GLS_CASE), $(GLS_START) start state"
	@$(PYTHON) dv/model/gen_case.py dv/tests/cases/$(GLS_CASE).yaml $(GLS_DIR) > $(GLS_DIR)/gen.log 2>&1 \
	  || { tail -n 3 $(GLS_DIR)/gen.log; exit 1; }
	@sed 's/^module ym_top(/module ym_top #($(GLS_PARAMETERS)) (/' $(TOP_NETLIST) > $(GLS_DIR)/ym_top.v
	@( $(call netlist_files,$(GLS_DIR)/ym_top.v); grep -v '^-f\|ym_tb_cover\.sv$$\|ym_tb_cover_cores\.sv$$\|ym_tb_cover_soft\.sv$$' dv/tb/files.f | sed 's#^#$(CURDIR)/#'; \
	   echo $(CURDIR)/syn/ym_tb_cover_empty.sv; echo $(CURDIR)/syn/ym_tb_cover_cores_empty.sv; \
	   echo $(CURDIR)/syn/ym_tb_cover_soft_empty.sv ) > $(GLS_DIR)/files.f
	@timeout $(GLS_TIMEOUT) $(POPPY) sim --timescale 1ns/1ps -f $(GLS_DIR)/files.f --top ym_tb --seed 1 -nospecify \
	  $(gls_start) -G Z_MAX=$(PNR_Z_MAX) +case_dir=$(GLS_DIR) $$(cat $(GLS_DIR)/sim_args 2>/dev/null) > $(GLS_DIR)/sim.log 2>&1; \
	  status=$$?; tail -n 3 $(GLS_DIR)/sim.log; [ $$status -eq 0 ] && grep -q "PASS $(GLS_CASE)" $(GLS_DIR)/sim.log \
	  && echo pass > $(GLS_DIR)/gls.status
