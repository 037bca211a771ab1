# Layout of rdg_cicq and its units on ASAP7, for the stock flow
# The make target gives DESIGN_NAME, DESIGN_NICKNAME and the synthesized
# netlist (SYNTH_NETLIST_FILES). The netlist comes from our own synthesis run,
# so the flow's synthesis step only copies it in.

export PLATFORM = asap7
export DESIGN_NAME ?= rdg_cicq
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))rdg_cicq.sdc

# Register-file macros of the platform
PNR_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
# Repair and sign-off at the slow (WC) and fast (BC) corners. The macros
# have one Liberty view, which serves both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON ?= 0.10
export MACRO_PLACE_HALO = 2 2

# Pins on every track of the pin layers, because some units have over two
# thousand ports on a small core
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# The drain sequencer (11,086 ports) and the occupancy lookup of the queue
# manager (6,184) have few cells for their ports when laid out alone, so
# their cores are sized by the edge that the pins need.
ifeq ($(DESIGN_NICKNAME),drain_layout)
export CORE_UTILIZATION = 4
endif
ifeq ($(DESIGN_NICKNAME),qm_occupancy_layout)
export CORE_UTILIZATION = 12
endif

# Timing repair
# Repair every failing endpoint, and leave a little margin so that the
# slack stays positive after extraction of the routed wires.
export TNS_END_PERCENT = 100
export SETUP_SLACK_MARGIN ?= 10
export HOLD_SLACK_MARGIN ?= 10

# The repair on the extracted wires of the routed design, before the fillers,
# keeps the same margins. The flow drops its own margin variables after the
# global route, so they are handed on under names of the project.
export RDG_ROUTED_SETUP_MARGIN = $(SETUP_SLACK_MARGIN)
export RDG_ROUTED_HOLD_MARGIN = $(HOLD_SLACK_MARGIN)

# Figures per corner, unrouted nets and the routed check of every net
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final_figures.tcl
