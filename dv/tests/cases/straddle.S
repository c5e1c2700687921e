	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.li	a0, 0
	W jal	x0, loop_head

	.org	0x3e
loop_head:
	W addi	a1, a1, 1		# straddles into 0x10040, block [15..15] at the loop head
	c.addi	a0, 1
pair_in_window:
	W lui	a2, 0x12
	W addi	a2, a2, 0x34
	c.addi	a0, 1
	W addi	a3, a3, 1
	c.addi	a0, 1
	c.addi	a0, 1
	W addi	a4, a4, 2
pair_straddling_second:
	W lui	a5, 0x3
straddler_addi:
	W addi	a5, a5, 5		# 0x1005e, second of a pair but a straddler
	c.addi	a0, 1
	W addi	a6, a6, 1
	c.addi	a0, 1
	W addi	a7, a7, 1
	c.addi	a0, 1
	c.addi	a0, 1
	W addi	t3, t3, 1
	W addi	t4, t4, 1
	c.addi	a0, 1
pair_across_window:
	W lui	t5, 0x4			# 0x1007c, halfwords 14 and 15
	W addi	t5, t5, 6		# 0x10080
	c.addi	a0, 1
	W addi	a1, a1, 1
	W bne	a0, zero, skip_one
	c.addi	a0, 1
	W addi	a2, a2, 1
	c.addi	a0, 1
skip_one:
	W addi	a3, a3, 1
	c.addi	a0, 1
	c.addi	a0, 1
straddler_jump:
	W jal	x0, far_one		# 0x1009e, a taken straddler
	.org	0xa2
overlap_sequential:
	.rept	14
	c.addi	a0, 1
	.endr
straddler_overlap:
	.4byte	0x05050513		# addi a0, a0, 80 whose upper half is c.addi a0, 1
overlap_target = straddler_overlap + 2
	c.addi	a0, 1
	W addi	a4, a4, 1
	W jal	x0, loop_tail

	.org	0x100
far_one:
	c.addi	a0, 1
	W jal	x0, overlap_sequential

	.org	0x140
loop_tail:
	W bne	a1, zero, overlap_target
	c.addi	a0, 1
	W jal	x0, loop_head
