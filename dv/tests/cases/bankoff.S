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

