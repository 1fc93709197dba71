export PLATFORM = asap7
export DESIGN_NICKNAME = kt_bm_cell_ram
export DESIGN_NAME = kt_bm_cell_ram_flat
export SDC_FILE = $(DESIGN_DIR)/../kt_bm_cell_ram.sdc

# RAM macros, with typical timing only, which serves both corners.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_256x256.lib $(LIB_DIR)/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for setup, fast corner for hold.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The macros are placed by hand, the two halves of each bank facing a wide channel. At 25 %
# with the macros placed by the flow, the die was some 600 um wide and the clock tree
# reached its registers 470 to 910 ps late, which no port budget can take. At 40 % the
# channels between single columns were too narrow for global routing.
export MACRO_PLACEMENT_TCL = $(DESIGN_DIR)/macros.tcl
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.50

# Reset inputs are timed once placement has built their trees.
export KT_TIME_RESETS = 1
