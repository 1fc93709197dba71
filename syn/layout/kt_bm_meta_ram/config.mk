export PLATFORM = asap7
export DESIGN_NICKNAME = kt_bm_meta_ram
export DESIGN_NAME = kt_bm_meta_ram_flat
export SDC_FILE = $(DESIGN_DIR)/../kt_bm_meta_ram.sdc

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

# The 32 macros take most of the area, so the utilization counts them too. The die is
# sized for eight columns of four macros.
export CORE_UTILIZATION = 25
export PLACE_DENSITY = 0.55

# Reset inputs are timed once placement has built their trees.
export KT_TIME_RESETS = 1

# The macros are placed by hand, each column with its pins facing a channel of its own. At
# 40 % with the macros placed by the flow, the router left 4,697 DRC violations, most of
# them between the macros' pins and the supply wires.
export MACRO_PLACEMENT_TCL = $(DESIGN_DIR)/macros.tcl
