	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.li	a0, 0
	W jal	x0, rw_loop

# LINES REWRITTEN BY THEIR SNOOPS
# Every window holds one li form (addi, xori or ori rd, x0, imm) that L2
# rewrites into another of the three at each snoop of its line. A li form
# straddles the end of each line but the last, so its first halfword, which
# holds the operation, lies in the line before the block it belongs to.
	.org	0x200
rw_loop:
	W addi	t0, x0, 101
	.rept	7
	W addi	a0, a0, 1
	.endr
	W addi	t1, x0, 102
	.rept	6
	W addi	a1, a1, 1
	.endr
	c.addi	a1, 1
	W addi	t2, x0, 103		# 0x23e, into line 0x240

	W addi	t3, x0, 104
	.rept	6
	W addi	a2, a2, 1
	.endr
	c.addi	a2, 1
	W addi	t4, x0, 105
	.rept	6
	W addi	a3, a3, 1
	.endr
	c.addi	a3, 1
	W addi	t5, x0, 106		# 0x27e, into line 0x280

	W addi	t6, x0, 107
	.rept	6
	W addi	a4, a4, 1
	.endr
	c.addi	a4, 1
	W addi	s2, x0, 108
	.rept	6
	W addi	a5, a5, 1
	.endr
	c.addi	a5, 1
	W addi	s3, x0, 109		# 0x2be, into line 0x2c0

	W addi	s4, x0, 110
	.rept	6
	W addi	a6, a6, 1
	.endr
	c.addi	a6, 1
	W addi	s5, x0, 111
	.rept	6
	W addi	a7, a7, 1
	.endr
	W jal	x0, rw_loop		# 0x2fc

# A FUSED PAIR WHOSE LINE IS EVICTED
# fused_head and the four conflict lines are 16 KiB apart, so all five map to
# one instruction cache set and the conflict loop evicts the head's line.
	.org	0x1800
fused_head:
	W lui	a0, 0x12
	W addi	a0, a0, 0x345
	.rept	5
	W addi	a1, a1, 1
	.endr
	W bne	a1, zero, fused_head
	W jal	x0, fused_conflict_one
	.org	0x5800
fused_conflict_one:
	.rept	7
	W addi	a2, a2, 1
	.endr
	W jal	x0, fused_conflict_two
	.org	0x9800
fused_conflict_two:
	.rept	7
	W addi	a3, a3, 1
	.endr
	W jal	x0, fused_conflict_three
	.org	0xd800
fused_conflict_three:
	.rept	7
	W addi	a4, a4, 1
	.endr
	W jal	x0, fused_conflict_four
	.org	0x11800
fused_conflict_four:
	.rept	7
	W addi	a5, a5, 1
	.endr
	W bne	a2, zero, fused_conflict_one
	W jal	x0, fused_head
