	.text
	.globl _start
	.option norelax
	.option rvc
_start:
	c.li	a0, 0

# CORRECT PATH
loop:
	addi	a1, a1, 1
	c.addi	a0, 1
	andi	a2, a0, 3
	beq	a2, zero, skip
	lui	a3, 0x12
	addi	a3, a3, 0x34
	c.add	a4, a3
skip:
	slli	a5, a4, 32
	srli	a5, a5, 32
	c.mv	a6, a5
	bne	a1, zero, loop
	jal	zero, loop

# Nothing below is executed. The harness aims wrong-path blocks here and
# compares every micro-op decoded from it with the model.
	.balign	64
	.globl	sweep_begin
sweep_begin:
	.option	norvc

# INTEGER FORMS
	.macro	rrr op:req
	\op	zero, ra, sp
	\op	a0, t6, s11
	\op	t3, zero, a5
	\op	s1, gp, zero
	.endm

	.macro	rri op:req, low:req, high:req
	\op	ra, zero, \low
	\op	a0, t6, \high
	\op	t4, s2, 0
	\op	zero, a1, 1
	.endm

	.irp	op, add, sub, sll, slt, sltu, xor, srl, sra, or, and, addw, subw, sllw, srlw, sraw
	rrr	\op
	.endr
	.irp	op, mul, mulh, mulhsu, mulhu, div, divu, rem, remu, mulw, divw, divuw, remw, remuw
	rrr	\op
	.endr
	.irp	op, addi, slti, sltiu, xori, ori, andi, addiw
	rri	\op, -2048, 2047
	.endr
	.irp	op, slli, srli, srai
	rri	\op, 1, 63
	.endr
	.irp	op, slliw, srliw, sraiw
	rri	\op, 1, 31
	.endr
	lui	a0, 0
	lui	t6, 0xfffff
	lui	ra, 0x80000
	auipc	s0, 0
	auipc	a7, 0xfffff
	auipc	t0, 0x7ffff

# LOADS, STORES AND CONTROL
	.irp	op, lb, lh, lw, ld, lbu, lhu, lwu
	\op	a0, -2048(a1)
	\op	t6, 2047(zero)
	\op	zero, 0(sp)
	.endr
	.irp	op, sb, sh, sw, sd
	\op	a0, -2048(a1)
	\op	t6, 2047(zero)
	\op	zero, 0(sp)
	.endr
	.irp	op, beq, bne, blt, bge, bltu, bgeu
	\op	a0, a1, . - 4096
	\op	zero, t6, . + 4094
	\op	s3, zero, . + 2
	.endr
	jal	zero, . + 1048574
	jal	ra, . - 1048576
	jal	t1, . + 2
	jalr	zero, 0(ra)
	jalr	ra, -2048(a5)
	jalr	t6, 2047(zero)

# ATOMICS
	.macro	amo name:req
	\name	a0, a1, (a2)
	\name\().aq	zero, t6, (s5)
	\name\().rl	t0, zero, (a3)
	\name\().aqrl	s11, ra, (zero)
	.endm

	.macro	atomics width:req
	lr.\width	a0, (a1)
	lr.\width\().aq	t6, (zero)
	lr.\width\().aqrl	zero, (sp)
	sc.\width	a0, a1, (a2)
	sc.\width\().rl	zero, t6, (s0)
	amo	amoswap.\width
	amo	amoadd.\width
	amo	amoxor.\width
	amo	amoand.\width
	amo	amoor.\width
	amo	amomin.\width
	amo	amomax.\width
	amo	amominu.\width
	amo	amomaxu.\width
	.endm

	atomics	w
	atomics	d

