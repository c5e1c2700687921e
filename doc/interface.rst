Tinker-UOC interface specification
==================================

Tinker-UOC delivers micro-ops for one RV64GC hart. The branch predictor hands
it predicted fetch blocks, and it hands rename a stream of micro-ops, up to six
per cycle. Between the two sit a fetch target queue (FTQ), a 64 KiB
instruction cache, an aligner, a 4-wide decoder with macro-op fusion, a
micro-op cache, a path controller and a 48-entry micro-op queue.

This document states what is seen at the ports and registers of
``tk_frontend``. The testbench and the reference model are written from it
alone. Where it and the RTL disagree, this document decides which is fixed.

Clock and reset
---------------

There is one clock, ``clk_i`` (425 MHz), and one active-low asynchronous
reset, ``rst_ni``. ``rst_ni`` is asserted asynchronously and must be released
synchronously to ``clk_i``, with recovery and removal met at the block's pin.
Every transfer is sampled at the rising edge of ``clk_i``.

Reset empties every queue and pipeline, clears every valid bit of both caches
and the reuse filter (the bits sit in flops, so no array walk is needed),
drops the fetch context to ASID 0 with translation off, and loads the
register defaults. Counters restart at zero.

- Every ready output of the block is low while ``rst_ni`` is low, so no port
  accepts a transfer while the logic behind it is in reset.
- In the first cycle after ``rst_ni`` rises, every ready whose rule allows it
  is high, so the first transfer after reset is accepted.
- The L2 side abandons every transaction open with the front end when the
  front end's reset is asserted. It drops fill beats not yet delivered and
  expects no ack for a snoop not yet acked. The ITLB likewise drops
  responses owed to requests made before the reset.

The block has a single clock domain, so there is no partial reset.

Ports
-----

All multi-bit payloads are packed structs from ``tk_pkg``. Bit positions are
given where a testbench reads the packed form.

Predictor
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``pred_valid_i``
     - in
     - 2
     - block 0 offered; block 1 offered (only with block 0)
   * - ``pred_block_i``
     - in
     - 2 x 83
     - ``pred_block_t`` per slot, slot 1 in the upper half
   * - ``pred_ready_o``
     - out
     - 1
     - both offered blocks are taken
   * - ``resync_valid_o``
     - out
     - 1
     - one-cycle resync request to the predictor
   * - ``resync_pc_o``
     - out
     - 39
     - PC the predictor restarts from

``pred_block_t`` holds, from the most significant bit: ``start_pc`` [82:44]
(halfword aligned VA), ``end_hw`` [43:40], ``taken`` [39] and ``next_pc``
[38:0] (the predicted target when taken, otherwise ignored).

A slot transfers when its valid bit and ``pred_ready_o`` are both high. Slot 0
is the older block. ``pred_ready_o`` is high when the FTQ has two free
entries. Blocks transferred in a cycle in which ``redirect_valid_i`` or
``resync_valid_o`` is high are dropped. The predictor restarts from the
redirect PC or ``resync_pc_o`` in the next cycle. When both are high in one
cycle, it restarts from the redirect PC.

The predictor must obey these rules, and the FTQ checks them with
assertions:

- ``start_pc`` and ``end_hw`` lie in one window, and ``end_hw`` is not below
  the start halfword.
- A block that is not taken ends at halfword 15.
- The block after a not-taken block starts at halfword 0 of the next window.

ITLB
~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``itlb_req_valid_o``
     - out
     - 1
     - lookup request
   * - ``itlb_req_ready_i``
     - in
     - 1
     - ITLB takes the request
   * - ``itlb_req_vpn_o``
     - out
     - 27
     - VA[38:12]
   * - ``itlb_req_asid_o``
     - out
     - 16
     - ASID of the block
   * - ``itlb_req_xlate_o``
     - out
     - 1
     - translation enabled for the block
   * - ``itlb_resp_valid_i``
     - in
     - 1
     - response, one per accepted request, in request order
   * - ``itlb_resp_ppn_i``
     - in
     - 32
     - PA[43:12]
   * - ``itlb_resp_fault_i``
     - in
     - 2
     - 0 none, 1 page fault, 2 access fault

At most one request is made per cycle. Several may be outstanding, up to
four. A request held without a transfer is withdrawn in a cycle in which
``redirect_valid_i`` or ``resync_valid_o`` is high; otherwise it is held with
the same page until it is taken. The ITLB answers every accepted request, including those made before a
redirect or resync. The front end discards those answers. There is no ready
on the response.

L2
~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``l2_req_valid_o``
     - out
     - 1
     - demand miss request
   * - ``l2_req_ready_i``
     - in
     - 1
     - L2 takes the request
   * - ``l2_req_line_o``
     - out
     - 38
     - PA[43:6] of the line
   * - ``l2_fill_valid_i``
     - in
     - 1
     - one fill beat
   * - ``l2_fill_data_i``
     - in
     - 256
     - 32 bytes, byte 0 in bits [7:0]
   * - ``l2_fill_error_i``
     - in
     - 1
     - the beat carries an error
   * - ``l2_snoop_valid_i``
     - in
     - 1
     - back-invalidation of a line
   * - ``l2_snoop_ready_o``
     - out
     - 1
     - the front end takes the snoop
   * - ``l2_snoop_line_i``
     - in
     - 38
     - PA[43:6] of the snooped line
   * - ``l2_snoop_ack_valid_o``
     - out
     - 1
     - the snoop is complete
   * - ``l2_snoop_ack_ready_i``
     - in
     - 1
     - L2 takes the ack

