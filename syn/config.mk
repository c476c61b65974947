# Layout settings for OpenROAD-flow-scripts on ASAP7

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= ym_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE = $(SYN_DIR)ym_top.sdc

# Netlist from synthesis, never resynthesized here
export SYNTH_NETLIST_FILES ?= $(SYN_NETLIST)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)

# Memory macros behind the RAM wrappers
MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
         fakeram7_64x256 fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Time setup at the slow corner and hold at both. The macros have one
# Liberty view only, which both corners take.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement, with a block's own utilization, density or macro
# halo where it needs one. The host arbiters (about 4,000 and 330 pins), the
# soft-output drain (about 3,400 pins) and the partition unit (about 2,100
# pins) have little logic, so their dies are sized by the pin perimeter.
CORE_UTILIZATION_ym_host_wr_arb = 5
CORE_UTILIZATION_ym_host_rd_arb = 2
CORE_UTILIZATION_ym_drain = 3
CORE_UTILIZATION_ym_part = 12

export CORE_UTILIZATION ?= $(or $(CORE_UTILIZATION_$(DESIGN_NAME)),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= $(or $(PLACE_DENSITY_$(DESIGN_NAME)),0.60)
export MACRO_PLACE_HALO = $(or $(MACRO_PLACE_HALO_$(DESIGN_NAME)),2 2)

# Place the macros of a block by its own script where the macro placer leaves
# sides with pins facing each other across narrow channels
MACRO_PLACEMENT_TCL_ym_harq = $(SYN_DIR)ym_harq_macros.tcl
export MACRO_PLACEMENT_TCL = $(MACRO_PLACEMENT_TCL_$(DESIGN_NAME))

# Keep the module hierarchy of the netlist in a block whose tables synthesis
# keeps apart, so that the routed netlist still holds them as modules
OPENROAD_HIERARCHICAL_ym_sched = 1
OPENROAD_HIERARCHICAL_ym_enc_core = 1
export OPENROAD_HIERARCHICAL = $(or $(OPENROAD_HIERARCHICAL_$(DESIGN_NAME)),0)

# Spread the pins of the wide buses over two layers in each direction and
# three tracks apart, because at the default pitch of two tracks on one layer
# the router leaves shorts beside the pins
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 3 -min_distance_in_tracks

# Timing repair
# The SRAM write-data pins of ym_chbuf have a 50 ps hold time, and a repair
# margin of 5 ps left -2.4 ps after extraction
HOLD_SLACK_MARGIN_ym_chbuf = 20
export HOLD_SLACK_MARGIN ?= $(or $(HOLD_SLACK_MARGIN_$(DESIGN_NAME)),5)
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT = 100
