# OpenROAD flow settings for the detector on ASAP7
# Run from a work folder: make -f $FLOW_HOME/Makefile DESIGN_CONFIG=<repo>/syn/config.mk
DH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
# Build (2x2, 4x4, 8x8) and top; a unit is laid out alone by its module name, under its own name
# from syn/units.txt, which also names its results folder
DH_BUILD ?= 4x4
DH_TOP ?= dh_mimo_top
DH_UNIT ?= $(DH_TOP)

export PLATFORM = asap7
export DESIGN_NAME = $(DH_TOP)
export DESIGN_NICKNAME = $(DH_UNIT)

export VERILOG_FILES = $(addprefix $(DH_ROOT)/,$(shell grep -v -e '^+' -e '^-' -e '^$$' $(DH_ROOT)/rtl/dh_mimo.f))
export VERILOG_INCLUDE_DIRS = $(DH_ROOT)/rtl
export VERILOG_DEFINES = $(patsubst +define+%,-D%,$(shell grep '^+define+' $(DH_ROOT)/rtl/build_$(DH_BUILD).f))
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(DH_ROOT)/syn/constraints.sdc

# Memory macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners, each with the macros' timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The estimator's symbol slots are 32 SRAM macros (89,000 um^2) beside 3,000 um^2 of cells, with about
# 1,000 pins, and their read data must leave flops and reach the pins by 15% of the period. Placed for
# 40% utilization, the macros spread over a large die and stood between the pins and the read data
# flops. So this unit gets a die that fits its macros, in columns above and below a band of cells
# across the middle, and its pins on the band's two ends, with the flops that drive them. The die is
# four pairs of macro columns wide (318 um) and four macros and an 80 um band high.
ifeq ($(DH_UNIT),est_slots)
export DIE_AREA = 0 0 327 432
export CORE_AREA = 1 1 326 431
export MACRO_PLACEMENT_TCL = $(DH_ROOT)/syn/macro_band.tcl
export IO_CONSTRAINTS = $(DH_ROOT)/syn/est_slots_ports.tcl
else
export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.60

# Reset timed from the clock tree on, and each corner's slacks and the routed nets reported at the end
export PRE_CTS_TCL = $(DH_ROOT)/syn/time_reset.tcl
export POST_FINAL_REPORT_TCL = $(DH_ROOT)/syn/corner_report.tcl
# Hold repair past the flow's cap on added buffers, after the clock tree
export POST_CTS_TCL = $(DH_ROOT)/syn/repair_hold.tcl
# Hold margin in picoseconds: routing and the repairs after the clock tree take back some of the padding
# at the fast corner, most at flop outputs (15 ps left up to 8 ps of hold misses there)
export HOLD_SLACK_MARGIN = 40
# Setup margin in picoseconds for every timing repair: hold padding otherwise stops at 0 ps of setup
# slack, and detailed routing then takes 1 to 4 ps more
export SETUP_SLACK_MARGIN = 10
