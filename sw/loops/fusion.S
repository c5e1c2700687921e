	.option norelax
	.option norvc

	.macro	compressed instruction:vararg
	.option	push
	.option	rvc
	\instruction
	.option	pop
	.endm

	.equ	CONSTANT_A, 0x12345678
	.equ	CONSTANT_B, -0x0abcdef1
	.equ	CONSTANT_C, 0x7ffff801
	.equ	CONSTANT_D, 0x00c0ffee

	.section .text.fusion, "ax", @progbits
	.balign 4096

	# uint64_t fusion_loop(long count)
	.globl fusion_loop
fusion_loop:
	addi	sp, sp, -16
	sd	ra, 8(sp)
	li	a1, 0
	j	loop

	.org	0xfc0
loop:
	# lui/addi and zero extension
	lui	t0, %hi(CONSTANT_A)
	addi	t0, t0, %lo(CONSTANT_A)
	add	a1, a1, t0
	slli	t1, a1, 32
	srli	t1, t1, 32
	xor	a1, a1, t1
	add	a1, a1, a0

	# lui/addi across a window boundary
window_pair:
	lui	t5, %hi(CONSTANT_B)
	addi	t5, t5, %lo(CONSTANT_B)
	xor	a1, a1, t5

	# auipc/addi across the page boundary
	andi	t3, a0, 7
	slli	t3, t3, 3
	sub	a1, a1, a0
	srli	t4, a1, 7
	xor	a1, a1, t4
page_pair:
	auipc	t2, %pcrel_hi(fusion_table)
	addi	t2, t2, %pcrel_lo(page_pair)
	add	t2, t2, t3
	ld	t3, 0(t2)
	add	a1, a1, t3

	# auipc/jalr call and jump
call_pair:
	auipc	ra, %pcrel_hi(fusion_far)
	jalr	ra, %pcrel_lo(call_pair)(ra)
jump_pair:
	auipc	t4, %pcrel_hi(fusion_away)
	jalr	zero, %pcrel_lo(jump_pair)(t4)
back:
	compressed c.addi a1, 3

	# look-alikes that must not fuse
	lui	t5, 0x5
	addi	t6, t5, 1
	add	a1, a1, t6
	slli	t5, a1, 32
	srli	t5, t5, 31
	add	a1, a1, t5
	add	a1, a1, a0

	# first instruction of the pair straddles a window
	# lui 0x80000 is negative on RV64, so this pair loads 0xffffffff7ffff801.
straddle_pair:
	lui	t0, %hi(CONSTANT_C)
	addi	t0, t0, %lo(CONSTANT_C)
	xor	a1, a1, t0

	# pairs with compressed halves
	compressed c.mv a2, a1
	compressed c.slli a2, 32
	compressed c.srli a2, 32
	compressed c.add a1, a2
	lui	a3, 0x12
	compressed c.addi a3, 5
	add	a1, a1, a3

	addi	a0, a0, -1
	bnez	a0, loop

	mv	a0, a1
	ld	ra, 8(sp)
	addi	sp, sp, 16
	ret

	# LAYOUT
	.ifne	window_pair - loop - 0x1c
	.error	"the window pair must start 4 bytes before a window boundary"
	.endif
	.ifne	page_pair - loop - 0x3c
	.error	"the page pair must start 4 bytes before the page boundary"
	.endif
	.ifne	straddle_pair - loop - 0x7e
	.error	"the straddling pair must start 2 bytes before a window boundary"
	.endif

	# FAR TARGETS
	.section .text.fusion_far, "ax", @progbits
	.balign 64
fusion_far:
	lui	t0, %hi(CONSTANT_D)
	addi	t0, t0, %lo(CONSTANT_D)
	xor	a1, a1, t0
	ret

fusion_away:
	slli	t1, a1, 32
	srli	t1, t1, 32
	add	a1, a1, t1
return_pair:
	auipc	t4, %pcrel_hi(back)
	jalr	zero, %pcrel_lo(return_pair)(t4)

	.section .rodata.fusion, "a", @progbits
	.balign 8
	.globl fusion_table
fusion_table:
	.dword	0x0123456789abcdef, 0xfedcba9876543210, 0x0f1e2d3c4b5a6978, 0x8796a5b4c3d2e1f0
	.dword	0x1111111111111111, 0x2222222222222222, 0x4444444444444444, 0x8888888888888888
