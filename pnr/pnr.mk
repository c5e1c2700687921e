# UNITS
# The full front end is past the limit of 40,000 cells for a block laid out
# whole, so units are laid out one at a time, each at a size that the tests
# build (PARAM_BUILDS in dv/tests.mk).
PNR_UNITS ?= tk_path_ctrl tk_decoder tk_uop_queue tk_ftq tk_uop_cache_data
PNR_PARAMETERS_tk_uop_queue = ENTRIES=24
PNR_PARAMETERS_tk_ftq = ENTRIES=8

# BUILD
PNR_DIR = $(BUILD)/pnr
PNR_CORES ?= 2
