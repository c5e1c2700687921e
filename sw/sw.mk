SW_CC ?= riscv64-unknown-elf-gcc
SW_OBJDUMP ?= riscv64-unknown-elf-objdump
SW_QEMU ?= qemu-riscv64
SW_HOSTCXX ?= g++
SW_BUILD := build/sw

SW_LOOPS := crc32 memcpy saxpy sort strings matmul collatz compressed fusion nops
SW_PROGRAMS := $(SW_LOOPS:%=sw/loops/%.elf) sw/smc/patch.elf
SW_COMMITS := $(SW_LOOPS:%=$(SW_BUILD)/%.commits) $(SW_BUILD)/patch.commits
SW_LISTINGS := $(SW_COMMITS:.commits=.dis)

SW_CFLAGS := -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -g -static -nostdlib -nostartfiles \
	-ffreestanding -fno-builtin -fno-tree-loop-distribute-patterns \
	-fno-asynchronous-unwind-tables -fno-unwind-tables -Wall -Wextra
SW_HOSTFLAGS := -std=c++17 -O2 -Wall -Wextra
SW_LIBRARY := dv/common/tk_program.cc dv/common/tk_program.h

# Every executed instruction is its own translation block and logs one exec
# line. in_asm adds the bytes of each translation, which shows rewritten code.
SW_QEMU_LOG := -one-insn-per-tb -d in_asm,exec,nochain

.PHONY: sw sw-check sw-clean sw-tools

sw: $(SW_PROGRAMS) $(SW_COMMITS) $(SW_LISTINGS)

sw-check: $(SW_BUILD)/program_check $(SW_PROGRAMS) $(SW_COMMITS)
	$(SW_BUILD)/program_check $(foreach loop,$(SW_LOOPS),sw/loops/$(loop).elf $(SW_BUILD)/$(loop).commits) \
		sw/smc/patch.elf $(SW_BUILD)/patch.commits

sw-clean:
	rm -rf $(SW_BUILD) $(SW_PROGRAMS)

sw-tools:
	@for tool in $(SW_CC) $(SW_OBJDUMP) $(SW_QEMU) $(SW_HOSTCXX); do \
		command -v $$tool >/dev/null || { \
			echo "$$tool not found (Debian packages gcc-riscv64-unknown-elf qemu-user g++)"; exit 1; }; \
	done

# PROGRAMS
$(foreach loop,$(SW_LOOPS),$(eval sw/loops/$(loop).elf: $(wildcard sw/loops/$(loop).c sw/loops/$(loop).S)))

sw/loops/%.elf: sw/start.S sw/tk.ld | sw-tools
	$(SW_CC) $(SW_CFLAGS) -T sw/tk.ld -o $@ $(filter %.c %.S,$^)

sw/smc/patch.elf: sw/start.S sw/smc/patch.ld sw/smc/patch.c sw/smc/target.S | sw-tools
	$(SW_CC) $(SW_CFLAGS) -Wl,--no-warn-rwx-segments -T sw/smc/patch.ld -o $@ $(filter %.c %.S,$^)

# REFERENCE COMMIT LOGS
define SW_TRACE
	$(SW_QEMU) $(SW_QEMU_LOG) -D $(basename $@).qemu $<
	$(SW_BUILD)/qemu_commits $< $(basename $@).qemu $@.part
	mv $@.part $@
endef

$(SW_BUILD)/%.commits: sw/loops/%.elf $(SW_BUILD)/qemu_commits
	$(SW_TRACE)

$(SW_BUILD)/patch.commits: sw/smc/patch.elf $(SW_BUILD)/qemu_commits
	$(SW_TRACE)

$(SW_BUILD)/%.dis: sw/loops/%.elf
	@mkdir -p $(@D)
	$(SW_OBJDUMP) -d $< > $@.part
	mv $@.part $@

$(SW_BUILD)/patch.dis: sw/smc/patch.elf
	@mkdir -p $(@D)
	$(SW_OBJDUMP) -d $< > $@.part
	mv $@.part $@

# HOST TOOLS
$(SW_BUILD)/qemu_commits: dv/common/qemu_commits.cc $(SW_LIBRARY) | sw-tools
	@mkdir -p $(@D)
	$(SW_HOSTCXX) $(SW_HOSTFLAGS) -o $@ $(filter %.cc,$^)

$(SW_BUILD)/program_check: dv/common/program_check.cc $(SW_LIBRARY) | sw-tools
	@mkdir -p $(@D)
	$(SW_HOSTCXX) $(SW_HOSTFLAGS) -o $@ $(filter %.cc,$^)
