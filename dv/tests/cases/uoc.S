	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.li	a0, 0
	W jal	x0, ten_loop

# TEN MICRO-OPS IN ONE WINDOW
	.org	0x40
ten_loop:
	W addi	a0, a0, 1
	c.addi	a1, 1
	W addi	a2, a2, 1
	c.addi	a3, 1
	W addi	a4, a4, 1
	c.addi	a5, 1
	W addi	t0, t0, 1
	c.addi	t1, 1
	c.addi	t2, 1
	c.j	ten_loop		# halfword 13

# CACHED AND LEGACY-ONLY BLOCKS
# The testbench arms a breakpoint on the second halfword of alt_b_armed,
# which matches no instruction but keeps alt_b off the micro-op cache.
	.org	0x100
alt_a:
	W addi	a0, a0, 1
	W addi	a1, a1, 1
	W addi	a2, a2, 1
	W addi	a3, a3, 1
	W addi	a4, a4, 1
	W addi	a5, a5, 1
	W jal	x0, alt_b
	.org	0x140
alt_b:
	W addi	a1, a1, 1
alt_b_armed:
	W addi	a2, a2, 1
	W addi	a3, a3, 1
	W jal	x0, alt_a

# HEAD, MIDDLE AND TAIL IN THEIR OWN LINES
	.org	0x220
hmt_head:
	.rept	7
	W addi	a0, a0, 1
	.endr
	W bne	a0, zero, hmt_alt	# halfwords 14 and 15
hmt_mid:
	.rept	16
	W addi	a1, a1, 1
	.endr
hmt_tail:
	.rept	6
	W addi	a2, a2, 1
	.endr
	W jal	x0, hmt_head
	.org	0x2c0
hmt_alt:
	.rept	3
	W addi	a3, a3, 1
	.endr
	W jal	x0, hmt_tail

# STRADDLERS WHOSE FIRST HALFWORD LIES IN ANOTHER LINE
	.org	0x420
strad_loop:
	.rept	7
	W addi	a0, a0, 1
	.endr
	c.addi	a0, 1
strad_first:
	W addi	a1, a1, 1		# 0x1043e, into line 0x10440
	.rept	6
	W addi	a2, a2, 1
	.endr
	W jal	x0, strad_empty
	.org	0x4be
strad_empty:
	W addi	a3, a3, 1		# 0x104be, a jump target: block [15..15]
	.rept	6
	W addi	a4, a4, 1
	.endr
	W jal	x0, strad_loop

# A LOOP WHOSE ONLY TAKEN TARGET IS A BLOCK [15..15]
	.org	0x5be
empty_loop:
	W addi	a3, a3, 1		# 0x105be, into line 0x105c0
	.rept	5
	W addi	a4, a4, 1
	.endr
	W jal	x0, empty_loop

# ONE HUNDRED WINDOWS OF SIX MICRO-OPS
	.org	0x1000
hundred_loop:
	.rept	99
	W lui	a0, 1
	W addi	a0, a0, 1
	W lui	a1, 2
	W addi	a1, a1, 2
	W addi	a2, a2, 1
	W addi	a3, a3, 1
	W addi	a4, a4, 1
	W addi	a5, a5, 1
	.endr
	W lui	a0, 1
	W addi	a0, a0, 1
	W lui	a1, 2
	W addi	a1, a1, 2
	W addi	a2, a2, 1
	W addi	a3, a3, 1
	W addi	a4, a4, 1
	W jal	x0, hundred_loop

# PAGES FOR TWO ADDRESS SPACES
# Both run at virtual page 0x20. ASID 5 maps it to asid_code_five, or to a
# copy with other immediates, and ASID 7 to asid_code_seven, whose code
# sits 0x100 higher so that the two never share a window.
	.org	0x3000
asid_code_five:
	.rept	8
	W addi	a0, a0, 1
	.endr
	.rept	8
	W addi	a1, a1, 1
	.endr
	.rept	7
	W addi	a2, a2, 1
	.endr
	W jal	x0, asid_code_five
	.org	0x4100
asid_code_seven:
	.rept	8
	W addi	a3, a3, 1
	.endr
	.rept	7
	W addi	a4, a4, 1
	.endr
	W jal	x0, asid_code_seven

# LINES OF ONE INSTRUCTION CACHE SET
# evict_head and the four conflict lines are 16 KiB apart, so all five map
# to set 0x60 and the conflict loop evicts the head's line.
	.org	0x5800
evict_head:
	.rept	7
	W addi	a0, a0, 1
	.endr
	W bne	a0, zero, evict_head
	W jal	x0, conflict_one
	.org	0x9800
conflict_one:
	.rept	7
	W addi	a1, a1, 1
	.endr
	W jal	x0, conflict_two
	.org	0xd800
conflict_two:
	.rept	7
	W addi	a2, a2, 1
	.endr
	W jal	x0, conflict_three
	.org	0x11800
conflict_three:
	.rept	7
	W addi	a3, a3, 1
	.endr
	W jal	x0, conflict_four
	.org	0x15800
conflict_four:
	.rept	7
	W addi	a4, a4, 1
	.endr
	W bne	a0, zero, conflict_one
	W jal	x0, evict_head