Every accepted request is answered with exactly two fill beats, in order:
bytes 0 to 31 of the line, then bytes 32 to 63. Beats may be separated by
idle cycles, and the answers to successive requests come in request order.
The fill has no ready and the front end takes every beat. If either beat has
``l2_fill_error_i`` set, the line is not installed.

At most one demand miss is outstanding. A miss request is held, with the
same line, until L2 takes it, across redirects and resyncs. A snoop is taken
when
``l2_snoop_ready_o`` is high, which it is not while an earlier snoop waits for
its ack, so at most one snoop is open at a time. The ack is held until
``l2_snoop_ack_ready_i``, and fetches, misses and fills go on meanwhile. L2 may send a snoop for any line at any time,
including the line of the outstanding miss. A request that L2 takes after it
has sent a snoop is answered with the line as it stands after that snoop. L2
must snoop every write to a line for which it has taken a miss request, even
while the fill is under way, because the front end cannot detect a fill torn
by such a write.

A poisoned miss (see `Snoops and inclusion`_) is still received to its last
beat. Its beats are neither installed nor forwarded, its error flag is
ignored, and the request is sent again only after the last beat.

Rename
~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``uop_valid_o``
     - out
     - 6
     - micro-ops offered, contiguous from slot 0
   * - ``uop_o``
     - out
     - 6 x 134
     - ``uop_t`` per slot, slot 0 oldest, slot 5 in the upper bits
   * - ``uop_ready_i``
     - in
     - 1
     - rename takes every offered micro-op
   * - ``redirect_valid_i``
     - in
     - 1
     - flush and restart
   * - ``redirect_pc_i``
     - in
     - 39
     - restart PC (the predictor restarts there)
   * - ``redirect_asid_i``
     - in
     - 16
     - ASID from now on
   * - ``redirect_xlate_i``
     - in
     - 1
     - translation enabled from now on

When ``uop_ready_i`` is high, every offered micro-op is taken. Nothing is
taken in a cycle in which ``redirect_valid_i`` is high, and nothing is
offered in the cycle in which ``resync_valid_o`` is high. The valid bits are
contiguous: slot k is valid only when slot k-1 is.

The fetch context (ASID and translation enable) changes only with a redirect.
The core redirects on every trap, return, ``satp`` write and privilege
change, so each block carries the context it was fetched in.

Maintenance
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``fencei_valid_i``
     - in
     - 1
     - fence.i request
   * - ``fencei_ready_o``
     - out
     - 1
     - the request is taken
   * - ``fencei_done_o``
     - out
     - 1
     - one-cycle pulse when the fence.i is complete
   * - ``sfence_valid_i``
     - in
     - 1
     - sfence.vma request
   * - ``sfence_ready_o``
     - out
     - 1
     - the request is taken
   * - ``sfence_all_i``
     - in
     - 1
     - every ASID (otherwise ``sfence_asid_i`` only)
   * - ``sfence_asid_i``
     - in
     - 16
     - ASID to invalidate
   * - ``sfence_done_o``
     - out
     - 1
     - one-cycle pulse when the sfence.vma is complete

A fence.i flash-clears the instruction cache and micro-op cache valid bits,
poisons an outstanding miss, aborts a build in progress, resyncs, and then
pulses ``fencei_done_o``. No micro-op fetched before the fence.i is delivered
after the resync. An sfence.vma drops the FTQ's reused translation,
invalidates every micro-op cache entry of the ASID (or all entries), stops
all builds until the next redirect, and then pulses ``sfence_done_o``. The
core follows both with a redirect. One maintenance request of each kind is
open at a time.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - dir
     - width
     - meaning
   * - ``reg_req_valid_i``
     - in
     - 1
     - register access
   * - ``reg_req_ready_o``
     - out
     - 1
     - the access is taken
   * - ``reg_req_write_i``
     - in
     - 1
     - write (otherwise read)
   * - ``reg_req_addr_i``
     - in
     - 12
     - byte address
   * - ``reg_req_wdata_i``
     - in
     - 64
     - write data
   * - ``reg_resp_valid_o``
     - out
     - 1
     - one-cycle response pulse
   * - ``reg_resp_rdata_o``
     - out
     - 64
     - read data (0 for writes and errors)
   * - ``reg_resp_error_o``
     - out
     - 1
     - the access failed and had no effect

One access is open at a time. The response comes in the cycle after the
access is taken, except for a write to a breakpoint register (see
`Breakpoints`_).

Windows, blocks and instructions
--------------------------------

A window is a naturally aligned 32-byte VA range, 16 halfwords numbered 0 to
15. A fetch block lies in one window and covers halfwords ``start`` to
``end`` (``start`` is ``start_pc[4:1]``). A block that is not taken ends at
halfword 15. A taken block ends at the last halfword of its predicted-taken
branch.

An instruction belongs to the block that holds its last halfword. A 32-bit
instruction whose first halfword is halfword 15 of window W is a
*straddler*. It belongs to the next block, in window W+1, and its PC is the
base of W+1 minus 2.

A block is *sequential* when the block before it was not taken and no
redirect or resync lies between them. The first block after a redirect or
resync is not sequential. A sequential block has *carry-in* when the block
before it left a dangling halfword, and then its first instruction is the
straddler.

Instructions of a block are found by walking from its start: from halfword
-1 with carry-in, otherwise from ``start``. The low two bits of the first
halfword give the length (``11`` is 32 bits, anything else 16 bits). Three
endings are special:

- A 32-bit instruction that starts at halfword 15 of a block that is not
  taken is left dangling for the next block.
- A 32-bit instruction that starts at the end halfword of a taken block is
  incomplete. It is delivered as a *partial* micro-op at its PC (see
  `Exceptions and markers`_), so that rename redirects and the predictor
  drops the false prediction.
