export PLATFORM = asap7
export DESIGN_NICKNAME = kt_rx_mm_runt_filter
export DESIGN_NAME = kt_rx_mm_runt_filter_flat
export SDC_FILE = $(DESIGN_DIR)/../kt_rx_mm_runt_filter.sdc

# Slow corner for setup, fast corner for hold.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# Reset inputs are timed once placement has built their trees.
export KT_TIME_RESETS = 1
