# SLOW CORNER
# ASAP7 RVT cells at SS, 0.63 V and 100 C, as the layout flow's CORNER WC.
# The fakeram macros have one timing view, which serves every corner.
SYN_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR = $(SYN_PLATFORM_DIR)/lib/NLDM
SYN_CELL_LIBS = $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS = $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(filter-out %_model,$(MACROS))))

# The platform's own list. Clock gates are placed by the wrapper only.
SYN_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The micro-op cache tags sit in flops, because every way of a set is compared
# at once. The limit covers them at the largest build of 64 sets by 8 ways.
SYN_MEMORY_MAX_BITS = 65536

# DESIGN
SYN_SDC = syn/tk_frontend.sdc
SYN_RESET = rst_ni
SYN_INCLUDE = rtl
SYN_DIR = $(BUILD)/synth

# BUILD
# Synthesis aims 10% inside every register-to-register path. Its own layout
# estimate is a few percent kinder than the timing report, and placement and
# the clock tree lose more.
SYN_PATH_MARGIN = 0.10
SYN_EFFORT = medium
SYN_REPORT_PATHS = 50
SYN_REPORT_ENDPOINTS = 2000
