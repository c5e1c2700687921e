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
# nothing at run time. The evaluation code and the top-level harness are at
# -O2, and the unit testbenches at -O1, which cuts their build time by about
# a quarter and adds at most two seconds to their runs.
# Output files are never grouped, because Verilator otherwise concatenates
# them by the number of build jobs, and one changed line would then
# recompile a whole group.
# Generated functions are split at 2,000 statements. Unsplit, the largest
# function of the top level has about 40,000 lines, and its file alone took
# a minute at -O2. Split, the top-level harness builds in two thirds of the
# CPU time, and the longest directed test runs up to a fifth slower.
verilator_cxx = --output-groups 0 --output-split-cfuncs 2000 \
	-MAKEFLAGS OPT_FAST=$(1) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=$(1)
VERILATOR_CXX := $(call verilator_cxx,-O2)
UNIT_VERILATOR_CXX := $(call verilator_cxx,-O1)

# Under a parallel make, Verilator's own make joins the caller's job server
# through MAKEFLAGS and leaves out its -j, so that parallel builds share the
# caller's slots. Verilation itself stays on one thread. No recipe is marked
# with a plus for the job server, because the mutant script asks make -q for
# a run's prerequisites, and a marked recipe would run there.
VERILATOR_JOBS = --build-jobs $(1) --verilate-jobs 1

# A make started from a recipe takes $(JOBS) slots of its own only when no
# job server runs above it.
PARALLEL = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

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

# A run of a coverage build writes its counts to the file named here, and
# every other run writes none.
coverage_file = $(if $(COVERAGE),+verilator+coverage+file+$(1))

# FRAGMENTS
-include sw/sw.mk
-include dv/model/model.mk
-include dv/tests.mk
-include dv/aligner/aligner.mk
-include dv/uop_cache/uop_cache.mk
-include dv/murphi/model.mk
-include dv/formal/formal.mk
include syn/synth.mk
include pnr/pnr.mk
include tools/tools.mk
-include dv/gate/gate.mk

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

ifeq ($(wildcard dv/formal/formal.mk),)
formal:
	$(call missing_fragment,dv/formal/formal.mk)
endif

# Targets that fragments define stay off this list, so that a fragment
# without them fails rather than passing empty.
.PHONY: lint lint-slang test elab sim4 mutants mutants-equiv
.PHONY: coverage formal synth pnr clean

# LINT
# Every module of the design is also linted as a top of its own.
lint: lint-slang $(addprefix lint-verilator-,$(RTL_MODULES))

lint-verilator-%:
	verilator --lint-only -Wall --quiet --top-module $* rtl/lint/verilator.vlt -F $(RTL_LIST) $(MACRO_MODELS)

lint-slang:
	slang -f rtl/lint/slang.f -F $(RTL_LIST) $(MACRO_MODELS)

# TESTS
# The four parts build and run under one make with JOBS slots, so that one
# part's builds overlap another's runs, and every part runs and reports even
# after another fails. The top level is named first because its harness
# build and its runs take longest.
TEST_PARTS := test-top test-uop-cache test-aligner model-check

test:
	@$(MAKE) --no-print-directory -k -O $(PARALLEL) $(TEST_PARTS)

# The four-state simulator runs the harness slower than Verilator, so its
# runs get a longer time limit.
SIM4_TIMEOUT ?= 600

sim4:
	$(MAKE) test BUILD=$(BUILD)/sim4 VERILATOR='$(SIM4_VERILATOR)' HARNESS_TIMEOUT=$(SIM4_TIMEOUT)

mutants:
	dv/mutants/run.sh

mutants-equiv:
	dv/mutants/prove.sh --record $$(cut -f1 dv/mutants/equivalent.tsv)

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

# COVERAGE
# Line, branch and cover point coverage of rtl/ over the runs of make test,
# from one build of the top-level harness and one of each unit testbench at
# its shipped size. The parameter builds and the other micro-op cache sizes
# are left out. Every run writes its own file, and the files are merged
# before the report. The runs get a longer time limit, because the counters
# slow them down.
COVERAGE_BUILD = $(BUILD)/coverage
COVERAGE_VERILATOR = $(VERILATOR) --coverage-line --coverage-user
COVERAGE_TIMEOUT ?= 400
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.tsv
COVERAGE_LINES := 90
COVERAGE_BRANCHES := 90

coverage:
	@mkdir -p $(COVERAGE_BUILD)
	@rm -rf $(COVERAGE_BUILD)/aligner/coverage.dat.* $(COVERAGE_BUILD)/uop_cache/*/coverage.dat.* $(COVERAGE_BUILD)/merged.dat
	@status=0; $(MAKE) --no-print-directory -k -O $(PARALLEL) test-top test-aligner test-uop-cache \
		BUILD=$(COVERAGE_BUILD) VERILATOR='$(COVERAGE_VERILATOR)' COVERAGE=1 UOP_CACHE_SIZES=32x8 \
		PARAM_BUILDS= HARNESS_TIMEOUT=$(COVERAGE_TIMEOUT) > $(COVERAGE_BUILD).log 2>&1 || status=$$?; \
	grep -E '^(FAILED|FAIL|KNOWN ISSUE|known issues|[0-9]+ passed|test-aligner|test-uop-cache)' $(COVERAGE_BUILD).log || true; \
	[ $$status = 0 ] || echo "coverage: a run failed or did not build, so its counts are missing ($(COVERAGE_BUILD).log)"; \
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/harness/runs/*.dat \
		$(COVERAGE_BUILD)/aligner/coverage.dat.* $(COVERAGE_BUILD)/uop_cache/*/coverage.dat.*; \
	python3 dv/coverage/report.py --lines $(COVERAGE_LINES) --branches $(COVERAGE_BRANCHES) \
		--exclusions $(COVERAGE_EXCLUSIONS) --missed $(COVERAGE_BUILD)/missed.txt $(COVERAGE_BUILD)/merged.dat \
		&& [ $$status = 0 ]

# LAYOUT
# The units are laid out one after another. Each is synthesized alone, taken
# through the layout flow and proved equal to its RTL, and its reports are
# read. A unit that fails does not stop the next.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set, so the flow cannot be found" >&2; exit 1; }
	@failed=; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	python3 pnr/layout_report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS)); \
	test -z "$$failed" || { echo "pnr: failed:$$failed" >&2; exit 1; }

pnr-%:
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	date +%s > $(PNR_DIR)/$*/start
	echo '$(PNR_PARAMETERS_$*)' > $(PNR_DIR)/$*/size
	$(call synth_command,$*,$(PNR_DIR)/$*/synth,$(PNR_PARAMETERS_$*)) > $(PNR_DIR)/$*/synth.log 2>&1
	$(call pnr_flow,$*,$(PNR_DIR)/$*,$(PNR_DIR)/$*/synth/$*.v) > $(PNR_DIR)/$*/flow.log 2>&1
	$(call pnr_equiv,$*,$(PNR_DIR)/$*,$(PNR_PARAMETERS_$*)) > $(PNR_DIR)/$*/equiv.log 2>&1
	date +%s > $(PNR_DIR)/$*/end
	python3 pnr/layout_report.py $(PNR_DIR)/$*

# A unit's synthesis alone, to size it before a layout.
pnr-synth-%:
	mkdir -p $(PNR_DIR)/$*
	$(call synth_command,$*,$(PNR_DIR)/$*/synth,$(PNR_PARAMETERS_$*)) > $(PNR_DIR)/$*/synth.log 2>&1
	python3 syn/timing_summary.py $(PNR_DIR)/$*/synth

clean:
	rm -rf $(BUILD)
