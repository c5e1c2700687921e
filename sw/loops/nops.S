	.option norelax
	.option norvc

	.macro	compressed instruction:vararg
	.option	push
	.option	rvc
	\instruction
	.option	pop
	.endm

	.equ	CONSTANT_A, 0x13579bdf
	.equ	CONSTANT_B, -0x2468ace
	.equ	HINT_ADDI_IMMEDIATE, 0x00500013  # addi x0, x0, 5
	.equ	HINT_ADDI_SOURCE, 0x00008013  # addi x0, x1, 0
	.equ	HINT_C_NOP, 0x0005  # c.nop 1

	.section .text.nops, "ax", @progbits
	.balign 4096

	# uint64_t nops_loop(long count)
	.globl nops_loop
nops_loop:
	li	a1, 0
	j	loop

	.org	0x40
loop:
	compressed c.nop
	compressed c.addi a1, 1
	xor	a1, a1, a0

	# nop after a pair, and a nop that splits one at the window end
	lui	t0, %hi(CONSTANT_A)
	addi	t0, t0, %lo(CONSTANT_A)
	nop
	add	a1, a1, t0
	lui	t1, %hi(CONSTANT_B)
split_nop:
	nop
	addi	t1, t1, %lo(CONSTANT_B)
	add	a1, a1, t1

	# hints are not canonical nops
	.4byte	HINT_ADDI_IMMEDIATE
	compressed c.add a1, a0
	compressed c.xor a1, a0
	srli	a2, a1, 3
	add	a1, a1, a2
	compressed c.mv a2, a1
	compressed c.srli a2, 5
	compressed c.add a1, a2
window_end_nop:
	compressed c.nop

	compressed c.addi a1, 3
	andi	a2, a0, 1
	sub	a1, a1, a0
	.4byte	HINT_ADDI_SOURCE
	add	a1, a1, a2
	slli	a3, a2, 4
	add	a1, a1, a3
	xor	a1, a1, a3
straddle_nop:
	nop

	# run of 29 c.nop filling a whole window
	.2byte	HINT_C_NOP
	compressed c.sub a1, a0
	.rept	29
	compressed c.nop
	.endr
run_end:
	compressed c.addi a1, 5

	# nop on the fall-through path of a branch
	beqz	a2, skip
	nop
	xori	a1, a1, 0x55
skip:
	compressed c.addi a0, -1

	# nops before a taken jump, at its target and before the taken branch
	compressed c.nop
	j	1f
	compressed c.addi a1, 9
1:	nop
	nop
	bnez	a0, loop

	mv	a0, a1
	ret

	# LAYOUT
	.ifne	split_nop - loop - 0x1c
	.error	"split_nop must end a window"
	.endif
	.ifne	window_end_nop - loop - 0x3e
	.error	"window_end_nop must be the last halfword of a window"
	.endif
	.ifne	straddle_nop - loop - 0x5e
	.error	"straddle_nop must straddle a window"
	.endif
	.ifne	run_end - loop - 0xa0
	.error	"the c.nop run must end a window"
	.endif
