	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.li	a0, 0
	W jal	x0, pw_hot

# HOT BLOCK AND ITS EXIT
# pw_hot is one window that branches back to itself. Its fall-through,
# pw_exit, starts the next line, and the testbench arms a breakpoint on the
# second halfword of pw_exit_armed, which matches no instruction but keeps
# pw_exit off the micro-op cache. So every exit is a micro-op cache miss.
	.org	0x120
pw_hot:
	.rept	7
	W addi	a0, a0, 1
	.endr
	W bne	a0, zero, pw_hot	# halfwords 14 and 15
pw_exit:
	W addi	a1, a1, 1
pw_exit_armed:
	W addi	a2, a2, 1
	W addi	a3, a3, 1
	W jal	x0, pw_hot

# LOOP KERNEL
# A bit-serial checksum step: compressed and 32-bit code, a fused pair, a
# straddler, a nop and three branches that the walk takes at random.
	.org	0x400
pw_kernel:
	W lui	a5, 0xedb88
	W addi	a5, a5, 0x320
	c.li	t1, 8
pw_kernel_bit:
	W andi	t2, a0, 1
	c.srli	a0, 1
	W beq	t2, zero, pw_kernel_skip
	c.xor	a0, a5
pw_kernel_skip:
	c.addi	t1, -1
	W bne	t1, zero, pw_kernel_bit
	c.addi	a1, 1
	W slli	a2, a1, 32		# straddles two windows, so it never fuses
	W srli	a2, a2, 32
	FILL	1
	W add	a3, a3, a2
	c.add	a4, a3
	W addi	x0, x0, 0
	W xor	t3, t3, a4
	W bltu	t3, a4, pw_kernel_tail
	c.addi	a6, 1
	W sub	a7, a7, a6
pw_kernel_tail:
	c.addi	a0, 3
	W jal	x0, pw_kernel
