	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.li	a0, 0
	W jal	x0, fuse_loop

# PAIRS IN ONE WINDOW
	.balign	32
fuse_loop:
expect_fuse_li_a:
	W lui	a0, 0x12345
	W addi	a0, a0, 0x678
expect_fuse_li_b:
	W lui	a1, 0x1
	c.addi	a1, 5
expect_fuse_li_c:
	c.lui	a2, 1
	W addi	a2, a2, 7
expect_fuse_li_d:
	c.lui	a3, 2
	c.addi	a3, 3
expect_fuse_la_a:
	W auipc	a4, 0
	W addi	a4, a4, 16

	.balign	32
expect_fuse_zext_a:
	W slli	a5, a6, 32
	W srli	a5, a5, 32
expect_fuse_zext_b:
	c.slli	a5, 32
	c.srli	a5, 32
expect_fuse_zext_c:
	c.slli	s1, 32
	W srli	s1, s1, 32
expect_fuse_zext_d:
	W slli	s0, a2, 32
	c.srli	s0, 32
expect_fuse_li_e:
	W lui	t0, 0xfffff
	W addi	t0, t0, -1

	.balign	32
expect_fuse_call_a:
	W auipc	t0, 0
	W jalr	t0, 12(t0)
	FILL	2
expect_fuse_jump_a:
	W auipc	t1, 0
	W jalr	x0, 12(t1)
	FILL	2
expect_fuse_call_b:
	W auipc	ra, 1
	c.jalr	ra			# lands one page on
call_b_return:
	c.addi	a0, 1
expect_fuse_jump_b:
	W auipc	t2, 1
	c.jr	t2			# lands one page on
jump_b_return:
	c.addi	a0, 1

# PAIRS THAT DO NOT FUSE
	.balign	32
expect_nofuse_rd:
	W lui	a0, 1
	W addi	a1, a0, 1
expect_nofuse_x0:
	W lui	x0, 1
	W addi	x0, x0, 5
expect_nofuse_shift_first:
	W slli	a5, a6, 31
	W srli	a5, a5, 32
expect_nofuse_shift_second:
	W slli	a5, a6, 32
	W srli	a5, a5, 31

	.balign	32
expect_nofuse_call_rd:
	W auipc	t0, 0
	W jalr	t1, 12(t0)
	FILL	2
expect_nofuse_addiw:
	W lui	a0, 1
	W addiw	a0, a0, 1
expect_nofuse_la_rd:
	W auipc	a4, 0
	W addi	a5, a4, 4
expect_nofuse_order:
	W addi	a0, a0, 1
	W lui	a0, 1

	.balign	32
expect_nofuse_compressed_rd:
	W lui	a0, 1
	c.addi	a1, 1
expect_nofuse_nop_between:
	W lui	a2, 1
	c.nop
	W addi	a2, a2, 1
expect_nofuse_compressed_shift:
	c.slli	a5, 31
	c.srli	a5, 32
	W jal	x0, window_pairs

# PAIRS ACROSS A WINDOW
	.balign	32
window_pairs:
	FILL	14
expect_nofuse_window_a:
	W lui	a0, 2			# halfwords 14 and 15
	W addi	a0, a0, 1		# next window
	FILL	13
expect_nofuse_window_b:
	c.lui	a1, 3			# halfword 15
	c.addi	a1, 1			# next window
	FILL	12
expect_nofuse_window_c:
	W lui	a2, 4			# halfwords 13 and 14
	W addi	a2, a2, 1		# straddler
	FILL	14
expect_nofuse_window_d:
	W lui	a3, 5			# straddler
	W addi	a3, a3, 1
	FILL	11
expect_nofuse_window_e:
	W slli	a4, a5, 32		# halfwords 14 and 15
	c.srli	a4, 32			# next window
	W jal	x0, fuse_loop

# LANDING PADS
	.org	expect_fuse_call_b - _start + 0x1000
	W jal	x0, call_b_return
	.org	expect_fuse_jump_b - _start + 0x1000
	W jal	x0, jump_b_return
