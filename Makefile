SHELL := bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := test

# SETTINGS
# Fragments compile with $(VERILATOR), write below $(BUILD) and read the
# design from $(RTL_LIST), so that sim4 and the mutants can reuse them.
SEED ?= 11
JOBS ?= $(shell nproc)
BUILD ?= build
VERILATOR ?= verilator
TOP := tk_frontend
RTL_LIST := rtl/tk_frontend.f

# DESIGN FILES
RTL_SOURCES := $(addprefix rtl/,$(filter %.sv,$(file < $(RTL_LIST))))
RTL_MODULES := $(basename $(notdir $(filter-out %_pkg.sv,$(RTL_SOURCES))))

# The RAM macros are linted and simulated with their own models, and kept as
# black boxes by synthesis.
MACRO_MODELS := $(sort $(wildcard dv/models/fakeram*.sv dv/models/fakeregfile*.sv))
MACROS := $(basename $(notdir $(MACRO_MODELS)))

export SEED JOBS BUILD
$(shell mkdir -p $(BUILD))

# VERILATOR C++
# Code that runs once (construction, initial blocks, settling) is compiled
# without optimization, since at -O2 it takes half of every build and saves
# nothing at run time. The evaluation code and the harnesses are at -O2.
# Output files are never grouped, because Verilator otherwise concatenates
# them by the number of build jobs, and one changed line would then
# recompile a whole group.
VERILATOR_CXX := --output-groups 0 -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2

# Every Verilator build compiles through ccache when it is installed. The
# cache sits below the build folder, so that no HOME is needed, and paths
# inside the tree are hashed relative to its top. A mutant copy of the tree
# then reuses the test build's objects and recompiles only the files that its
# changed line reaches.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# FRAGMENTS
-include sw/sw.mk
-include dv/model/model.mk
-include dv/tests.mk
-include dv/aligner/aligner.mk
-include dv/uop_cache/uop_cache.mk
-include dv/murphi/model.mk
include syn/synth.mk
include tools/tools.mk

define missing_fragment
	@echo "$@: $(1) is missing, so this check cannot run" >&2
	@exit 1
endef

ifeq ($(wildcard dv/tests.mk),)
test-top:
	$(call missing_fragment,dv/tests.mk)
endif

ifeq ($(wildcard dv/aligner/aligner.mk),)
test-aligner:
	$(call missing_fragment,dv/aligner/aligner.mk)
endif

ifeq ($(wildcard dv/uop_cache/uop_cache.mk),)
test-uop-cache:
	$(call missing_fragment,dv/uop_cache/uop_cache.mk)
endif

ifeq ($(wildcard dv/model/model.mk),)
model-check:
	$(call missing_fragment,dv/model/model.mk)
endif

ifeq ($(wildcard dv/murphi/model.mk),)
model:
	$(call missing_fragment,dv/murphi/model.mk)
endif

# Targets that fragments define stay off this list, so that a fragment
# without them fails rather than passing empty.
.PHONY: lint lint-slang test elab sim4 mutants mutants-ci mutants-equiv
.PHONY: coverage formal synth pnr clean

# LINT
# Every module of the design is also linted as a top of its own.
lint: lint-slang $(addprefix lint-verilator-,$(RTL_MODULES))

lint-verilator-%:
	verilator --lint-only -Wall --quiet --top-module $* rtl/lint/verilator.vlt -F $(RTL_LIST) $(MACRO_MODELS)

lint-slang:
	slang -f rtl/lint/slang.f -F $(RTL_LIST) $(MACRO_MODELS)

# TESTS
test: model-check test-aligner test-uop-cache test-top

sim4:
	$(MAKE) test BUILD=$(BUILD)/sim4 VERILATOR='$(SIM4_VERILATOR)'

mutants:
	dv/mutants/run.sh

mutants-ci:
	dv/mutants/run.sh --ci

mutants-equiv:
	dv/mutants/equiv.sh --record $$(awk -F'\t' '$$2 != "" { print $$1 }' dv/mutants/equivalent.tsv)

# SYNTHESIS LINT
elab:
	mkdir -p $(BUILD)/elab
	$(ELAB) 2>&1 | tee $(BUILD)/elab/elab.log

# SYNTHESIS
# Synthesis at the slow corner, then a summary of its timing and area reports.
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set, so the cell libraries cannot be found" >&2; exit 1; }
	mkdir -p $(SYN_DIR)
	$(SYNTH) 2>&1 | tee $(SYN_DIR)/synth.log
	python3 syn/timing_summary.py $(SYN_DIR)

# NOT BUILT YET
coverage formal pnr:
	@echo "$@: not built yet" >&2
	@exit 1

clean:
	rm -rf $(BUILD)
