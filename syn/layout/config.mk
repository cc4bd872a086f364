# Unit layout configuration
# Every unit is laid out from this one file. The make variable UNIT names the
# unit, TOP its top module where the two differ, and WORK_HOME is the unit's
# build folder, which holds the netlist of synthesis in synth/.

LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7

# Design and netlist
export PLATFORM = asap7
export DESIGN_NAME = $(or $(TOP),$(UNIT))
export DESIGN_NICKNAME = $(UNIT)
export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/$(UNIT).v
export SDC_FILE = $(LAYOUT_DIR)/constraint.sdc

# RAM macros
MACROS = fakeram7_2048x39 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(ASAP7_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(ASAP7_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fakeram.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
# Repair and the final report time both corners. CORNER picks the libraries
# of the steps that read one set only.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.20

# Units bound by their pins
# The frame multiplexer has 814 port bits on 98 um2 of cells, more than the
# edge of a half-full core holds, so its core is made larger.
ifeq ($(UNIT),xt_frame_mux)
export CORE_UTILIZATION = 25
endif

# The tracker's live and handoff controls carry whole contexts on their
# ports (1,690 and 2,730 bits on about 400 um2 of cells), and its strobe
# control 1,222 bits on 250 um2, so their cores are made larger still.
ifneq ($(filter $(UNIT),xt_trk_live xt_trk_handoff),)
export CORE_UTILIZATION = 8
endif
ifeq ($(UNIT),xt_trk_strobe)
export CORE_UTILIZATION = 25
endif

# The loop processor takes two dumps, a context and the settings on its
# ports (2,951 bits on about 2,600 um2), one more than a half-full core
# edge holds, so its core is made a little larger.
ifeq ($(UNIT),xt_trk_loop)
export CORE_UTILIZATION = 40
endif

# The tracker's own logic has the pins of its child modules as ports, 7,982
# port bits on 226 um2 of cells, so its die is set by the edge that these
# pins need, about 6 pins per um.
ifeq ($(UNIT),xt_trk_top_logic)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 330 330
export CORE_AREA = 2 2 328 328
endif

# Timing repair
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 10

# Corner timing of the routed design
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/corners.tcl