# FLOATING POINT
	.macro	frm op:req
	\op	ft0, ft1, ft2, rne
	\op	fa5, fs11, ft11, rtz
	\op	ft11, fa0, fs0, rdn
	\op	fs1, ft3, ft4, rup
	\op	fa7, ft8, ft9, rmm
	\op	ft2, fa3, fa4, dyn
	.endm

	.macro	ffff op:req
	\op	ft0, ft1, ft2, ft3, rne
	\op	fa5, fs11, ft11, fa0, rtz
	\op	ft11, fa0, fs0, fs1, rdn
	\op	fs1, ft3, ft4, ft5, rup
	\op	fa7, ft8, ft9, ft10, rmm
	\op	ft2, fa3, fa4, fa5, dyn
	.endm

	.macro	fcvt op:req, rd:req, rs:req
	\op	\rd, \rs, rne
	\op	\rd, \rs, rtz
	\op	\rd, \rs, rdn
	\op	\rd, \rs, rup
	\op	\rd, \rs, rmm
	\op	\rd, \rs, dyn
	.endm

	.macro	fp size:req
	frm	fadd.\size
	frm	fsub.\size
	frm	fmul.\size
	frm	fdiv.\size
	ffff	fmadd.\size
	ffff	fmsub.\size
	ffff	fnmsub.\size
	ffff	fnmadd.\size
	fsgnj.\size	ft0, ft1, ft2
	fsgnjn.\size	fs11, ft11, fa0
	fsgnjx.\size	ft3, ft3, ft4
	fmin.\size	fa1, ft5, ft6
	fmax.\size	ft7, fs1, fs2
	feq.\size	a0, ft1, ft2
	flt.\size	zero, ft11, fa0
	fle.\size	t6, fs3, fs4
	fcvt	fsqrt.\size, ft0, fa1
	fcvt	fcvt.w.\size, a0, ft1
	fcvt	fcvt.wu.\size, t6, fs0
	fcvt	fcvt.l.\size, zero, ft11
	fcvt	fcvt.lu.\size, s2, fa7
	fcvt	fcvt.\size\().l, ft11, t6
	fcvt	fcvt.\size\().lu, fa7, s2
	fclass.\size	a0, ft1
	fclass.\size	zero, ft11
	.endm

	fp	s
	fp	d
	fcvt	fcvt.s.w, ft0, a0
	fcvt	fcvt.s.wu, fs0, zero
	fcvt.d.w	ft0, a0
	fcvt.d.wu	fs0, zero
	fcvt	fcvt.s.d, ft0, ft1
	fmv.x.w	a0, ft1
	fmv.w.x	ft0, zero
	fmv.x.d	zero, ft11
	fmv.d.x	fs11, t6
	.irp	op, flw, fld
	\op	ft0, -2048(a1)
	\op	fs11, 2047(zero)
	.endr
	.irp	op, fsw, fsd
	\op	ft0, -2048(a1)
	\op	fs11, 2047(zero)
	.endr

# SYSTEM
	.irp	op, csrrw, csrrs, csrrc
	\op	a0, 0x300, a1
	\op	zero, 0xfff, t6
	\op	t0, 0x000, zero
	.endr
	.irp	op, csrrwi, csrrsi, csrrci
	\op	a0, 0x300, 31
	\op	zero, 0xfff, 0
	\op	t0, 0x001, 17
	.endr
	fence
	fence	r, w
	fence	iorw, iorw
	fence.tso
	fence.i
	ecall
	ebreak
	sret
	mret
	wfi
	sfence.vma
	sfence.vma	a0
	sfence.vma	zero, t6
	sfence.vma	s1, s2

# HINTS
	addi	zero, a0, 5
	slli	zero, a0, 3
	srai	zero, zero, 63
	lui	zero, 0x12
	auipc	zero, 0xfffff
	add	zero, a0, a1
	.word	0x00000013 | (1 << 20)		# addi x0, x0, 1
	.word	0x00200033			# ntl.p1 add x0, x0, x2
	.word	0x00500033			# ntl.all add x0, x0, x5
	.word	0x0100000f			# pause
	.word	0x0000000f			# fence with no sets
	.word	0x00006013 | (10 << 15) | (0x20 << 20)	# prefetch.i 32(a0)
	.word	0x00006013 | (10 << 15) | (0x21 << 20)	# prefetch.r
	.word	0x00006013 | (10 << 15) | (0x23 << 20)	# prefetch.w

