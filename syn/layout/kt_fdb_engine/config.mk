export PLATFORM = asap7
export DESIGN_NICKNAME = kt_fdb_engine
export DESIGN_NAME = kt_fdb_engine_flat
export SDC_FILE = $(DESIGN_DIR)/../kt_fdb_engine.sdc

# Slow corner for setup, fast corner for hold.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The engine has 3,699 pins, more than a die of its cells can hold at every second
# track, so pins take every track and the die is larger.
export CORE_UTILIZATION = 30
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PLACE_DENSITY = 0.55

# Reset inputs are timed once placement has built their trees.
export KT_TIME_RESETS = 1
