	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.addi	a0, 1			# the testbench switches to a translated context here
	W jal	x0, page_loop

# FAULT HANDLER RETURNS
	.org	0x800
recover_access:
	W jal	x0, page_fault_page

	.org	0x900
recover_page:
	W jal	x0, page_loop

# PAGES 0x10 TO 0x13
	.org	0xfc0
page_loop:
	.rept	13
	c.addi	a0, 1
	.endr
	W lui	a2, 0x7			# 0x10fda
	W addi	a2, a2, 1		# 0x10fde
	c.addi	a0, 1
	W addi	a3, a3, 1
	c.addi	a0, 1
	c.addi	a0, 1
	c.addi	a0, 1
	W addi	a4, a4, 1
	W addi	a5, a5, 1
	c.addi	a0, 1
	c.addi	a0, 1
	W lui	a6, 0x9			# 0x10ffa
page_straddler:
	W addi	a1, a1, 1		# 0x10ffe, straddles into page 0x11
	c.addi	a0, 1
pair_on_page_one:
	W lui	a3, 0x8
	W addi	a3, a3, 2
	W jal	x0, page_one_end

	.org	0x1fe0
page_one_end:
	.rept	14
	c.addi	a0, 1
	.endr
pair_across_page:
	W lui	a4, 0x9			# 0x11ffc
	W addi	a4, a4, 3		# 0x12000
	c.addi	a0, 1
	W jal	x0, page_two_end

	.org	0x2fe0
page_two_end:
	.rept	15
	c.addi	a0, 1
	.endr
compressed_pair_across_page:
	c.lui	a5, 1			# 0x12ffe
	c.addi	a5, 1			# 0x13000
	W jal	x0, straddler_first_page

# PAGES 0x14 AND 0x15
	.org	0x4fe0
	.rept	15
	c.addi	a0, 1
	.endr
straddler_first_page:
	W addi	a2, a2, 1		# 0x14ffe, entered by a jump: block [15..15]
	c.addi	a0, 1
	W jal	x0, into_access_fault

	.org	0x5fe0
into_access_fault:
	.rept	14
	c.addi	a0, 1
	.endr
	W addi	a3, a3, 1		# 0x15ffc, falls through into page 0x16

# PAGES 0x16 AND 0x17
	.org	0x6000
access_fault_page:
	c.addi	a0, 1
	W jal	x0, page_fault_page

	.org	0x7100
page_fault_page:
	c.addi	a0, 1
	W jal	x0, page_loop