- A block that holds no instruction of its own, for example ``[15..15]``
  holding only a straddler's first halfword, produces no micro-op.

A dangling halfword is dropped when a redirect or resync follows it.

A block on the same 4 KiB page and in the same context as the block before
it reuses that block's translation. Otherwise it takes one ITLB lookup. The
instruction bytes of a block are read from the PA its translation gives.

Micro-op stream
---------------

The delivered stream is a function of instruction memory, the sequence of
blocks taken from the predictor since the last redirect or resync, the
translation of each block, the fill errors and the armed breakpoints. It does
not depend on timing, on decode-group boundaries or on which path delivered
it. The reference model computes it from exactly these inputs.

Micro-ops are delivered in block order, and within a block in instruction
order. Every instruction of a delivered block is covered exactly once, by
one micro-op or through the count of a later one.

Fusion
~~~~~~

Two consecutive instructions fuse into one micro-op when their expanded
32-bit forms match one of these pairs. Compressed encodings fuse through
their expanded forms.

.. list-table::
   :header-rows: 1

   * - first
     - second
     - condition
     - micro-op
   * - ``lui rd, u``
     - ``addi rd, rd, i``
     - rd is not x0
     - ``LI``, fuse 1
   * - ``auipc rd, u``
     - ``addi rd, rd, i``
     - rd is not x0
     - ``LA``, fuse 2
   * - ``auipc rd, u``
     - ``jalr rd, i(rd)``
     - rd is not x0
     - ``CALL_FAR``, fuse 3
   * - ``auipc rd, u``
     - ``jalr x0, i(rd)``
     - rd is not x0
     - ``JUMP_FAR``, fuse 3
   * - ``slli rd, rs, 32``
     - ``srli rd, rd, 32``
     - rd is not x0
     - ``ZEXT_W``, fuse 4

A pair fuses only when both instructions are in one block (and so in one
window), neither is a straddler, neither is illegal or carries an armed
breakpoint, and the first is not the last instruction of a taken block. A
pair across a window or page boundary therefore never fuses. No instruction
can be both the first and the second of a pair, so pairing in program order
is unambiguous.

The fused micro-op has the first instruction's PC, the sum of both lengths,
a count of 2 plus any eliminated nops before it, ``rd`` of the first
instruction, and ``imm`` = {``u`` [31:12], ``i`` [11:0]} (the 20-bit upper
immediate and the 12-bit lower immediate as encoded). ``ZEXT_W`` carries
``rs1`` = ``rs`` and ``imm`` = 0. ``JUMP_FAR`` still writes ``rd`` with the
auipc result, and ``CALL_FAR`` writes ``rd`` with the return address (PC + 8
for two 32-bit instructions, the PC after the pair in general).

Nop elimination
~~~~~~~~~~~~~~~

The canonical nops are ``addi x0, x0, 0`` (``0x00000013``) and ``c.nop``
(``0x0001``). A canonical nop is eliminated when a micro-op that is not
eliminated follows it in the same block. Its instruction count rides on that
micro-op. A run of nops at the end of a block becomes one ``NOP`` micro-op,
at the PC and length of the last nop of the run, with a count covering the
run. A straddling ``addi x0, x0, 0`` is never eliminated. It is the first
instruction of its block, so it is delivered as a ``NOP`` micro-op with count
1, and nops just before it belong to the previous block. A ``NOP`` micro-op
has every register 0 with file ``NONE`` and ``imm`` 0.

Exceptions and markers
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - exc
     - name
     - delivered
   * - 1
     - page fault
     - once per block whose translation faults, at the block's first
       instruction; nothing more until a redirect or resync
   * - 2
     - access fault
     - once per block whose translation gives an access fault, or whose
       demand fill returns an error; nothing more until a redirect or
       resync
   * - 3
     - illegal instruction
     - in place of an illegal instruction; ``imm`` holds its raw bits
       (a compressed one zero-extended)
   * - 4
     - breakpoint
     - in place of an instruction whose PC matches an armed breakpoint
   * - 5
     - partial
     - for an incomplete instruction at the end of a taken block

The *first instruction* of a faulting block is the straddler when the block
has carry-in. Then the fault micro-op has PC = window base - 2 and
``exc_high`` set, because the faulting bytes are the straddler's second
halfword. Otherwise its PC is the block's start PC and ``exc_high`` is
clear. A block ``[15..15]`` whose page faults therefore gives a fault at
window base + 30 with ``exc_high`` clear, and the core reports PC + 2 as the
faulting address when ``exc_high`` is set.

Exception and marker micro-ops have ``op`` = ``NONE``, ``unit`` = 0, every
register 0 with file ``NONE``, ``fuse`` 0 and ``imm`` 0 (except the raw bits
of an illegal instruction). Their count is 1 plus the
eliminated nops before them. Their length is the instruction's length (4 for
partial, 2 for fetch faults). The instruction that an exception replaces is
not executed, and rename must not retire it.

Breakpoints
~~~~~~~~~~~

Four comparators (BKPT0 to BKPT3) each hold an enable and a halfword address.
A breakpoint micro-op replaces the instruction whose PC equals an armed
address. An armed address on the second halfword of a 32-bit instruction
matches nothing. A fetch fault of a block takes priority over a breakpoint on
its first instruction, and a breakpoint takes priority over the partial and
illegal-instruction markers. A straddler is matched on its own PC (base - 2).
An armed address equal to the PC of a fused pair's second instruction stops
the pair from fusing, so the first instruction is delivered alone and the
second becomes a breakpoint micro-op. A block with an armed address in
``[start - 2, end]`` is legacy-only and is never delivered from the micro-op
cache.

