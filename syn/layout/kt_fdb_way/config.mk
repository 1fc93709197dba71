export PLATFORM = asap7
export DESIGN_NICKNAME = kt_fdb_way
export DESIGN_NAME = kt_fdb_way_flat
export SDC_FILE = $(DESIGN_DIR)/../kt_fdb_way.sdc

# RAM macros, with typical timing only, which serves both corners.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for setup, fast corner for hold.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The four macros take most of the area, so the utilization counts them too.
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
