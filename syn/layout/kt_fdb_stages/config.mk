export PLATFORM = asap7
export DESIGN_NICKNAME = kt_fdb_stages
export DESIGN_NAME = kt_fdb_stages_flat
export SDC_FILE = $(DESIGN_DIR)/../kt_fdb_stages.sdc

# Slow corner for setup, fast corner for hold.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The stages have about 3,000 pins, most of them the CAM from the engine, and few
# cells, so the die is sized for the pins, which take every track.
export CORE_UTILIZATION = 10
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY = 0.55

# Reset inputs are timed once placement has built their trees.
export KT_TIME_RESETS = 1