A write to a breakpoint register resyncs the front end and aborts a build in
progress. Its response comes after the resync, and every micro-op delivered
after the response was fetched with the new setting. Micro-ops taken by
rename before the response were fetched with the old setting.

Micro-op format
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``pc``
     - [133:95]
     - VA of the micro-op's first instruction
   * - ``length``
     - [94:91]
     - bytes of its own instruction or pair, 2 to 8 (eliminated nops not
       included)
   * - ``count``
     - [90:86]
     - instructions it stands for: eliminated nops plus 1, or plus 2 for a
       fused pair (1 to 16)
   * - ``fuse``
     - [85:83]
     - 0 none, 1 lui/addi, 2 auipc/addi, 3 auipc/jalr, 4 slli/srli
   * - ``unit``
     - [82:79]
     - unit class (table below)
   * - ``op``
     - [78:71]
     - operation code (list below)
   * - ``rd``, ``rs1``, ``rs2``, ``rs3``
     - [70:66], [65:61], [60:56], [55:51]
     - register numbers
   * - ``rd_file`` ... ``rs3_file``
     - [50:49], [48:47], [46:45], [44:43]
     - 0 none, 1 integer, 2 floating point
   * - ``imm``
     - [42:11]
     - immediate (rules below)
   * - ``exc``
     - [10:8]
     - exception or marker (table above)
   * - ``exc_high``
     - [7]
     - the fault lies in the straddler's second halfword
   * - ``path``
     - [6]
     - 0 legacy path, 1 micro-op cache
   * - ``seq``
     - [5:0]
     - FTQ sequence number of the block

Register fields name what the instruction reads and writes, after expansion.
A destination of x0 or no destination gives ``rd`` 0 with file ``NONE``. An
unused source gives 0 with file ``NONE``. A source of x0 keeps file
``INTEGER``. The CSR immediate forms put ``uimm`` in ``rs1`` with file
``NONE``.

``imm`` holds, by format: the sign-extended immediate of I, S, B and J
formats (B and J as byte offsets); ``u << 12`` for lui and auipc; the shift
amount for immediate shifts; the CSR number in [11:0] for CSR instructions;
``inst[31:20]`` for fence; ``{aq, rl}`` in [1:0] for LR, SC and AMOs; the
rounding mode in [2:0] for floating-point instructions that have one. Other
instructions carry 0. FP loads and stores carry their offset.

The unit classes are 0 none, 1 ALU (integer arithmetic, logic, shifts, lui,
auipc, ``NOP``, ``LI``, ``LA``, ``ZEXT_W``), 2 branch, 3 jump (jal, jalr,
``CALL_FAR``, ``JUMP_FAR``), 4 multiply, 5 divide and remainder, 6 load
(integer and FP), 7 store (integer and FP), 8 atomic (LR, SC, AMO), 9 FPU
(every FP operation but divide and square root), 10 FP divide and square
root, 11 CSR, 12 system (fence, fence.i, ecall, ebreak, sret, mret, wfi,
sfence.vma).

The operation codes are: 0 NONE, 1 LUI, 2 AUIPC, 3 JAL, 4 JALR, 5 BEQ, 6 BNE,
7 BLT, 8 BGE, 9 BLTU, 10 BGEU, 11 LB, 12 LH, 13 LW, 14 LD, 15 LBU, 16 LHU,
17 LWU, 18 SB, 19 SH, 20 SW, 21 SD, 22 ADDI, 23 SLTI, 24 SLTIU, 25 XORI,
26 ORI, 27 ANDI, 28 SLLI, 29 SRLI, 30 SRAI, 31 ADD, 32 SUB, 33 SLL, 34 SLT,
35 SLTU, 36 XOR, 37 SRL, 38 SRA, 39 OR, 40 AND, 41 ADDIW, 42 SLLIW, 43 SRLIW,
44 SRAIW, 45 ADDW, 46 SUBW, 47 SLLW, 48 SRLW, 49 SRAW, 50 FENCE, 51 FENCE_I,
52 ECALL, 53 EBREAK, 54 CSRRW, 55 CSRRS, 56 CSRRC, 57 CSRRWI, 58 CSRRSI,
59 CSRRCI, 60 MUL, 61 MULH, 62 MULHSU, 63 MULHU, 64 DIV, 65 DIVU, 66 REM,
67 REMU, 68 MULW, 69 DIVW, 70 DIVUW, 71 REMW, 72 REMUW, 73 LR_W, 74 SC_W,
75 AMOSWAP_W, 76 AMOADD_W, 77 AMOXOR_W, 78 AMOAND_W, 79 AMOOR_W, 80 AMOMIN_W,
81 AMOMAX_W, 82 AMOMINU_W, 83 AMOMAXU_W, 84 LR_D, 85 SC_D, 86 AMOSWAP_D,
87 AMOADD_D, 88 AMOXOR_D, 89 AMOAND_D, 90 AMOOR_D, 91 AMOMIN_D, 92 AMOMAX_D,
93 AMOMINU_D, 94 AMOMAXU_D, 95 FLW, 96 FSW, 97 FMADD_S, 98 FMSUB_S,
99 FNMSUB_S, 100 FNMADD_S, 101 FADD_S, 102 FSUB_S, 103 FMUL_S, 104 FDIV_S,
105 FSQRT_S, 106 FSGNJ_S, 107 FSGNJN_S, 108 FSGNJX_S, 109 FMIN_S, 110 FMAX_S,
111 FCVT_W_S, 112 FCVT_WU_S, 113 FMV_X_W, 114 FEQ_S, 115 FLT_S, 116 FLE_S,
117 FCLASS_S, 118 FCVT_S_W, 119 FCVT_S_WU, 120 FMV_W_X, 121 FCVT_L_S,
122 FCVT_LU_S, 123 FCVT_S_L, 124 FCVT_S_LU, 125 FLD, 126 FSD, 127 FMADD_D,
128 FMSUB_D, 129 FNMSUB_D, 130 FNMADD_D, 131 FADD_D, 132 FSUB_D, 133 FMUL_D,
134 FDIV_D, 135 FSQRT_D, 136 FSGNJ_D, 137 FSGNJN_D, 138 FSGNJX_D, 139 FMIN_D,
140 FMAX_D, 141 FCVT_S_D, 142 FCVT_D_S, 143 FEQ_D, 144 FLT_D, 145 FLE_D,
146 FCLASS_D, 147 FCVT_W_D, 148 FCVT_WU_D, 149 FCVT_D_W, 150 FCVT_D_WU,
151 FCVT_L_D, 152 FCVT_LU_D, 153 FCVT_D_L, 154 FCVT_D_LU, 155 FMV_X_D,
156 FMV_D_X, 157 SRET, 158 MRET, 159 WFI, 160 SFENCE_VMA, 161 NOP, 162 LI,
163 LA, 164 CALL_FAR, 165 JUMP_FAR, 166 ZEXT_W.

