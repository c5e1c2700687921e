	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.li	a0, 0
	W jal	x0, tour

# Every case is a loop that its own branch closes, and falls through to a
# jump to the next case, so that a walk can stay in one case or tour them
# all. The placement of each block decides whether two blocks may enter I1
# together: one line, or lines of opposite set parity (PA bit 6) with
# windows in opposite data banks (PA bit 5). The VA to PA map keeps the page
# offset, so these bits are the ones seen here.

# TWO BLOCKS IN ONE WINDOW
# win_a is [0..5] taken to win_b, which is [10..15] in the same window.
	.org	0x100
tour:
win_a:
	W addi	a1, a1, 1
	W addi	a2, a2, 1
	W jal	x0, win_b		# halfwords 4 and 5
	W addi	a3, a3, 1
	W addi	a3, a3, 1
win_b:
	W addi	a4, a4, 1		# halfword 10
	W addi	a5, a5, 1
	W addi	a6, a6, 1
win_c:
	W addi	a7, a7, 1		# upper window of the same line
win_loop:
	W bne	a0, zero, win_a
	W jal	x0, halves

# THE TWO HALVES OF ONE LINE
	.org	0x180
halves:
	.rept	8
	W addi	a1, a1, 1
	.endr
halves_upper:
	W addi	a2, a2, 1
	W addi	a3, a3, 1
halves_loop:
	W bne	a0, zero, halves
	W jal	x0, cross

# FALL-THROUGH ACROSS A LINE BOUNDARY
# cross is the upper window of line 0x40a and cross_next the lower window
# of line 0x40b. cross_far lies in the lower window of line 0x40d, with the
# set parity and data bank of cross_next, so those two never pair.
	.org	0x2a0
cross:
	.rept	8
	W addi	a1, a1, 1
	.endr
cross_next:
	W addi	a2, a2, 1
	W addi	a3, a3, 1
	W jal	x0, cross_far
	.org	0x340
cross_far:
	W addi	a4, a4, 1
cross_loop:
	W bne	a0, zero, cross
	W jal	x0, old_a

# OLDER BLOCK ON A MISPREDICTED WAY
# old_a lies in set 0x10 and old_b in set 0x11. old_c and old_d hold two
# more lines of set 0x10, so the way predictor of that set never points at
# old_a's way when old_a comes round again, while set 0x11 holds one line.
	.org	0x420
old_a:
	.rept	8
	W addi	a1, a1, 1
	.endr
old_b:
	W addi	a2, a2, 1
	W jal	x0, old_c

# YOUNGER BLOCK ON A MISPREDICTED WAY
# The same with the roles swapped: young_b's set 0x15 also holds the lines
# of young_c and young_d.
	.org	0x520
young_a:
	.rept	8
	W addi	a1, a1, 1
	.endr
young_b:
	W addi	a2, a2, 1
	W jal	x0, young_c

# STRADDLERS BETWEEN THE WINDOWS OF A PAIR
# strad_one crosses from the lower to the upper window of line 0x41c, and
# strad_two from line 0x41c into line 0x41d.
	.org	0x700
strad_a:
	.rept	7
	W addi	a1, a1, 1
	.endr
	c.addi	a2, 1
strad_one:
	W addi	a3, a3, 1		# halfword 15
strad_window_b = strad_one + 2
	c.addi	a2, 1
	.rept	6
	W addi	a4, a4, 1
	.endr
	c.addi	a2, 1
strad_two:
	W addi	a5, a5, 1		# halfword 15
strad_window_c = strad_two + 2
	c.addi	a2, 1
strad_loop:
	W bne	a0, zero, strad_a
	W jal	x0, empty_a

# EMPTY BLOCKS INSIDE A PAIR
# empty_a jumps to halfword 15 of its own window, so empty_one is the block
# [15..15] that holds only a straddler's first halfword. empty_two is the
# same in the upper window of line 0x421, before line 0x422.
	.org	0x800
empty_a:
	W addi	a1, a1, 1
	W jal	x0, empty_one
	.org	0x81e
