# TOP-LEVEL HARNESS
HARNESS := $(BUILD)/tk_harness
HARNESS_BUILD := $(BUILD)/harness
HARNESS_RUNS := $(HARNESS_BUILD)/runs
HARNESS_CASES := $(HARNESS_BUILD)/cases
HARNESS_CXX_SOURCES := $(wildcard dv/harness/*.cc) dv/common/tk_program.cc dv/model/tk_model.cc
HARNESS_HEADERS := $(wildcard dv/harness/*.h) dv/common/tk_program.h dv/model/tk_model.h
HARNESS_CHECKERS := dv/formal/fv_frontend_bind.sv
HARNESS_TIMEOUT ?= 120

# Lint runs separately, so warnings do not stop the test build. Unknown values
# are randomized so that the run does not depend on zeros.
# Verilator's dataflow optimizer is off. It took a third of each of the 35
# top-level verilations of a CI run (28 CPU seconds against 18), while the
# harness compiled in the same time, a kernel run and random_init gave the
# same output, and runs took within a tenth of their time.
HARNESS_MODEL_FLAGS := --cc --exe --top-module $(TOP) -fno-dfg \
	--assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -o tk_harness
HARNESS_VFLAGS := $(HARNESS_MODEL_FLAGS) --build \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/harness -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model" \
	$(VERILATOR_CXX)

$(HARNESS): $(HARNESS_CXX_SOURCES) $(HARNESS_HEADERS) $(RTL_LIST) $(RTL_SOURCES) $(MACRO_MODELS) $(HARNESS_CHECKERS)
	@mkdir -p $(HARNESS_BUILD)
	$(VERILATOR) $(HARNESS_VFLAGS) $(call VERILATOR_JOBS,$(JOBS)) -Mdir $(HARNESS_BUILD)/obj -F $(RTL_LIST) $(MACRO_MODELS) $(HARNESS_CHECKERS) $(abspath $(HARNESS_CXX_SOURCES)) \
		> $(HARNESS_BUILD)/build.log 2>&1 || { tail -40 $(HARNESS_BUILD)/build.log; exit 1; }
	cp $(HARNESS_BUILD)/obj/tk_harness $@

.PHONY: harness test-top harness-runs param-runs
harness: $(HARNESS)

# DIRECTED PROGRAMS
CASE_SOURCES := $(wildcard dv/tests/cases/*.S)
CASE_PROGRAMS := $(CASE_SOURCES:dv/tests/cases/%.S=$(HARNESS_CASES)/%.elf)
CASE_CFLAGS := -march=rv64gc -mabi=lp64d -nostdlib -nostartfiles -static -Wl,--no-warn-rwx-segments -Wa,-Idv/tests/cases

$(HARNESS_CASES)/%.elf: dv/tests/cases/%.S dv/tests/cases/cases.ld dv/tests/cases/macros.inc
	@mkdir -p $(@D)
	$(SW_CC) $(CASE_CFLAGS) -T dv/tests/cases/cases.ld -o $@ $<

# RUNS
# Each run leaves its log and a status file, so that every run is reported
# and the summary decides the result. A run killed by the timeout or a crash
# leaves no result line of its own, so one is added to its log. The fourth
# argument names another harness binary, and the fifth another list.
define harness_run
$(HARNESS_RUNS)/$(1).status: $(or $(4),$(HARNESS)) $(3)
	@mkdir -p $$(@D)
	@status=0; timeout $(HARNESS_TIMEOUT) $(or $(4),$(HARNESS)) $(2) $(call coverage_file,$(HARNESS_RUNS)/$(1).dat) \
		> $(HARNESS_RUNS)/$(1).log 2>&1 || status=$$$$?; \
		echo $$$$status > $$@; \
		if [ $$$$status != 0 ] && ! grep -q '^FAIL' $(HARNESS_RUNS)/$(1).log; then \
			if [ $$$$status = 124 ]; then why="timed out after $(HARNESS_TIMEOUT) s"; else why="exit $$$$status"; fi; \
			echo "FAIL $(1): $$$$why with no result" >> $(HARNESS_RUNS)/$(1).log; fi; \
		if [ $$$$status = 0 ]; then echo "pass $(1)"; else echo "FAIL $(1) (exit $$$$status, $(HARNESS_RUNS)/$(1).log)"; fi
$(or $(5),HARNESS_STATUS) += $(HARNESS_RUNS)/$(1).status
endef

kernel_inputs = --elf sw/loops/$(1).elf --commits $(SW_BUILD)/$(1).commits
kernel_files = sw/loops/$(1).elf $(SW_BUILD)/$(1).commits

KERNEL_RANDOM := --mispredict 0.05 --l2-latency 24 --rename-stall 0.3 --seed $(SEED) \
	+verilator+rand+reset+2 +verilator+seed+$(SEED)
KERNEL_FLAGS := --uoc off $(KERNEL_RANDOM)
KERNEL_UOC_FLAGS := --uoc on $(KERNEL_RANDOM)
SNOOP_FLAGS := --snoop-rate 0.005 --parity-inject 1e-4

# Every kernel runs with the micro-op cache off and on, with the same seed,
# so that the instruction cache reads of the two runs can be compared. The
# runs with the cache on also break down where their legacy micro-ops come
# from and what ends each hit run.
$(foreach loop,$(SW_LOOPS),$(eval $(call harness_run,kernel-$(loop),\
	$(call kernel_inputs,$(loop)) $(KERNEL_FLAGS),$(call kernel_files,$(loop)))))
$(foreach loop,$(SW_LOOPS),$(eval $(call harness_run,kernel-$(loop)-uoc,\
	$(call kernel_inputs,$(loop)) $(KERNEL_UOC_FLAGS) --figures,$(call kernel_files,$(loop)))))

# The target runs plant mispredictions as a branch predictor makes them, at
# conditional branches, indirect jumps and returns, with wrong paths that
# follow the program's own code. They measure the figures that the
# requirements' targets speak of, while the runs above stress the front end
# with wrong paths anywhere in the program.
KERNEL_TARGET_FLAGS := --mispredict-model branch
$(foreach loop,$(SW_LOOPS),$(eval $(call harness_run,kernel-$(loop)-target,\
	$(call kernel_inputs,$(loop)) $(KERNEL_FLAGS) $(KERNEL_TARGET_FLAGS),$(call kernel_files,$(loop)))))
$(foreach loop,$(SW_LOOPS),$(eval $(call harness_run,kernel-$(loop)-target-uoc,\
	$(call kernel_inputs,$(loop)) $(KERNEL_UOC_FLAGS) $(KERNEL_TARGET_FLAGS) --figures,$(call kernel_files,$(loop)))))

$(foreach loop,sort fusion,$(eval $(call harness_run,kernel-$(loop)-snoop,\
	$(call kernel_inputs,$(loop)) $(KERNEL_FLAGS) $(SNOOP_FLAGS),$(call kernel_files,$(loop)))))
$(foreach loop,sort fusion,$(eval $(call harness_run,kernel-$(loop)-snoop-uoc,\
	$(call kernel_inputs,$(loop)) $(KERNEL_UOC_FLAGS) $(SNOOP_FLAGS),$(call kernel_files,$(loop)))))

SMC_FLAGS := --elf sw/smc/patch.elf --commits $(SW_BUILD)/patch.commits --snoop-rate 0.01 --fence-i \
	--parity-inject 1e-4 --seed $(SEED)
$(eval $(call harness_run,smc-patch,$(SMC_FLAGS) --uoc on,sw/smc/patch.elf $(SW_BUILD)/patch.commits))
$(eval $(call harness_run,smc-patch-legacy,$(SMC_FLAGS) --uoc off,sw/smc/patch.elf $(SW_BUILD)/patch.commits))

# RANDOM MIXES
# Settings that the kernel runs above leave out: L2 latencies of 1 to 400
# cycles, a quarter of the blocks mispredicted, rename stalled in most
# cycles, and snoops and upsets on kernels other than sort and fusion.
MIX_RANDOM := --seed $(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)
MIX_RUNS := \
	crc32-snoop-uoc:crc32:--uoc@on@--mispredict@0.1@--l2-latency@10@--rename-stall@0.1@--snoop-rate@0.005@--parity-inject@1e-4 \
	collatz-snoop:collatz:--uoc@off@--mispredict@0.05@--l2-latency@3@--rename-stall@0.3@--snoop-rate@0.02@--parity-inject@1e-3 \
	compressed-l2-fast-uoc:compressed:--uoc@on@--mispredict@0.25@--l2-latency@1@--rename-stall@0 \
	memcpy-l2-slow:memcpy:--uoc@off@--mispredict@0.1@--l2-latency@400@--rename-stall@0.1@--snoop-rate@0.002 \
	strings-stall-uoc:strings:--uoc@on@--mispredict@0.1@--l2-latency@60@--rename-stall@0.9@--parity-inject@1e-4 \
	saxpy-snoop-uoc:saxpy:--uoc@on@--mispredict@0.1@--l2-latency@24@--rename-stall@0.1@--snoop-rate@0.02 \
	saxpy-snoop:saxpy:--uoc@off@--mispredict@0.1@--l2-latency@24@--rename-stall@0.1@--snoop-rate@0.02 \
	nops-mispredict:nops:--uoc@off@--mispredict@0.25@--l2-latency@24@--rename-stall@0.6@--parity-inject@1e-3 \
	sort-l2-slow-uoc:sort:--uoc@on@--mispredict@0.05@--l2-latency@400@--rename-stall@0.3@--snoop-rate@0.005
MIX_RUNS += crc32-fault-uoc:crc32:--uoc@on@--mispredict@0.1@--l2-latency@20@--rename-stall@0.2@--snoop-rate@0.02@--parity-inject@1e-4@--fill-error-rate@0.5 \
	sort-fault:sort:--uoc@off@--mispredict@0.1@--l2-latency@20@--rename-stall@0.2@--snoop-rate@0.02@--parity-inject@1e-4@--fill-error-rate@0.5
mix_name = $(word 1,$(subst :, ,$(1)))
mix_kernel = $(word 2,$(subst :, ,$(1)))
mix_flags = $(subst @, ,$(word 3,$(subst :, ,$(1))))
$(foreach mix,$(MIX_RUNS),$(eval $(call harness_run,mix-$(call mix_name,$(mix)),\
	$(call kernel_inputs,$(call mix_kernel,$(mix))) $(call mix_flags,$(mix)) $(MIX_RANDOM),\
	$(call kernel_files,$(call mix_kernel,$(mix))))))
$(eval $(call harness_run,mix-patch-mispredict,$(SMC_FLAGS) --uoc on --mispredict 0.1 --l2-latency 3 \
	--rename-stall 0.3,sw/smc/patch.elf $(SW_BUILD)/patch.commits))

# Rename is always ready and nothing is mispredicted. The ipc runs measure
# the legacy path and the upc runs the micro-op cache.
$(foreach loop,$(SW_LOOPS),$(eval $(call harness_run,ipc-$(loop),\
	$(call kernel_inputs,$(loop)) --uoc off --legacy-ipc --mispredict 0 --seed $(SEED),$(call kernel_files,$(loop)))))
$(foreach loop,$(SW_LOOPS),$(eval $(call harness_run,upc-$(loop),\
	$(call kernel_inputs,$(loop)) --uoc on --uoc-rate --figures --mispredict 0 --seed $(SEED),$(call kernel_files,$(loop)))))

# PARAMETER BUILDS
# Each is a harness of its own and runs one kernel with the cache on. The
# model compiles without optimization, which takes a third of the CPU time
# of -O2, and the run takes a few seconds. The harness objects are the
# shipped build's, compiled once at -O2 and linked into every parameter
# build. They are only valid while the model's class and DPI headers are the
# shipped build's, so a build whose headers differ fails before it links.
PARAM_BUILDS := uc8x4:UC_SETS_P=8,UC_WAYS_P=4 uc16x8:UC_SETS_P=16,UC_WAYS_P=8 \
	uc32x4:UC_SETS_P=32,UC_WAYS_P=4 uc64x8:UC_SETS_P=64,UC_WAYS_P=8 ftq8:FTQ_ENTRIES=8 \
	ftq16:FTQ_ENTRIES=16 uq24:UQ_ENTRIES=24
PARAM_KERNEL := crc32
PARAM_JOBS ?= 2
HARNESS_OBJECTS = $(abspath $(addprefix $(HARNESS_BUILD)/obj/,$(notdir $(HARNESS_CXX_SOURCES:.cc=.o))))
HARNESS_INTERFACE := V$(TOP).h V$(TOP)__Dpi.h

param_name = $(word 1,$(subst :, ,$(1)))
param_values = $(addprefix -G,$(subst $(comma), ,$(word 2,$(subst :, ,$(1)))))
comma := ,

# The model's own make runs here rather than through Verilator, so that it
# can be given the harness objects.
define param_build
$(HARNESS_BUILD)/param-$(1)/tk_harness: $(HARNESS) $(RTL_LIST) $(RTL_SOURCES) $(MACRO_MODELS) $(HARNESS_CHECKERS)
	@mkdir -p $$(@D)
	$(VERILATOR) $(HARNESS_MODEL_FLAGS) $(VERILATOR_CXX) --verilate-jobs 1 $(2) -Mdir $$(@D)/obj \
		-F $(RTL_LIST) $(MACRO_MODELS) $(HARNESS_CHECKERS) > $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; exit 1; }
	@for header in $(HARNESS_INTERFACE); do \
		cmp -s $(HARNESS_BUILD)/obj/$$$$header $$(@D)/obj/$$$$header || \
			{ echo "$$@: $$$$header differs from the harness objects' own"; exit 1; }; \
	done
	$(MAKE) --no-print-directory $$(if $$(findstring jobserver,$$(MAKEFLAGS)),,-j$(PARAM_JOBS)) \
		-C $$(@D)/obj -f V$(TOP).mk OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
		VK_USER_OBJS='$(HARNESS_OBJECTS)' tk_harness >> $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; exit 1; }
	cp $$(@D)/obj/tk_harness $$@
endef

$(foreach build,$(PARAM_BUILDS),$(eval $(call param_build,$(call param_name,$(build)),$(call param_values,$(build)))))
$(foreach build,$(PARAM_BUILDS),$(eval $(call harness_run,param-$(call param_name,$(build)),\
	$(call kernel_inputs,$(PARAM_KERNEL)) $(KERNEL_UOC_FLAGS),$(call kernel_files,$(PARAM_KERNEL)),\
	$(HARNESS_BUILD)/param-$(call param_name,$(build))/tk_harness,PARAM_STATUS)))

# DIRECTED TESTS
# Each test names the program it runs.
DIRECTED_TESTS := straddle_window:straddle straddle_page:pages fuse_window_boundary:fuse \
	fuse_page_boundary:pages fuse_pairs:fuse nop_runs:nops bkpt_pair:fuse bkpt_write:straddle \
	itlb_fault:pages straddle_fault:pages fill_error:straddle parity_tag:straddle \
	parity_data:straddle snoop_miss:straddle snoop_queued:straddle snoop_tag_parity:straddle \
	fence_i:straddle redirect_stages:straddle reset_traffic:straddle empty_block:straddle \
	partial_taken:straddle context_switch:context reg_access:straddle random_init:straddle \
	decode_sweep:sweep uoc_fuse_window:fuse uoc_fuse_page:pages uoc_bkpt_pair:fuse \
	uoc_sfence_build:uoc uoc_xlate_key:uoc uoc_empty_block:uoc uoc_straddle_snoop:uoc \
	uoc_tail_miss:uoc uoc_alternate:uoc uoc_ten_uops:uoc uoc_hundred_windows:uoc \
	uoc_snoop_cached:uoc uoc_evict_parity:uoc uoc_force_legacy:control uoc_enable_toggle:control \
	uoc_filter_on:control uoc_filter_off:control uoc_filter_interval:control uoc_flush_build:control

DIRECTED_TESTS += power_miss_bound:power power_long_streak:power power_fill_sleep:power power_watchdog:power power_wdog_redirect:power power_gating_stream:power power_registers:power
DIRECTED_TESTS += power_uoc_bank_legacy:power power_uoc_bank_wake:power power_uoc_bank_duty:power
DIRECTED_TESTS += counter_wrap:power
BANK_OFF_TESTS := power_uoc_bank_off power_uoc_bank_off_reads power_uoc_bank_off_on power_uoc_bank_off_carry
DIRECTED_TESTS += $(BANK_OFF_TESTS:%=%:bankoff)
DIRECTED_TESTS += uoc_stale_carry:pairs uoc_snoop_rewrite:rewrite uoc_evict_fused:rewrite
DIRECTED_TESTS += prefix_loop_exit:prefix prefix_fence_stale:prefix prefix_pair_first:prefix \
	prefix_nop_end:prefix prefix_one_line:prefix replace_in_flight:prefix replace_sfence:prefix \
	prefix_bkpt_pair:prefix prefix_straddle_end:prefix buffer_rewrite:prefix buffer_one_bank:prefix
DIRECTED_TESTS += pair_window:pairs pair_line_halves:pairs pair_line_cross:pairs pair_page_cross:pairs \
	pair_replay_older:pairs pair_replay_younger:pairs pair_double_miss:pairs pair_parity_younger:pairs \
	pair_snoop:pairs pair_fence_i:pairs pair_redirect:pairs pair_straddle:pairs pair_empty_block:pairs \
	pair_tight_loop:pairs pair_rotated_loop:pairs
FAULT_TESTS := fault_silence_fill fault_silence_page fault_silence_access fault_silence_switches fault_silence_pair
DIRECTED_TESTS += $(FAULT_TESTS:%=%:faults)
directed_name = $(word 1,$(subst :, ,$(1)))
directed_program = $(HARNESS_CASES)/$(word 2,$(subst :, ,$(1))).elf
$(foreach test,$(DIRECTED_TESTS),$(eval $(call harness_run,test-$(call directed_name,$(test)),\
	--test $(call directed_name,$(test)) --elf $(call directed_program,$(test)) --seed $(SEED) \
	+verilator+seed+$(SEED),$(call directed_program,$(test)))))

# Seeds at which a directed test failed in the random campaigns, pinned so
# that the fault stays in view.
$(eval $(call harness_run,test-uoc_straddle_snoop-seed8,--test uoc_straddle_snoop \
	--elf $(HARNESS_CASES)/uoc.elf --seed 8 +verilator+seed+8,$(HARNESS_CASES)/uoc.elf))

# A line evicted under its cached fused pair, with a snoop in flight and a
# refill parity error, at more seeds than SEED because each round's timing
# comes from the seed.
EVICT_FUSED_SEEDS := 1 2 3
$(foreach seed,$(EVICT_FUSED_SEEDS),$(eval $(call harness_run,test-uoc_evict_fused-seed$(seed),\
	--test uoc_evict_fused --elf $(HARNESS_CASES)/rewrite.elf --seed $(seed) +verilator+seed+$(seed),\
	$(HARNESS_CASES)/rewrite.elf)))

# The fault and bank-gating tests also run on the harness with a micro-op
# cache of 8 sets by 4 ways, and count with the parameter builds. They exist
# only while that build does, so the coverage run, which leaves out every
# parameter build, leaves them out too.
ifneq ($(filter uc8x4:%,$(PARAM_BUILDS)),)
UC8X4_TESTS := $(BANK_OFF_TESTS:%=%:bankoff) $(FAULT_TESTS:%=%:faults)
$(foreach test,$(UC8X4_TESTS),$(eval $(call harness_run,test-$(call directed_name,$(test))-uc8x4,\
	--test $(call directed_name,$(test)) --elf $(call directed_program,$(test)) --seed $(SEED) +verilator+seed+$(SEED),\
	$(call directed_program,$(test)),$(HARNESS_BUILD)/param-uc8x4/tk_harness,PARAM_STATUS)))
endif

# The longest runs start first, so that none of them is left running alone
# at the end of a parallel make.
LONG_RUNS := test-decode_sweep test-power_gating_stream test-power_long_streak
LONG_STATUS := $(LONG_RUNS:%=$(HARNESS_RUNS)/%.status)

harness-runs: $(LONG_STATUS) $(filter-out $(LONG_STATUS),$(HARNESS_STATUS))
param-runs: $(PARAM_STATUS)

# KNOWN ISSUES
# Runs that fail on a fault listed in the README's known issues. Their
# failure is printed and counted apart, and does not fail the target. A pass
# is printed as well, so that a mended fault is seen and the run taken off
# this list.
KNOWN_FAILING_RUNS :=

# The runs go through a second make, which takes JOBS slots when no job
# server runs above it. The harness is the first prerequisite, so that under
# a parallel make its build starts ahead of the unit testbenches. Its runs
# start before the parameter builds, because together they take only about
# three CPU minutes, and a run among the builds' compile jobs could reach its
# time limit. The parameter builds stay out of harness-runs, which the mutant
# survey runs on every mutant. The programs and commit logs are made before
# the second make starts, because the reference model check may make them
# at the same time in the make above.
test-top: $(HARNESS) $(CASE_PROGRAMS) $(SW_PROGRAMS) $(SW_COMMITS)
	@rm -rf $(HARNESS_RUNS)
	@$(MAKE) --no-print-directory -k $(PARALLEL) harness-runs param-runs || true
	@dv/harness/targets.sh $(HARNESS_RUNS) $(SW_LOOPS)
	@passed=0; failed=0; known=0; \
	for status in $(HARNESS_STATUS) $(PARAM_STATUS); do \
		run=$$(basename $$status .status); \
		if [ ! -f $$status ]; then failed=$$((failed + 1)); \
			echo "FAILED: $$run: no result, its harness did not build"; continue; fi; \
		why="$$(grep -m1 '^FAIL' $(HARNESS_RUNS)/$$run.log || tail -1 $(HARNESS_RUNS)/$$run.log)"; \
		if [[ " $(KNOWN_FAILING_RUNS) " == *" $$run "* ]]; then \
			if [ "$$(cat $$status)" = 0 ]; then passed=$$((passed + 1)); \
				echo "KNOWN ISSUE PASSED: $$run passes, take it off KNOWN_FAILING_RUNS"; \
			else known=$$((known + 1)); echo "KNOWN ISSUE: $$run: $$why"; fi; \
		elif [ "$$(cat $$status)" = 0 ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); \
			echo "FAILED: $$run: $$why"; fi; \
	done; \
	echo "known issues (failing, listed in the README): $$known"; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed = 0 ]