Legality follows the RISC-V unprivileged and privileged specifications for
RV64GC with Zicsr and Zifencei. Reserved compressed encodings, the all-zero
halfword, a set ``shamt[5]`` in a word shift, and the reserved rounding modes
5 and 6 are illegal (so ``fcvt.d.s`` with any other rounding mode is legal).
``fence`` and ``fence.i`` ignore their reserved fields and ``fm`` values, and
``fence.i`` carries ``imm`` 0. ``ecall``, ``ebreak``, ``sret``, ``mret`` and
``wfi`` must match their exact encodings, and ``sfence.vma`` needs ``rd`` 0.
CSR numbers, privilege and the FP enable are checked by the core, not here.
Hints are legal and decode as their base instruction.

Delivery, release and resync
----------------------------

Each block carries its FTQ sequence number (``seq``). The first block taken
from the predictor after reset has ``seq`` 0 and every later block taken
(and not dropped) has the next number, modulo 64, whatever the FTQ depth.
Redirects and resyncs do not restart the count. A block's FTQ entry is kept after its micro-ops are read, and it
is released when a micro-op of a younger block is taken by rename. The
block that supplied a straddler's first halfword is therefore kept until the
straddler is taken.

A resync is the front end's own redirect. It flushes the FTQ, both paths and
the micro-op queue, and raises ``resync_valid_o`` for one cycle with
``resync_pc_o`` = the PC of the oldest instruction not yet taken by rename:

