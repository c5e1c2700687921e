	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	W auipc	t0, %pcrel_hi(bank_loop)
	W jalr	x0, %pcrel_lo(_start)(t0)

# ONE-WINDOW LOOP
# Every block is [0..15] taken back to 0x130000. The loop lies beyond the
# reach of a jal from _start, so _start jumps there through t0.
	.org	0x120000
bank_loop:
	.rept	7
	W addi	a0, a0, 1
	.endr
	W bne	a0, zero, bank_loop	# halfwords 14 and 15

# LOOP WITH A DANGLING HALFWORD
# carry_head is not taken and ends on the first halfword of carry_straddler,
# so the block after it starts with the straddler as carry-in.
	.org	0x120040
carry_head:
	c.addi	a1, 1
	.rept	7
	W addi	a2, a2, 1
	.endr
carry_straddler:
	W lui	a3, 0x5a5a5		# 0x13005e, halfword 15
	W addi	a4, a4, 1
	W jal	x0, carry_head		# halfwords 3 and 4 of 0x130060