# WORD SHIFTS AND ROUNDING MODES
	.set	.Lshamt, 0
	.rept	32
	.word	0x0000101b | (1 << 25) | (.Lshamt << 20) | (10 << 15) | (11 << 7)	# slliw with shamt[5]
	.word	0x0000501b | (1 << 25) | (.Lshamt << 20) | (10 << 15) | (11 << 7)	# srliw with shamt[5]
	.word	0x4000501b | (1 << 25) | (.Lshamt << 20) | (10 << 15) | (11 << 7)	# sraiw with shamt[5]
	.set	.Lshamt, .Lshamt + 1
	.endr
	.set	.Lrm, 0
	.rept	8
	.word	0x42000053 | (.Lrm << 12) | (1 << 15) | (2 << 7)		# fcvt.d.s
	.word	0x40100053 | (.Lrm << 12) | (1 << 15) | (2 << 7)		# fcvt.s.d
	.word	0x00000053 | (.Lrm << 12) | (3 << 20) | (1 << 15) | (2 << 7)	# fadd.s
	.word	0x02000053 | (.Lrm << 12) | (3 << 20) | (1 << 15) | (2 << 7)	# fadd.d
	.word	0x58000053 | (.Lrm << 12) | (1 << 15) | (2 << 7)		# fsqrt.s
	.word	0xc0000053 | (.Lrm << 12) | (1 << 15) | (10 << 7)		# fcvt.w.s
	.word	0xd2200053 | (.Lrm << 12) | (10 << 15) | (2 << 7)		# fcvt.d.l
	.word	0x00000043 | (.Lrm << 12) | (4 << 27) | (3 << 20) | (1 << 15) | (2 << 7)	# fmadd.s
	.word	0x0200004f | (.Lrm << 12) | (4 << 27) | (3 << 20) | (1 << 15) | (2 << 7)	# fnmadd.d
	.set	.Lrm, .Lrm + 1
	.endr

# EXACT ENCODINGS AND RESERVED WIDTHS
	.word	0x00000000
	.word	0xffffffff
	.word	0x00000073 | (1 << 7)		# ecall with rd set
	.word	0x00000073 | (1 << 15)		# ecall with rs1 set
	.word	0x00100073 | (1 << 7)		# ebreak with rd set
	.word	0x00200073			# uret
	.word	0x10200073 | (1 << 15)		# sret with rs1 set
	.word	0x30200073 | (1 << 7)		# mret with rd set
	.word	0x10500073 | (1 << 15)		# wfi with rs1 set
	.word	0x7b200073			# dret
	.word	0x12000073 | (1 << 7)		# sfence.vma with rd set
	.word	0x16000073			# sinval.vma
	.word	0x22000073			# hfence.vvma
	.word	0x62000073			# hfence.gvma
	.word	0xfff0100f | (31 << 15) | (31 << 7)	# fence.i with reserved fields set
	.word	0xf000000f | (31 << 15) | (31 << 7) | (5 << 12)	# misc-mem funct3 5
	.word	0x00004073 | (10 << 15) | (11 << 7)	# system funct3 4
	.word	0x0000002f | (10 << 15) | (11 << 7)	# amoadd.b
	.word	0x0000102f | (10 << 15) | (11 << 7)	# amoadd.h
	.word	0x0000402f | (10 << 15) | (11 << 7)	# amoadd.q
	.word	0x1000202f | (1 << 20) | (10 << 15) | (11 << 7)	# lr.w with rs2 set
	.word	0x1000302f | (31 << 20) | (10 << 15) | (11 << 7)	# lr.d with rs2 set
	.word	0x0000706f				# jal, bits 14 to 12 are immediate
	.word	0x00001067 | (10 << 15) | (11 << 7)	# jalr funct3 1
	.word	0x00002063				# branch funct3 2
	.word	0x00003063				# branch funct3 3
	.word	0x00007003				# load funct3 7
	.word	0x00004023				# store funct3 4
	.word	0x00001007				# load-fp funct3 1
	.word	0x00004007				# load-fp funct3 4 (flq)
	.word	0x00001027				# store-fp funct3 1
	.word	0x00004027				# store-fp funct3 4 (fsq)
	.word	0x04000053				# fadd.h
	.word	0x06000053				# fadd.q
	.word	0x00000047 | (2 << 25)			# fmsub.h
	.word	0x00000047 | (3 << 25)			# fmsub.q

