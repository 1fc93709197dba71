export PLATFORM = asap7
export DESIGN_NICKNAME = kt_egress_sched
export DESIGN_NAME = kt_egress_sched_flat
export SDC_FILE = $(DESIGN_DIR)/../kt_egress_sched.sdc

# Gate list RAM macros, with typical timing only, which serves both corners.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for setup, fast corner for hold.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# Reset inputs are timed once placement has built their trees.
export KT_TIME_RESETS = 1
