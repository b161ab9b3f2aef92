# Layout of one Perugia-GNN block on ASAP7

# Block
# The make target sets DESIGN_NAME, the synthesized netlist and the constraints.
export PLATFORM = asap7
export DESIGN_NAME ?= pgn_host_if
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# Memory macros that the netlist instantiates
PNR_MACROS := $(sort $(shell grep -ohE '^ *fake(ram|regfile)[0-9a-z_]+ ' $(PNR_NETLIST) 2> /dev/null))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO ?= 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Pins on two layer pairs, PNR_PIN_TRACKS tracks apart, for blocks with wide ports
PNR_PIN_TRACKS ?= 1
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance $(PNR_PIN_TRACKS) -min_distance_in_tracks

# A second hold repair after the clock tree, for a block that sets its own buffer limit
PNR_HOLD_LIMIT ?=
ifneq ($(PNR_HOLD_LIMIT),)
export PNR_HOLD_LIMIT
export POST_CTS_TCL = $(PNR_HOME)/hold.tcl
endif

# Per-corner slack and routing checks after the final report
export POST_FINAL_REPORT_TCL = $(PNR_HOME)/signoff.tcl
