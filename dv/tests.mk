# TOP-LEVEL HARNESS
HARNESS := $(BUILD)/tk_harness
HARNESS_BUILD := $(BUILD)/harness
HARNESS_RUNS := $(HARNESS_BUILD)/runs
HARNESS_CASES := $(HARNESS_BUILD)/cases
HARNESS_CXX_SOURCES := $(wildcard dv/harness/*.cc) dv/common/tk_program.cc dv/model/tk_model.cc
HARNESS_HEADERS := $(wildcard dv/harness/*.h) dv/common/tk_program.h dv/model/tk_model.h
HARNESS_TIMEOUT ?= 120

# Lint runs separately, so warnings do not stop the test build. Unknown values
# are randomized so that the run does not depend on zeros.
HARNESS_VFLAGS := --cc --exe --build -j $(JOBS) --top-module $(TOP) \
	--assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/harness -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model" \
	-Mdir $(HARNESS_BUILD)/obj -o tk_harness

$(HARNESS): $(HARNESS_CXX_SOURCES) $(HARNESS_HEADERS) $(RTL_LIST) $(RTL_SOURCES) $(MACRO_MODELS)
	@mkdir -p $(HARNESS_BUILD)
	$(VERILATOR) $(HARNESS_VFLAGS) -F $(RTL_LIST) $(MACRO_MODELS) $(abspath $(HARNESS_CXX_SOURCES)) \
		> $(HARNESS_BUILD)/build.log 2>&1 || { tail -40 $(HARNESS_BUILD)/build.log; exit 1; }
	cp $(HARNESS_BUILD)/obj/tk_harness $@

.PHONY: harness test-top harness-runs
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
# leaves no result line of its own, so one is added to its log.
define harness_run
$(HARNESS_RUNS)/$(1).status: $(HARNESS) $(3)
	@mkdir -p $$(@D)
	@status=0; timeout $(HARNESS_TIMEOUT) $(HARNESS) $(2) > $(HARNESS_RUNS)/$(1).log 2>&1 || status=$$$$?; \
		echo $$$$status > $$@; \
		if [ $$$$status != 0 ] && ! grep -q '^FAIL' $(HARNESS_RUNS)/$(1).log; then \
			if [ $$$$status = 124 ]; then why="timed out after $(HARNESS_TIMEOUT) s"; else why="exit $$$$status"; fi; \
			echo "FAIL $(1): $$$$why with no result" >> $(HARNESS_RUNS)/$(1).log; fi; \
		if [ $$$$status = 0 ]; then echo "pass $(1)"; else echo "FAIL $(1) (exit $$$$status, $(HARNESS_RUNS)/$(1).log)"; fi
HARNESS_STATUS += $(HARNESS_RUNS)/$(1).status
endef

KERNEL_FLAGS := --uoc off --mispredict 0.05 --l2-latency 24 --rename-stall 0.3 --seed $(SEED) \
	+verilator+rand+reset+2 +verilator+seed+$(SEED)
$(foreach loop,$(SW_LOOPS),$(eval $(call harness_run,kernel-$(loop),\
	--elf sw/loops/$(loop).elf --commits $(SW_BUILD)/$(loop).commits $(KERNEL_FLAGS),\
	sw/loops/$(loop).elf $(SW_BUILD)/$(loop).commits)))

$(eval $(call harness_run,kernel-crc32-uoc,\
	--elf sw/loops/crc32.elf --commits $(SW_BUILD)/crc32.commits --uoc on --mispredict 0.05 \
	--l2-latency 24 --rename-stall 0.3 --seed $(SEED),sw/loops/crc32.elf $(SW_BUILD)/crc32.commits))

$(foreach loop,sort fusion,$(eval $(call harness_run,kernel-$(loop)-snoop,\
	--elf sw/loops/$(loop).elf --commits $(SW_BUILD)/$(loop).commits $(KERNEL_FLAGS) --snoop-rate 0.005 \
	--parity-inject 1e-4,sw/loops/$(loop).elf $(SW_BUILD)/$(loop).commits)))

$(eval $(call harness_run,smc-patch,\
	--elf sw/smc/patch.elf --commits $(SW_BUILD)/patch.commits --snoop-rate 0.01 --fence-i \
	--parity-inject 1e-4 --seed $(SEED),sw/smc/patch.elf $(SW_BUILD)/patch.commits))

$(foreach loop,$(SW_LOOPS),$(eval $(call harness_run,ipc-$(loop),\
	--elf sw/loops/$(loop).elf --commits $(SW_BUILD)/$(loop).commits --uoc off --legacy-ipc \
	--mispredict 0 --seed $(SEED),sw/loops/$(loop).elf $(SW_BUILD)/$(loop).commits)))

# DIRECTED TESTS
# Each test names the program it runs.
DIRECTED_TESTS := straddle_window:straddle straddle_page:pages fuse_window_boundary:fuse \
	fuse_page_boundary:pages fuse_pairs:fuse nop_runs:nops bkpt_pair:fuse bkpt_write:straddle \
	itlb_fault:pages straddle_fault:pages fill_error:straddle parity_tag:straddle \
	parity_data:straddle snoop_miss:straddle snoop_queued:straddle snoop_tag_parity:straddle \
	fence_i:straddle redirect_stages:straddle reset_traffic:straddle empty_block:straddle \
	partial_taken:straddle context_switch:context reg_access:straddle random_init:straddle \
	decode_sweep:sweep

directed_name = $(word 1,$(subst :, ,$(1)))
directed_program = $(HARNESS_CASES)/$(word 2,$(subst :, ,$(1))).elf
$(foreach test,$(DIRECTED_TESTS),$(eval $(call harness_run,test-$(call directed_name,$(test)),\
	--test $(call directed_name,$(test)) --elf $(call directed_program,$(test)) --seed $(SEED) \
	+verilator+seed+$(SEED),$(call directed_program,$(test)))))

harness-runs: $(HARNESS_STATUS)

# The runs go through a second make so that they use JOBS cores even when
# the test target itself runs serially.
test-top: $(HARNESS) $(CASE_PROGRAMS)
	@rm -rf $(HARNESS_RUNS)
	@$(MAKE) --no-print-directory -j$(JOBS) harness-runs
	@passed=0; failed=0; missed=""; \
	for status in $(HARNESS_STATUS); do \
		run=$$(basename $$status .status); \
		if [ "$$(cat $$status)" = 0 ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); \
			echo "FAILED: $$run: $$(grep -m1 '^FAIL' $(HARNESS_RUNS)/$$run.log || tail -1 $(HARNESS_RUNS)/$$run.log)"; fi; \
	done; \
	grep -h '^IPC ' $(HARNESS_RUNS)/ipc-*.log 2>/dev/null || true; \
	missed=$$(grep -h '^IPC .* missed$$' $(HARNESS_RUNS)/ipc-*.log 2>/dev/null | awk '{print $$2}' | tr '\n' ' ' || true); \
	if [ -n "$$missed" ]; then echo "legacy IPC target missed (not a failure): $$missed"; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed = 0 ]
