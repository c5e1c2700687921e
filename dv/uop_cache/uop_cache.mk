# MICRO-OP CACHE UNIT TESTBENCH
# One build per size (SETSxWAYS): the shipped size, both ends of the tested
# range and the formal size.
UOP_CACHE_BUILD = $(BUILD)/uop_cache
UOP_CACHE_SIZES := 32x8 8x4 64x8 4x2
UOP_CACHE_TIMEOUT ?= 900
UOP_CACHE_TOP := dv/uop_cache/tb_uop_cache.sv
UOP_CACHE_CXX := dv/uop_cache/tb_uop_cache.cc dv/uop_cache/uc_model.cc
UOP_CACHE_BINARIES = $(foreach size,$(UOP_CACHE_SIZES),$(UOP_CACHE_BUILD)/$(size)/Vtb_uop_cache)

# The unit's submodules and RAM wrapper are found by module name. Warnings
# do not stop the build, but an elaboration $error does.
UOP_CACHE_FLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Werror-USERERROR --top-module tb_uop_cache \
	+incdir+rtl -y rtl -y dv/models

# Pinned runs, as SIZE/SEED/TEST: one test at a seed at which it failed in a
# seed campaign, run with every test-uop-cache whatever SEED is
UOP_CACHE_PINNED := \
	32x8/1/abort_previous_line_notice \
	8x4/1/abort_previous_line_notice \
	64x8/1/abort_previous_line_notice \
	4x2/1/abort_previous_line_notice \
	8x4/2/random_smooth \
	8x4/8/random_backpressure \
	4x2/12/random_filter \
	32x8/80/random_invalidate \
	32x8/81/random_filter

# KNOWN ISSUES
# Tests that fail on a fault listed in the README's known issues, one reason
# each. A size whose every failing test is listed does not fail the target,
# and a listed test that passes is printed so that it can be taken off.
UOP_CACHE_KNOWN_FAILING :=

uop_cache_sets = $(word 1,$(subst x, ,$(1)))
uop_cache_ways = $(word 2,$(subst x, ,$(1)))

.PHONY: test-uop-cache

# Every size is built and run even after a failure, so that each one
# reports, and the sizes build and run in parallel. A size whose build
# fails leaves no status and fails.
UOP_CACHE_RUNS = $(foreach size,$(UOP_CACHE_SIZES),$(UOP_CACHE_BUILD)/$(size)/run.status \
	$(UOP_CACHE_BUILD)/$(size)/pinned.status)

test-uop-cache:
	@rm -f $(UOP_CACHE_RUNS)
	@$(MAKE) --no-print-directory -k $(PARALLEL) $(UOP_CACHE_RUNS) || true
	@status=0; for size in $(UOP_CACHE_SIZES); do \
		folder=$(UOP_CACHE_BUILD)/$$size; \
		if [ ! -f $$folder/run.status ]; then \
			echo "FAIL test-uop-cache $$size: the testbench or the unit does not build ($$folder/build.log)"; \
			status=1; continue; \
		fi; \
		for part in run pinned; do \
			cat $$folder/$$part.log; \
			code=$$(cat $$folder/$$part.status); \
			failing=$$(sed -n 's/^  failing: //p' $$folder/$$part.log | sort -u); \
			for name in $(UOP_CACHE_KNOWN_FAILING); do \
				if grep -q "^$$name .* pass (" $$folder/$$part.log; then \
					echo "KNOWN ISSUE PASSED: test-uop-cache $$size $$name passes, take it off UOP_CACHE_KNOWN_FAILING"; fi; \
			done; \
			[ "$$code" = 0 ] && continue; \
			unknown=$$(for name in $$failing; do [[ " $(UOP_CACHE_KNOWN_FAILING) " == *" $$name "* ]] || echo $$name; done); \
			if [ -n "$$failing" ] && [ -z "$$unknown" ] && [ "$$code" = 1 ]; then \
				echo "KNOWN ISSUE: test-uop-cache $$size $$part:" $$failing; \
			else echo "FAIL test-uop-cache $$size $$part: exit $$code" $$unknown; status=1; fi; \
		done; \
	done; exit $$status

# A testbench reached only through its run would otherwise be deleted as an
# intermediate file.
.PRECIOUS: $(UOP_CACHE_BUILD)/%/Vtb_uop_cache

$(UOP_CACHE_BUILD)/%/run.status: $(UOP_CACHE_BUILD)/%/Vtb_uop_cache
	@code=0; timeout $(UOP_CACHE_TIMEOUT) $< --seed $(SEED) $(call coverage_file,$(@D)/coverage.dat) > $(@D)/run.log 2>&1 || code=$$?; echo $$code > $@

# A pinned test that the binary does not know runs no test and fails.
$(UOP_CACHE_BUILD)/%/pinned.status: $(UOP_CACHE_BUILD)/%/Vtb_uop_cache
	@code=0; : > $(@D)/pinned.log; \
	for run in $(patsubst $*/%,%,$(filter $*/%,$(UOP_CACHE_PINNED))); do \
		seed=$${run%%/*}; test=$${run#*/}; \
		echo "pinned $* seed $$seed $$test" >> $(@D)/pinned.log; \
		timeout $(UOP_CACHE_TIMEOUT) $< --seed $$seed --only $$test $(call coverage_file,$(@D)/coverage.dat) \
			>> $(@D)/pinned.log 2>&1 || code=$$?; \
	done; echo $$code > $@

$(UOP_CACHE_BUILD)/%/Vtb_uop_cache: $(UOP_CACHE_TOP) $(UOP_CACHE_CXX) dv/uop_cache/uc_model.h dv/common/testbench.h dv/uop_cache/uop_cache.mk \
		rtl/tk_pkg.sv rtl/tk_ram_1p.sv $(wildcard rtl/tk_uop_cache*.sv rtl/*.svh) \
		$(MACRO_MODELS)
	@mkdir -p $(@D)
	$(VERILATOR) $(UOP_CACHE_FLAGS) -GSETS=$(call uop_cache_sets,$*) -GWAYS=$(call uop_cache_ways,$*) \
		$(call VERILATOR_JOBS,$(or $(JOBS),1)) -Mdir $(@D) -o Vtb_uop_cache \
		-CFLAGS "-std=c++17 -I$(abspath dv/uop_cache) -DUC_SETS_PARAM=$(call uop_cache_sets,$*) -DUC_WAYS_PARAM=$(call uop_cache_ways,$*)" \
		$(UNIT_VERILATOR_CXX) \
		rtl/tk_pkg.sv $(UOP_CACHE_TOP) $(abspath $(UOP_CACHE_CXX)) \
		> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
