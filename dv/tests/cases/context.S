	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.addi	a0, 1
	W addi	a1, a1, 1
	c.addi	a2, 1
	W jal	x0, _start

# THREE PROGRAMS FOR ONE VIRTUAL PAGE
# Each runs at the virtual address of the context that maps it, so every
# jump stays inside its page.
	.org	0x4000
code_a:
	c.addi	a0, 1
	W lui	a2, 0x11
	W addi	a2, a2, 1
	W addi	a3, a3, 1
	c.addi	a0, 1
	W jal	x0, code_a

	.org	0x5000
code_b:
	W addi	a4, a4, 2
	W addi	a5, a5, 2
	c.addi	a1, 1
	c.addi	a1, 1
	W auipc	a6, 0
	W addi	a6, a6, 8
	W jal	x0, code_b

	.org	0x6000
code_c:
	c.li	a2, 3
	c.li	a3, 3
	W slli	a4, a2, 32
	W srli	a4, a4, 32
	W jal	x0, code_c
