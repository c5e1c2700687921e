	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.li	a0, 0
	W jal	x0, once_region

# ONE-SHOT WINDOWS
	.org	0x40
once_region:
	.rept	23
	W addi	a0, a0, 1
	.endr
	W jal	x0, spacer		# halfwords 14 and 15 of the third window

# LEGACY-ONLY SPACER
# The testbench arms a breakpoint on the second halfword of spacer_armed,
# which matches no instruction but keeps this window off the micro-op cache,
# so that the spacer never occupies the build buffer.
	.org	0x100
spacer:
spacer_armed:
	W addi	t0, t0, 1
	.rept	5
	W addi	a1, a1, 1
	.endr
	W bne	t0, zero, spacer	# halfwords 12 and 13
	W jal	x0, pass_region		# halfwords 14 and 15

# A REGION FETCHED IN PASSES
	.org	0x200
pass_region:
	.rept	31
	W addi	a2, a2, 1
	.endr
	W jal	x0, spacer

# A LOOP OF THREE LINES
	.org	0x400
ring_x:
	.rept	7
	W addi	a3, a3, 1
	.endr
	W jal	x0, ring_y
	.org	0x440
ring_y:
	W lui	a4, 5
	W addi	a4, a4, 3
	c.addi	a5, 1
	c.addi	a5, 1
	W slli	a6, a7, 32
	W srli	a6, a6, 32
	c.nop
	c.addi	a5, 1
	W addi	a3, a3, 1
	c.addi	a5, 1
	c.j	ring_y_next		# halfword 15
ring_y_next:
	.rept	3
	W addi	a3, a3, 1
	.endr
	W jal	x0, ring_z
	.org	0x480
ring_z:
	.rept	7
	W addi	a3, a3, 1
	.endr
	W jal	x0, ring_x