# GRIDS
# Register fields follow the loop counters, so neighbouring words differ in
# more than the swept field.
	.macro	grid_r opcode:req
	.set	.Lf7, 0
	.rept	128
	.set	.Lf3, 0
	.rept	8
	.word	(.Lf7 << 25) | (((.Lf7 * 3 + .Lf3) & 31) << 20) | (((.Lf3 * 7 + .Lf7) & 31) << 15) | (.Lf3 << 12) | (((.Lf7 + 5 * .Lf3) & 31) << 7) | \opcode
	.set	.Lf3, .Lf3 + 1
	.endr
	.set	.Lf7, .Lf7 + 1
	.endr
	.endm

	.macro	grid_rs2 funct7:req
	.set	.Lrs2, 0
	.rept	32
	.word	(\funct7 << 25) | (.Lrs2 << 20) | (((.Lrs2 * 5 + 3) & 31) << 15) | ((.Lrs2 & 7) << 12) | (((.Lrs2 + 9) & 31) << 7) | 0x53
	.set	.Lrs2, .Lrs2 + 1
	.endr
	.endm

	.macro	grid_fma opcode:req
	.set	.Lfmt, 0
	.rept	4
	.set	.Lrm, 0
	.rept	8
	.word	(((.Lrm * 3 + 1) & 31) << 27) | (.Lfmt << 25) | (((.Lrm + 7) & 31) << 20) | (((.Lfmt * 9) & 31) << 15) | (.Lrm << 12) | ((.Lrm ^ 21) << 7) | \opcode
	.word	(31 << 27) | (.Lfmt << 25) | (.Lrm << 20) | (.Lfmt << 15) | (.Lrm << 12) | \opcode
	.set	.Lrm, .Lrm + 1
	.endr
	.set	.Lfmt, .Lfmt + 1
	.endr
	.endm

	.macro	grid_system
	.set	.Lf7, 0
	.rept	128
	.irp	rs2, 0, 1, 2, 5
	.word	(.Lf7 << 25) | (\rs2 << 20) | 0x73
	.endr
	.set	.Lf7, .Lf7 + 1
	.endr
	.endm

	.macro	grid_major
	.set	.Lmajor, 0
	.rept	32
	.set	.Lf3, 0
	.rept	8
	.irp	upper, 0x000, 0xfff, 0x555, 0x823
	.word	(\upper << 20) | (((.Lmajor + .Lf3) & 31) << 15) | (.Lf3 << 12) | (((.Lmajor * 3) & 31) << 7) | (.Lmajor << 2) | 3
	.endr
	.set	.Lf3, .Lf3 + 1
	.endr
	.set	.Lmajor, .Lmajor + 1
	.endr
	.endm

	grid_major
	.irp	opcode, 0x13, 0x1b, 0x33, 0x3b, 0x2f, 0x53
	grid_r	\opcode
	.endr
	.irp	funct7, 0x20, 0x21, 0x2c, 0x2d, 0x60, 0x61, 0x68, 0x69, 0x70, 0x71, 0x78, 0x79
	grid_rs2 \funct7
	.endr
	.irp	opcode, 0x43, 0x47, 0x4b, 0x4f
	grid_fma \opcode
	.endr
	grid_system

