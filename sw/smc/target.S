	.option norelax
	.option norvc
	.section .patch, "awx", @progbits
	.balign 64

	# uint64_t patch_target(uint64_t value), rewritten between rounds
	.globl patch_target
patch_target:
	lui	a1, 0
	addi	a1, a1, 0
	add	a0, a0, a1
	addi	a0, a0, 1
	nop
	ret