empty_one:
	W addi	a2, a2, 1
empty_window_b1 = empty_one + 2
	c.addi	a3, 1
	W jal	x0, empty_two
	.org	0x87e
empty_two:
	W addi	a4, a4, 1
empty_window_b2 = empty_two + 2
	c.addi	a3, 1
empty_loop:
	W bne	a0, zero, empty_a
	W jal	x0, tight

# TIGHT LOOP ABOVE A DANGLING HALFWORD
# tight is [0..9] taken back to halfword 0 of its own window, and the code
# after the loop leaves the first half of tight_strad at halfword 15.
	.org	0x900
tight:
	W addi	a1, a1, 1
	W addi	a2, a2, 1
	W addi	a3, a3, 1
	W addi	a4, a4, 1
tight_loop:
	W bne	a0, zero, tight		# halfwords 8 and 9
	c.addi	a5, 1
	c.addi	a5, 1
	c.addi	a5, 1
	c.addi	a5, 1
	c.addi	a5, 1
tight_strad:
	W addi	a6, a6, 1		# halfword 15
	W jal	x0, dm_fill

# ROTATED LOOP
# Entered through its jump to the test, the loop runs as the body block and
# the test block in one line, and the body is the taken target.
	.org	0xa3c
rot_entry:
	W jal	x0, rot_test
rot_body:
	.rept	8
	W addi	a1, a1, 1
	.endr
rot_test:
	W addi	a2, a2, 1
	W addi	a3, a3, 1
rot_loop:
	W bne	a0, zero, rot_body
	W jal	x0, rot_outer
	.org	0xb00
rot_outer:
	W addi	a4, a4, 1
	W addi	a5, a5, 1
	W addi	a6, a6, 1
	W jal	x0, rot_entry

# A PAIR OF TWO MISSES
# dm_a and dm_b sit on both sides of a line boundary, behind fifteen windows
# of compressed code. The last of those windows shares dm_a's line, so a
# fetch that runs into the pair misses on that window first. The test enters
# the pair through a redirect at the last filler instruction instead.
	.org	0xb40
dm_fill:
	.rept	240
	c.addi	a1, 1
	.endr
dm_a:
	.rept	8
	W addi	a2, a2, 1
	.endr
dm_b:
	W addi	a3, a3, 1
dm_loop:
	W bne	a0, zero, dm_fill
	W jal	x0, page_last

# FALL-THROUGH ACROSS A PAGE BOUNDARY
	.org	0xfe0
page_last:
	.rept	8
	W addi	a1, a1, 1
	.endr
page_first:
	W addi	a2, a2, 1
page_loop:
	W bne	a0, zero, page_last
	W jal	x0, tour

# OTHER LINES OF SETS 0x10 AND 0x15
	.org	0x4400
old_c:
	W addi	a3, a3, 1
	W jal	x0, old_d
	.org	0x4540
young_c:
	W addi	a3, a3, 1
	W jal	x0, young_d
	.org	0x8400
old_d:
	W addi	a4, a4, 1
old_loop:
	W bne	a0, zero, old_a
	W jal	x0, young_a
	.org	0x8540
young_d:
	W addi	a4, a4, 1
young_loop:
	W bne	a0, zero, young_a
	W jal	x0, strad_a

# STALE CARRY POINTER
# stale_m is legacy-only (an armed address on the second halfword of
# stale_m_armed) and jumps to stale_a, the last window of page 0x1c, which
# leaves the first half of stale_strad dangling for the block on page 0x1d.
# The lines of stale_m and stale_a share set 0x3f.
	.org	0x8fc0
stale_m:
	W addi	a1, a1, 1
stale_m_armed:
	W addi	a2, a2, 1
	W jal	x0, stale_a
	.org	0xcfe0
stale_a:
	.rept	7
	W addi	a3, a3, 1
	.endr
	c.addi	a4, 1
stale_strad:
	W addi	a5, a5, 1		# halfword 15, into page 0x1d
	c.addi	a4, 1
	W addi	a6, a6, 1
	W jal	x0, stale_m