# COMPRESSED FORMS
	.option	rvc
	c.addi4spn	a0, sp, 1020
	c.addi4spn	s0, sp, 4
	c.fld	fa0, 248(a1)
	c.lw	s1, 124(a5)
	c.ld	a2, 0(s0)
	c.fsd	fs1, 8(a4)
	c.sw	a3, 64(a2)
	c.sd	s0, 248(s1)
	c.nop
	c.addi	a0, -32
	c.addi	t6, 31
	c.addiw	ra, -1
	c.addiw	a5, 0
	c.li	a0, -32
	c.li	t6, 31
	c.lui	a5, 0xfffe0
	c.lui	ra, 1
	c.addi16sp	sp, -512
	c.addi16sp	sp, 496
	c.srli	a0, 63
	c.srli	s1, 1
	c.srai	a5, 32
	c.srai	s0, 1
	c.andi	a2, -32
	c.andi	a3, 31
	c.sub	a0, a1
	c.xor	s0, s1
	c.or	a4, a5
	c.and	a2, a3
	c.subw	a0, a1
	c.addw	s1, a5
	c.j	. - 2048
	c.j	. + 2046
	c.beqz	a0, . - 256
	c.bnez	s1, . + 254
	c.slli	a0, 63
	c.slli	t6, 1
	c.fldsp	ft0, 504(sp)
	c.lwsp	a0, 252(sp)
	c.ldsp	t6, 0(sp)
	c.jr	ra
	c.mv	a0, t6
	c.ebreak
	c.jalr	a5
	c.add	s0, t6
	c.fsdsp	ft0, 504(sp)
	c.swsp	a0, 252(sp)
	c.sdsp	t6, 0(sp)

# COMPRESSED HINTS AND RESERVED ENCODINGS
	.half	0x0005			# c.nop with an immediate
	.half	0x0501			# c.addi a0, 0
	.half	0x4015			# c.li x0, 5
	.half	0x6005			# c.lui x0, 1
	.half	0x802a			# c.mv x0, a0
	.half	0x902a			# c.add x0, a0
	.half	0x900a			# c.ntl.p1
	.half	0x0006			# c.slli x0, 1
	.half	0x0502			# c.slli a0, 0
	.half	0x8001			# c.srli s0, 0
	.half	0x8401			# c.srai s0, 0
	.half	0x0000			# zero halfword
	.half	0x0004			# c.addi4spn with no immediate
	.half	0x001c
	.half	0x8000			# quadrant 0, funct3 4
	.half	0x9ffc
	.half	0x2001			# c.addiw x0
	.half	0x3005
	.half	0x6001			# c.lui x0, 0
	.half	0x6081			# c.lui ra, 0
	.half	0x6f81			# c.lui t6, 0
	.half	0x6101			# c.addi16sp 0
	.half	0x9c41			# reserved subw and addw slots
	.half	0x9c61
	.half	0x9fc1
	.half	0x9fe1
	.half	0x4002			# c.lwsp x0
	.half	0x6002			# c.ldsp x0
	.half	0x8002			# c.jr x0
	.half	0x2001 | (10 << 7)	# c.jal on RV32, c.addiw here
	.half	0x6000 | (3 << 10)	# c.flw on RV32, c.ld here
	.half	0xe000 | (3 << 10)	# c.fsw on RV32, c.sd here
	.half	0x6002 | (10 << 7)	# c.flwsp on RV32, c.ldsp here
	.half	0xe002 | (10 << 2)	# c.fswsp on RV32, c.sdsp here
	.half	0x9001 | (7 << 7)	# c.srli with shamt[5]
	.half	0x9401 | (7 << 7)	# c.srai with shamt[5]
	.half	0x1002 | (5 << 7)	# c.slli with shamt[5]

# EVERY COMPRESSED ENCODING
	.set	.Lhalf, 0
	.rept	0x4000
	.half	.Lhalf << 2
	.half	(.Lhalf << 2) | 1
	.half	(.Lhalf << 2) | 2
	.set	.Lhalf, .Lhalf + 1
	.endr

# RANDOM ENCODINGS
# The harness fills both areas from a fixed seed: 32-bit words first, then
# halfwords that are not the start of a 32-bit instruction.
	.balign	4
	.globl	sweep_random_words
sweep_random_words:
	.skip	4 * 4096
	.globl	sweep_random_halfwords
sweep_random_halfwords:
	.skip	2 * 4096
	.globl	sweep_end
sweep_end:
	.skip	64
