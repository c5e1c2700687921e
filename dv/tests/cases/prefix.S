	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.li	a0, 0
	W jal	x0, exit_body

# Each case is a loop in windows of its own, walked by the testbench with
# branch outcomes it chooses. Halfwords are counted from the window base.

# LOOP BODY AND EXIT BLOCK
# The body is [0..9] taken. When the loop exits, the block runs to
# halfword 15 and leaves exit_straddler dangling.
	.org	0x100
exit_body:
	.rept	8
	c.addi	a1, 1
	.endr
exit_branch:
	W bne	a0, zero, exit_body	# halfwords 8 and 9
	.rept	5
	c.addi	a2, 1
	.endr
exit_straddler:
	W addi	a3, a3, 1		# halfword 15
	c.addi	a4, 1
	W jal	x0, exit_body

# DANGLING HALFWORD AFTER FENCE.I
# Every instruction but the straddler is compressed, so halfword 15 is the
# only place a prediction can end inside an instruction.
	.org	0x200
stale_loop:
	.rept	15
	c.addi	a1, 1
	.endr
stale_straddler:
	W addi	a3, a3, 1		# halfword 15
	c.addi	a4, 1
	W jal	x0, stale_loop

# FUSED PAIR INSIDE AN ENTRY
	.org	0x300
pair_loop:
	c.addi	a1, 1
	c.addi	a2, 1
pair_first:
	W lui	a5, 0x12		# halfwords 2 and 3
pair_second:
	W addi	a5, a5, 0x34
	.rept	8
	c.addi	a3, 1
	.endr
pair_branch:
	W bne	a0, zero, pair_loop	# halfwords 14 and 15

# ELIMINATED NOP INSIDE AN ENTRY
	.org	0x400
nop_loop:
	c.addi	a1, 1
nop_inside:
	W nop				# halfwords 1 and 2
nop_after:
	c.addi	a2, 1
	.rept	10
	c.addi	a3, 1
	.endr
nop_branch:
	W bne	a0, zero, nop_loop	# halfwords 14 and 15

# ONE-LINE PREFIX OF A THREE-LINE ENTRY
# [0..5] is five micro-ops, [0..15] fifteen.
	.org	0x500
line_loop:
	.rept	4
	c.addi	a1, 1
	.endr
line_branch:
	W beq	a1, zero, line_loop	# halfwords 4 and 5
	.rept	9
	c.addi	a2, 1
	.endr
	c.j	line_loop		# halfword 15

# SHORT BLOCK REPLACED BY A LONGER ONE
# [0..9] taken at replace_branch, or [0..15] taken at the c.j. The 32-bit
# addi instructions let a snoop change the bytes without changing the flow.
	.org	0x600
replace_loop:
	W addi	a1, a1, 1
	W addi	a2, a2, 1
	.rept	4
	c.addi	a3, 1
	.endr
replace_branch:
	W bne	a1, zero, replace_loop	# halfwords 8 and 9
	W addi	a4, a4, 1
	c.addi	a5, 1
	c.addi	a5, 1
	c.addi	a5, 1
	c.j	replace_loop		# halfword 15

# BREAKPOINT ON THE SECOND INSTRUCTION OF A PAIR
# [0..2] taken at bkpt_short is a prefix of [0..15], which holds the pair.
	.org	0x700
bkpt_loop:
	c.addi	a1, 1
bkpt_short:
	W beq	a2, zero, bkpt_loop	# halfwords 1 and 2
	c.addi	a3, 1
bkpt_first:
	W lui	a5, 0x12		# halfwords 4 and 5
bkpt_second:
	W addi	a5, a5, 0x34
	.rept	6
	c.addi	a4, 1
	.endr
bkpt_branch:
	W bne	a0, zero, bkpt_loop	# halfwords 14 and 15

# STRADDLER AT THE END OF AN ENTRY THAT SERVES A PREFIX
	.org	0x800
end_loop:
	.rept	5
	c.addi	a1, 1
	.endr
end_short:
	W bne	a1, zero, end_loop	# halfwords 5 and 6
	.rept	8
	c.addi	a2, 1
	.endr
end_straddler:
	W addi	a3, a3, 1		# halfword 15
	c.addi	a4, 1
	W jal	x0, end_loop

# LINES IN ONE BANK
# Three windows two apart, so their sets have one parity and the first line
# of every entry prefers the same bank. Each block is six micro-ops.
	.org	0x900
bank_a:
	.rept	5
	W addi	a1, a1, 1
	.endr
	W jal	x0, bank_b		# halfwords 10 and 11
	.org	0x940
bank_b:
	.rept	5
	W addi	a2, a2, 1
	.endr
	W jal	x0, bank_c
	.org	0x980
bank_c:
	.rept	5
	W addi	a3, a3, 1
	.endr
	W bne	a0, zero, bank_a

# BUFFERED LINES REWRITTEN
	.org	0xa00
rewrite_loop:
	.rept	5
	W addi	a1, a1, 1
	.endr
	W jal	x0, rewrite_next
	.org	0xa20
rewrite_next:
	.rept	5
	W addi	a2, a2, 1
	.endr
	W bne	a0, zero, rewrite_loop