- the PC after the last micro-op taken, when that PC still lies in the same
  block (for a dangling halfword this is the straddler's PC);
- otherwise the start PC of the next block, which is the predicted target of
  a taken block or the next window of a block that is not taken;
- with nothing taken since the last redirect or resync, the start PC of the
  oldest block, or, with no block retained, the PC of that redirect or
  resync (0 when there has been neither since reset).

Resyncs come from a snoop that hits a block the FTQ retains, from fence.i,
from a breakpoint register write and from the watchdog. The predictor treats
``resync_valid_o`` like a redirect, and the fetch context is kept. Rename
sees no gap and no duplicate: the stream after a resync continues exactly
where the taken stream stopped.

Redirect
~~~~~~~~

A redirect flushes the FTQ, both paths, the fetch buffer, the packer and the
micro-op queue. An outstanding fill still completes into the array, but its
data is not delivered. A pending resync request is cancelled by a redirect
in the same cycle, except for fence.i and breakpoint writes, which still
complete and respond.

Snoops and inclusion
--------------------

A snoop takes a tag read slot of the instruction cache. It invalidates the
snooped line if present, and also every valid way of that set whose tag fails
parity, and sends their eviction notices to the micro-op cache, which drops
every entry that points at them. An outstanding miss to the same line is
poisoned: its data is neither installed nor used, and the request is sent
again after its two beats arrive. The snooped line is compared with the PA
line of every block the FTQ retains, and a match resyncs. A retained block
whose translation has not yet returned counts as a match, because its PA
line is not known. The ack is sent only when all of this is done. After the
ack, no micro-op built from the old bytes is delivered.

A valid micro-op cache entry implies that its instruction cache line, and the
line of a straddler's first halfword, are present. Replacement, parity
errors, snoops and fence.i all send eviction notices in the same cycle as
the valid bit clears, before any fill data is written and before any new tag
becomes valid. The micro-op cache takes an eviction notice in every cycle,
with no ready. A fence.i clears both caches at once instead of sending
notices.

The order inside a snoop is fixed. The tag read and compare come first, then
in one cycle the invalidation, the eviction notices and the poison. The FTQ
compare runs on the state after the invalidation, so a block issued after it
finds the line gone. The ack is raised no earlier than the cycle after the
FTQ answer, and after the resync of a hit has flushed.

A fill with an error installs nothing. Its victim stays invalid, and the
waiting block takes an access fault and is never built. On reset the front
end drops an ack it has not yet sent.

Collisions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - snoop and a fetch of the same line
     - the fetch may read the old or the new state; if it read the old bytes,
       its block is retained and the snoop's compare resyncs it
   * - snoop and the outstanding miss to the same line
     - the miss is poisoned, its beats are dropped, the request is re-sent
   * - snoop and a fill in progress to another line
     - independent; the fill completes
   * - snoop and retained blocks
     - any match resyncs before the ack
   * - snoop and a fetch competing for the tag read
     - the order is free within a bound; the snoop's tag read waits at most
       3 cycles, and its ack is raised at most 8 cycles after the snoop is
       taken
   * - fence.i and anything in flight
     - everything fetched before the fence.i is flushed by its resync; an
       outstanding miss is poisoned; nothing is installed from it
   * - fence.i and an open snoop
     - both complete; their order is free
   * - redirect and an outstanding fill
     - the fill installs into the array and is not forwarded
   * - redirect and an open snoop or fence.i
     - both still complete and ack
   * - two blocks on one page in one cycle
     - the second reuses the first's translation; one ITLB lookup
   * - two breakpoints on one address
     - one breakpoint micro-op
   * - register write and delivery
     - a breakpoint write resyncs, other writes take effect from the next
       block looked up; the order against micro-ops already in flight is free
   * - sfence.vma and a build for the same ASID
     - the build aborts; builds stay off until the next redirect
   * - a replacing build and a read of the entry it replaces
     - the read pins the old ways, which the build does not take until the
       read is done; the read delivers the old entry's micro-ops
   * - a replacing build and an invalidation of the entry it replaces
     - the old entry leaves; the build proceeds unless the invalidation hits
       its own pointers or ASID
   * - a build write and a buffered copy of its row
     - the copy is removed in the cycle of the write; a read of that row
       never follows a write with the old line, because a build never
       writes a row that a queued read pins
   * - fence.i and buffered lines
     - every buffered line is removed with the flash clear
   * - the check at the aligner and a build in its write slot
     - the order is free; a block checked before the new tags are valid
       may be captured, and the check before allocation then drops it when
       the new entry serves it or ends later

Registers
---------

Registers are 64 bits wide at 8-byte aligned byte addresses. A misaligned or
unmapped address, or a write to a read-only register, gives an error response
and has no effect. Reserved fields read as 0 and ignore writes. The C header
``include/tk_frontend_regs.h`` gives the same map.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields (reset value)
   * - 0x000
     - CTRL
     - RW
     - [0] UOC_EN (1), [1] GATE_EN (1), [2] FILTER_EN (1), [3] FORCE_LEGACY (0)
   * - 0x008
     - POWER
     - RW
     - [7:0] SLEEP_AFTER (16), [9:8] WAKE_CYCLES (1)
   * - 0x010
     - FILTER
     - RW
     - [15:0] INTERVAL, legacy blocks between filter clears (4096, 0 never
       clears)
   * - 0x018
     - WDOG
     - RW
     - [15:0] LIMIT, cycles (1024); [31:16] FORCE, blocks (64)
   * - 0x020 to 0x038
     - BKPT0 to BKPT3
     - RW
     - [38:1] address, [63] ENABLE (0)
   * - 0x040
     - STATUS
     - RO
     - [0] stream mode, [1] gated, [2] forced legacy
   * - 0x048
     - ERRINFO
     - RO
     - [0] valid, [1] data array (tag array when 0), [3:2] way, [43:6] PA
       line of the last parity error
   * - 0x080
     - CNT_UOPS_UOC
     - RO
     - micro-ops taken by rename from the micro-op cache
   * - 0x088
     - CNT_UOPS_LEGACY
     - RO
     - micro-ops taken by rename from the legacy path
   * - 0x090
     - CNT_INSTS
     - RO
     - sum of the counts of micro-ops taken
   * - 0x098
     - CNT_IC_DATA_READS
     - RO
     - instruction cache data bank reads for fetches
   * - 0x0A0
     - CNT_UOC_LOOKUPS
     - RO
     - micro-op cache lookups
   * - 0x0A8
     - CNT_UOC_HITS
     - RO
     - micro-op cache hits
   * - 0x0B0
     - CNT_UOC_BUILDS
     - RO
     - entries built
   * - 0x0B8
     - CNT_UOC_ABORTS
     - RO
     - builds aborted
   * - 0x0C0
     - CNT_PARITY_ERRORS
     - RO
     - tag or data parity errors found
   * - 0x0C8
     - CNT_SNOOP_HITS
     - RO
     - snoops that found their line in the instruction cache, or a way of
       its set whose tag failed parity
   * - 0x0D0
     - CNT_RESYNCS
     - RO
     - resyncs
   * - 0x0D8
     - CNT_WDOG_TRIPS
     - RO
     - watchdog trips
   * - 0x0E0
     - CNT_GATED_CYCLES
     - RO
     - cycles with the legacy path gated
   * - 0x0E8
     - CNT_CYCLES
     - RO
     - cycles since reset
   * - 0x0F0
     - CNT_UOC_LINES
     - RO
     - micro-op cache lines read for served blocks
   * - 0x0F8
     - CNT_UOC_BANK_READS
     - RO
     - micro-op cache data bank reads for served blocks
   * - 0x100
     - CNT_UOC_NO_CUT
     - RO
     - legacy blocks not built because a longer entry has no cut at their end

Counters are 64 bits and wrap.

Parity and fill errors
----------------------

The instruction cache keeps one parity bit per tag and one per data byte. A
fetch checks the tags of every valid way of its set and the data of the way
it reads. Every way that fails is invalidated with an eviction notice. The
fetch then uses another way that holds its line with good parity, or misses
and fetches the line again from L2. ERRINFO names the line that the failing
lookup was for.
The fill data is forwarded to the waiting block, so the block makes progress
even if the array keeps failing. ERRINFO and CNT_PARITY_ERRORS record the
error. No micro-op is ever built from bytes that failed parity.

A fill beat with an error gives the waiting block an access-fault micro-op
and installs nothing. Nothing after that block is delivered until a redirect
or resync.

Micro-op cache and path controller
----------------------------------

The micro-op cache holds micro-ops built from blocks that the legacy path
delivered, and the path controller sends each block to exactly one of the two
paths. Which blocks hit depends on timing (a build finishes some cycles after
its block is delivered), so a testbench checks the stream and the rules
below, not the path of each block.

- An entry holds the micro-ops built from one block and is keyed by window,
  ASID, translation enable, start halfword and carry-in. The translation
  enable is part of the key, so M-mode code at the same VA as a user loop
  never hits the user's entries, and a block reuses the previous block's
  translation only in the same context. Two valid entries never share a key.
- The entry's end halfword is stored with it but is not part of the key. Its
  *cuts* are the halfwords at which one of its micro-ops ends (the last
  halfword of the micro-op's last instruction), and its end. The first
  instruction of a fused pair and an eliminated nop end no micro-op, so their
  last halfwords are not cuts. An entry *carries out* when its block was not
  taken and left a dangling halfword, and then its end is 15 and its last
  micro-op ends at 14 (or it has none).
- An entry *serves* a block when the key matches, all of the entry's lines
  are valid, the block's end is one of the entry's cuts, and not all three
  of: the block is taken, it ends at the entry's end, and the entry carries
  out. This one rule decides every lookup, the check that keeps a block out
  of the build buffer, and the check before a build allocates.
- A block that is served takes the entry's micro-ops up to its own end and
  no others. Only a block that ends at the entry's end takes its dangling
  halfword, so a taken block that ends at an earlier cut hands over no
  carry. A block that ends on the first instruction of a fused pair or on an
  eliminated nop is not served, because in the block that instruction ends
  the stream.
- An entry holds 1 to 3 lines of up to six micro-ops, and a block with no
  micro-op is cached as a one-line entry with none. A served block reads
  only the lines that hold its micro-ops (a block with no micro-op reads its
  entry's one line), and ``CNT_UOC_LINES`` counts them. The bank of
  every line is chosen at allocation from the way it is written to, and the
  first line of an entry prefers the bank given by its set's parity.
- The four lines most recently read from the data banks are kept in a line
  buffer, and of two lines read from the banks in one cycle the one earlier
  in block order counts as read first. A line found there is not read from its bank (``CNT_UOC_BANK_READS``
  counts only bank reads), and a build write to a row removes that row's
  buffered copy in the same cycle. Up to two lines per cycle are read, from
  any mix of the buffer and the two banks, and two reads that meet in one
  bank with neither line buffered are serialized.
- A block is delivered by exactly one path. The stream it produces is the
  same on both paths, including fusion, nop elimination and the partial
  marker.
- A fused pair is never delivered fused from the micro-op cache when its
  first instruction is predicted taken or its second carries an armed
  breakpoint, because such blocks are legacy-only or end before the pair.
- Every legacy block carries its instruction cache pointer (and its
  straddler's previous-line pointer, compared from the cycle the aligner
  captures the carry) and its ASID from I2 to the build buffer. Every
  eviction notice marks matching blocks not to be built, from the block at
  I2 in the same cycle (by the way it has just read) through P, X, D1, D2
  and the build buffer. A block that missed uses the fill's victim way as its
  pointer.
- Every legacy block that the aligner takes is checked against the tags
  with its carry-in and end, by the rule above. A block that an entry serves
  is never built, and neither is a block with the key of an entry that ends
  later when the block's end is not one of its cuts (``CNT_UOC_NO_CUT``). A
  taken block whose end is not the end of an instruction (it ends on the
  first halfword of a 32-bit instruction) is never built, because that
  prediction is wrong.
- A block with the key of an entry that ends earlier replaces that entry.
  The old entry's ways count as free for the build, except that a read in
  flight still pins them, and the old tags leave in the cycle the new tags
  are written. A lookup with that key misses from then until the new entry
  becomes valid.
- The build's key is compared with the set's tags and its ways are planned
  over the two cycles before its write slot. A set that an invalidation or a
  lookup changes meanwhile holds the slot request until a new plan is made.
  In its write slot the build drops a block that an entry now serves or
  whose key matches an entry that ends later, or allocates and writes the
  data row. The tag becomes valid in a later cycle, and an invalidation that
  hits the build's pointers or ASID in that cycle cancels the tag write. The
  victim is never a way that a lookup in flight still reads.
- A redirect or resync aborts a build only when its block is incomplete. A
  complete build survives and stays subject to every invalidation.
- An sfence.vma marks blocks from I2 to the commit by ASID. Until the next
  redirect no build starts, and a build in progress aborts.
- A block is never delivered from the micro-op cache when ``UOC_EN`` is
  clear, when ``FORCE_LEGACY`` is set or the watchdog forces legacy mode,
  when the block is legacy-only, or when its translation faults. With
  ``UOC_EN`` clear nothing is built.
- In stream mode every block is looked up, and a miss sends that block and
  the blocks after it to the legacy path. In legacy mode a block is looked up
  only when it is not sequential (a taken target, or the first block after a
  redirect or resync), and a hit switches back to stream mode. Stream mode
  also ends in the cycle after ``UOC_EN`` is cleared or legacy mode is
  forced, whether or not another block comes.
- A legacy block is a build candidate only when its reuse filter bit was
  already set when it was sent to the legacy path and the check at the
  aligner found no entry that serves it, so a block is built on its second
  legacy fetch at the earliest. The filter has 512 one-bit entries indexed by
  a hash of ASID, window and start halfword, and every block sent to the
  legacy path sets its bit. The filter is cleared in the cycle in which the
  blocks sent to the legacy path since the last clear reach ``INTERVAL``.
  The blocks of that cycle are judged on the old bits and set theirs after
  the clear. ``INTERVAL`` 0 never clears it. With ``FILTER_EN`` clear every
  legacy block that no entry serves is a build candidate.
- A block with an exception micro-op, a breakpoint, or more micro-ops than
  fit in three lines is never built.

Counters
~~~~~~~~

``CNT_UOC_LOOKUPS`` counts blocks whose tags were matched to choose their
path, and ``CNT_UOC_HITS`` those that hit and went to the micro-op cache.
``CNT_UOC_BUILDS`` counts entries that became valid, replacements included.
``CNT_UOC_ABORTS`` counts builds that captured a block and did not make an
entry, a block dropped in the write slot because an entry now serves it
included. ``CNT_UOC_NO_CUT`` counts legacy blocks kept out of the build
buffer because an entry with their key ends later and has no cut at their
end. ``CNT_UOC_LINES`` counts lines read for served blocks, from the banks
or the line buffer, and ``CNT_UOC_BANK_READS`` only those read from a bank. ``CNT_IC_DATA_READS`` counts instruction cache data
bank reads made for fetches. A pair of blocks in one window is one read, and
a pair in two banks is two. ``STATUS`` [0] is set while the path controller
is in stream mode.

Gating and wake
~~~~~~~~~~~~~~~

The path controller counts cycles in which it sends a block to the micro-op
cache in stream mode. The count saturates at 255, and a block sent to the
legacy path or a flush restarts it. A flush does not wake a gated path. With
``GATE_EN`` set, once the count has reached ``SLEEP_AFTER``, with no miss
open (a poisoned one included), no fill write and nothing in the legacy path,
the instruction cache data RAMs, the aligner and the decoder are gated.
``SLEEP_AFTER`` 0 gates whenever the legacy path is empty. The tags stay on
for snoops and fills, and every fill write enables the data RAMs in its own
cycle. A block sent to the legacy path wakes them: the enables rise in the
next cycle, and the instruction cache read of that block starts no later than
``1 + WAKE_CYCLES`` cycles after the cycle in which it was sent, and so at
most 4 cycles after it. ``STATUS`` [1] and ``CNT_GATED_CYCLES`` show the
gated cycles. Gating changes no micro-op.

The micro-op cache data banks have a clock gate of their own. With
``GATE_EN`` set they are clocked in stream mode, in the cycle after U1 sends
a block to the micro-op cache, while a read of theirs is queued and in every
cycle in which a build writes a line. In legacy mode they are otherwise
gated, so with ``UOC_EN`` clear they stay gated once the reads of the last
hits are done. A block that
switches the path back to the micro-op cache has its first line read in the
cycle after U1 sends it, when the banks are already clocked, so the switch
costs no cycle. With ``GATE_EN`` clear the banks are always clocked.
``STATUS`` [1] and ``CNT_GATED_CYCLES`` count only the legacy path's gating.

Watchdog
~~~~~~~~

The watchdog counts cycles in which ``uop_ready_i`` is high, the FTQ retains
a block younger than the block of the last micro-op taken (any block, when
nothing has been taken since the last redirect or resync) and rename takes
nothing. A cycle in which rename takes a micro-op clears the count, and so
does a trip. A redirect or another resync does not clear it, a write to WDOG
does not restart it, and while ``LIMIT`` is 0 it stays at 0. In the cycle
after the count reaches ``LIMIT`` the watchdog counts a trip in
``CNT_WDOG_TRIPS`` and requests a resync, and the next ``FORCE`` blocks after
that resync go to the legacy path (``STATUS`` [2] meanwhile). It then returns
to normal. The watchdog trips in legacy mode too, so a hang of the legacy
path is reported and not masked. ``LIMIT`` 0 turns the watchdog off, and
``FORCE`` 0 resyncs without forcing legacy mode. A redirect in the trip cycle
or in the cycle after it cancels the resync (see `Redirect`_) but not the
forcing, and the ``FORCE`` blocks are then counted from the redirect. The
trip is counted either way.

Verification hooks
------------------

The simulation models of the RAM macros call the C function
``int tk_ram_upset(const char *name, int row, int width)`` before each read.
A return value of 0 or more flips that bit of the row permanently, which is
how a testbench injects parity errors. The function is provided by the
testbench. ``name`` is the hierarchical name of the macro model. The
instruction cache names its arrays ``g_way[N].g_bank[B].u_tag`` and
``g_way[N].g_bank[B].u_data``, so a name gives the way, the bank and the
array. Tag bank B holds the sets whose bit 0 is B, and set S sits in row
S / 2 of bank S mod 2. Data bank B holds the 32-byte halves of the lines
whose PA bit 5 is B, and set S sits in row S of each data bank. A tag row
holds the tag in bits 29 to 0 and its parity bit in bit 30. The bits above
are written as zeros and never checked, so a flip there is never seen. The
macros that make up one data row share its row number, and one flipped bit
in a byte and its parity bit is always caught. The micro-op cache data banks
carry no parity, so upsets are injected only into the instruction cache's
arrays.

The top level also has outputs named ``mon_*_o`` that exist only in
simulation (they are left out when ``SYNTHESIS`` is defined). They show the
path controller's sends, the instruction cache's I1 (``mon_fetch_pair_o``
when it takes the next block as the second of a pair) and the gating and
watchdog state to a testbench, and are not part of this specification.
