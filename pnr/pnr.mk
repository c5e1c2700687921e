# UNITS
# The full front end is past the limit of 40,000 cells for a block laid out
# whole, so units are laid out one at a time. A unit too large at its shipped
# size is laid out at a size that the tests build (PARAM_BUILDS in
# dv/tests.mk).
PNR_UNITS ?= tk_path_ctrl tk_decoder tk_uop_queue tk_ftq tk_aligner tk_icache tk_uop_cache_data
PNR_PARAMETERS_tk_uop_queue = ENTRIES=24

# BUILD
PNR_DIR = $(BUILD)/pnr
PNR_CORES ?= 2
