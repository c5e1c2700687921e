# REFERENCE MODEL
MODEL_DIR := dv/model
MODEL_BUILD = $(BUILD)/model
MODEL_SOURCES := $(MODEL_DIR)/tk_model.cc
MODEL_HEADERS := $(MODEL_DIR)/tk_model.h
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR) -Idv/common

# Every loop kernel and the self-modifying program, with their commit logs
MODEL_KERNELS = $(foreach loop,$(SW_LOOPS),--kernel sw/loops/$(loop).elf $(SW_BUILD)/$(loop).commits) \
	--kernel sw/smc/patch.elf $(SW_BUILD)/patch.commits

.PHONY: model-check

model-check: $(MODEL_BUILD)/model_check $(SW_PROGRAMS) $(SW_COMMITS)
	$(if $(SW_LOOPS),,$(error model-check needs the program list of sw/sw.mk))
	$(MODEL_BUILD)/model_check --work $(MODEL_BUILD) --seed $(SEED) $(MODEL_KERNELS)

$(MODEL_BUILD)/model_check: $(MODEL_DIR)/model_check.cc $(MODEL_SOURCES) $(MODEL_HEADERS) dv/common/tk_program.cc dv/common/tk_program.h
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ $(filter %.cc,$^)
