	.include "macros.inc"

	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.li	a0, 0

# LOOP PAGE
# Mapped at VA 0x500000 in ASID 5. The tests cut its windows into blocks
# as the predictor would, so it holds no branch.
	.org	0x1000
loop_page:
	.rept	1024
	W addi	a0, a0, 1
	.endr

# MISS PAGE
# Mapped at VA 0x501000. Its lines are fetched only after the loop is
# cached, so every block there misses.
miss_page:
	.rept	1024
	W addi	a1, a1, 1
	.endr
