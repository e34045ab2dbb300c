# Layout of one Anandpur-ASW block on ASAP7 (BLOCK names its top module)
ASW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
# (BLOCK_TOP where the block is a module under other parameters)
BLOCK ?= asw_out_strip
BLOCK_TOP ?= $(BLOCK)
BLOCK_DIR ?= $(ASW_ROOT)/build/pnr/$(BLOCK)

export PLATFORM = asap7
export DESIGN_NAME = $(BLOCK_TOP)
export DESIGN_NICKNAME = $(BLOCK)
export SYNTH_NETLIST_FILES = $(BLOCK_DIR)/$(BLOCK).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(ASW_ROOT)/syn/asw.sdc

# Every macro that the RAM wrapper can pick
MACROS := $(basename $(notdir $(shell grep -v '^#' $(ASW_ROOT)/rtl/common/macros/macros.f)))
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# The register-file macros carry all their pins (about 200) on one edge. We
# keep 5 um around each macro, and a sparser core to hold the halos, to give
# those edges room. With 2 um halos the scatter unit's 85 macros were packed
# 2.6 um apart.
export CORE_UTILIZATION ?= 25
export PLACE_DENSITY ?= 0.60
# The tile cache's crossbar between 16 banks of macros does not route at 25%.
# At 20% with 5 um halos the macro placer set RAMs side by side, one's pin
# column 5 um from the back of the next, and the router shorted its wires in
# that gap, so the tile cache's RAMs keep 10 um.
export MACRO_PLACE_HALO = 5 5
ifeq ($(BLOCK),asw_tc)
export CORE_UTILIZATION = 20
export MACRO_PLACE_HALO = 10 10
endif
# The command processor has 21,052 port bits in both builds, which take 98%
# of the tracks along its die edge. The macro placer put one of its staging
# macros in a corner against the edge, and the 350 pins behind it shorted in
# the 1 um left between macro and edge, so its macros stay 20 um inside. The
# tile cache's RAMs lined every edge of its die, with the response pins placed
# behind them, so they take the same fence.
ifneq ($(filter asw_cmd asw_cmd_mv asw_tc,$(BLOCK)),)
export PRE_MACRO_PLACE_TCL = $(ASW_ROOT)/syn/macro_fence.tcl
endif

# The scheduler and the AXI engine have over 10,000 port bits, more than every
# second track along the die edge holds, so pins may take every track
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is repaired with 40 ps in hand for the change from estimated to
# routed wires. With 10 ps the gradient unit missed hold by 8 ps at BC after
# detailed routing, into a write data pin of one of its RAM macros, and with
# 25 ps the scatter unit missed by 8 ps from its read completion port, whose
# hold had been repaired to 25 ps on the global routes.
export HOLD_SLACK_MARGIN = 40

# Hooks
export PRE_FLOORPLAN_TCL = $(ASW_ROOT)/syn/reset_untimed.tcl
export POST_MACRO_PLACE_TCL = $(ASW_ROOT)/syn/macro_pin_tracks.tcl
export PRE_CTS_TCL = $(ASW_ROOT)/syn/clock_tree_timing.tcl
export POST_CTS_TCL = $(ASW_ROOT)/syn/cts_hold.tcl
export POST_FINAL_REPORT_TCL = $(ASW_ROOT)/syn/block_checks.tcl

export NUM_CORES ?= 4
