export PLATFORM = asap7
export DESIGN_NICKNAME = kt_bm_egress
export DESIGN_NAME = kt_bm_egress_flat
export SDC_FILE = $(DESIGN_DIR)/../kt_bm_egress.sdc

# RAM macros, with typical timing only, which serves both corners.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for setup, fast corner for hold.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# At 40 % with the flow's own macro placement the router left 3,167 DRC violations
# around the pins and macros. At 25 % with the columns below the clock tree reached the
# registers up to 567 ps late, and hold repair at the inputs stopped short. At 36 % the
# core is about 234 um wide, near the smallest on which six macros stand in each column.
export CORE_UTILIZATION = 36
export PLACE_DENSITY = 0.50

# Reset inputs are timed once placement has built their trees.
export KT_TIME_RESETS = 1

# The macros are placed by hand, each with its pins facing a channel of its own, because
# the router left its DRC violations at the pins of macros that the flow had placed close
# together.
export MACRO_PLACEMENT_TCL = $(DESIGN_DIR)/macros.tcl
