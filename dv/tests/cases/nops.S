	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.li	a0, 0
	W jal	x0, nop_loop

# MIDDLE AND END OF A BLOCK
	.org	0x20
nop_loop:
	c.addi	a0, 1
	c.nop
	c.nop
expect_count_3_mid:
	W addi	a1, a1, 1
	W nop
expect_count_2_compressed:
	c.addi	a0, 1
expect_count_1_hint_a:
	W addi	x0, x0, 5
expect_count_1_hint_b:
	W addi	x0, x1, 0
	W nop
	c.nop
expect_nop_3_end:
	c.nop				# halfword 15
	c.nop
	W nop
expect_count_3_jump:
	W jal	x0, target_a
	c.nop

# JUMP TARGET AND STRADDLING NOP
	.org	0x60
target_a:
	c.nop
	W nop
expect_count_3_target:
	c.addi	a0, 1
	FILL	5
expect_count_1_hint_c:
	.2byte	0x0005			# c.nop with immediate 1, a hint
	FILL	3
	c.nop
expect_nop_2_before_straddler:
	c.nop
expect_nop_1_straddler:
	W nop				# straddles into the next window
	c.nop
expect_count_2_after_straddler:
	c.addi	a0, 1
	FILL	12
expect_count_1_cj:
	c.j	full_nops		# halfword 15

# A WINDOW OF NOPS
	.org	0xc0
full_nops:
	.rept	15
	c.nop
	.endr
expect_nop_16_window:
	c.nop
	c.nop
	c.nop
expect_count_3_next_window:
	c.addi	a0, 1
	FILL	11
expect_nop_1_window_end:
	W nop				# halfwords 14 and 15
	c.nop
	c.nop
expect_count_3_loop_back:
	W jal	x0, nop_loop
