# The flow includes this file from its own folder, so paths are made absolute
TNB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = tnb_top
export DESIGN_NICKNAME = tnb

# SOURCES
TNB_FILELIST := $(TNB_ROOT)/rtl/tnb.f
export VERILOG_FILES = $(addprefix $(TNB_ROOT)/,$(shell sed -e 's://.*$$::' -e '/^[[:space:]]*[-+]/d' $(TNB_FILELIST)))
export SDC_FILE = $(TNB_ROOT)/syn/constraint.sdc
export VERILOG_DEFINES = -D TNB_ASAP7_MACROS

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export TMPDIR = /tmp

# MACROS
TNB_MACROS = fakeram7_256x32 fakeram7_256x256 fakeram7_64x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(TNB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TNB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macro libraries have a single corner, so the same files serve both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# The outputs of tnb_cont come straight from flops on a short clock tree, so hold repair adds
# about three buffers for each cell of logic, and detailed placement finds no room for them at 40 %.
# The eight macros of tnb_npt_buf have all their data pins on one edge. The macro placer put pin
# edges facing each other across the 4 um between halos, where global routing overflowed, so the
# script places them in two columns at the sides with their pins toward the middle, and a wide
# halo keeps cells off the pins. The ports go on the top and bottom edges between the columns.
ifeq ($(DESIGN_NAME),tnb_npt_buf)
export DIE_AREA = 0 0 180 222
export CORE_AREA = 2 2 178 220
export MACRO_PLACEMENT_TCL = $(TNB_ROOT)/syn/pnr_macros.tcl
export MACRO_PLACE_HALO = 10 2
export PLACE_PINS_ARGS = -exclude left:* -exclude right:* -exclude top:0-38 -exclude top:142-180 \
	-exclude bottom:0-38 -exclude bottom:142-180
else ifeq ($(DESIGN_NAME),tnb_cont)
export CORE_UTILIZATION = 20
else
export CORE_UTILIZATION = 40
endif

# TIMING REPAIR
# Hold is repaired 20 ps past zero, because the parasitics of detailed routing took up to 16 ps
# of hold slack at the fast corner from a tnb_cont that met hold after global routing
export HOLD_SLACK_MARGIN = 20

# LAYOUT HOOKS
export PRE_CTS_TCL = $(TNB_ROOT)/syn/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(TNB_ROOT)/syn/pnr_hold.tcl
export POST_FINAL_REPORT_TCL = $(TNB_ROOT)/syn/pnr_timing.tcl
