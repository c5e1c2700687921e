	.option norelax
	.section .text.compressed, "ax", @progbits
	.balign 4096

	# uint64_t compressed_loop(const uint64_t *data, long count, long rounds)
	.globl compressed_loop
compressed_loop:
	mv	t0, a0
	mv	t1, a1
	mv	t2, a2
	li	a2, 0
outer:
	mv	a0, t0
	mv	a1, t1
	j	inner

	# The inner loop crosses into the next page. The two 32-bit instructions
	# straddle a window and the page boundary, and every other one is 16-bit.
	.org	0xfd0
inner:
	c.ld	a3, 0(a0)
	c.mv	a4, a3
	c.slli	a4, 13
	c.xor	a4, a3
	c.mv	a5, a4
	c.srli	a5, 7
	c.xor	a4, a5
	.option push
	.option norvc
	add	a2, a2, a4
	.option pop
	c.mv	a5, a2
	c.slli	a5, 17
	c.or	a5, a4
	c.srai	a5, 3
	c.and	a5, a3
	c.sub	a2, a5
	c.addiw	a4, 5
	c.subw	a3, a4
	c.add	a2, a3
	c.andi	a3, -16
	c.srli	a3, 1
	c.add	a2, a3
	c.addi	a0, 8
	c.addi	a1, -1
page_end:
	.option push
	.option norvc
	xor	a2, a2, a1
	.option pop
	c.addi	a2, 7
	c.bnez	a1, inner

	addi	t2, t2, -1
	bnez	t2, outer
	mv	a0, a2
	ret

	# LAYOUT
	.ifne	page_end - inner - (0xffe - 0xfd0)
	.error	"the second 32-bit instruction must straddle the page boundary"
	.endif
