Tinker-UOC microarchitecture
============================

The front end is a chain of decoupled units joined by valid/ready or credit
interfaces. Blocks enter the FTQ from the predictor, are translated, and are
issued in order to stage U1 of the path controller, which sends each block
to one of two paths. On the legacy path a block is read from the instruction
cache (I1, I2), split into instructions by the aligner (P, X), decoded and
fused (D1, D2) and written to the micro-op queue, which feeds rename six
micro-ops per cycle. The micro-op cache path is described in its own
section below. Every RAM access takes two stages, an address stage and
a data stage that registers the macro's output.

.. code-block:: text

   predictor ──► FTQ ─► U1 ─► I1 I2 ──► fetch buffer ─► P X ──► D1 D2 ──► queue ──► rename
                  │           icache      (aligner)    (aligner)  (decoder)   │
                  ├─ ITLB    │                                          │
                  │          ├─ L2 miss / fill / snoop                  │
                  ◄──────────┴── snoop check ◄── delivery report ◄──────┘

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``tk_ftq``
     - 32 blocks, translation, breakpoint masks, in-order issue from two
       presentation registers, retention, release, resync PC, snoop compare
       (lookups in ``tk_ftq_xlate``, presentation in ``tk_ftq_present``,
       resync in ``tk_ftq_resync``)
   * - ``tk_icache``
     - two blocks per cycle, tags and data in banks behind ``tk_ram_1p``,
       valid bits, pseudo-LRU and way predictor in flops, redo queue, parity,
       miss and fill, snoop, fence.i (I1 in ``tk_icache_issue``, I2 and the
       redo queue in ``tk_icache_outcome``)
   * - ``tk_aligner``
     - fetch buffer on credit, two windows per cycle, boundary prefix,
       straddler carry, fusion pairing, instruction queue, groups of up to
       five slots across blocks
   * - ``tk_decoder``
     - expansion, RV64GC decode, pair merge, nop elimination, up to four
       micro-ops and five block done reports per cycle
   * - ``tk_path_ctrl``
     - U1 path choice, carry handoff, legacy issue queue, write order,
       build write slot
   * - ``tk_uop_cache``
     - tags in flops with their serve compares and allocation plan, data
       banks, packer, in-flight table, build buffer, reuse filter,
       invalidation
   * - ``tk_uop_queue``
     - 48 entries, six in and six out per cycle, delivery report
   * - ``tk_regs``
     - configuration, breakpoints, status, counters
   * - ``tk_ram_1p``, ``tk_clock_gate``
     - RAM and clock gate wrappers

Internal interfaces
-------------------

Flush
~~~~~

``flush`` is ``redirect_valid_i`` or the FTQ's resync pulse. Every unit drops
its in-flight state at the edge that ends a flush cycle. The instruction
cache restores all fetch-buffer credits at that edge, and the aligner
empties its buffer at the same edge. An outstanding L2 miss survives.

FTQ to U1
~~~~~~~~~

The FTQ shows its two oldest unissued blocks as ``present_valid`` and
``present`` (slot 0 oldest), each a ``fetch_t`` from a register: sequence
number, VA and PA window, start and end halfword, taken, sequential, the
17-bit breakpoint mask (bit 0 for halfword -1, bit i+1 for halfword i), the
translation fault, legacy-only, ASID and translation enable. U1 takes slot 0
or both slots with ``present_take`` in the same cycle, and the FTQ refills the
slots from its ring for the next cycle. ``next_seq`` is the sequence number
the next enqueued block will get, which after a flush is the number of the
next block U1 sees.

U1 to instruction cache
~~~~~~~~~~~~~~~~~~~~~~~

U1 writes every block it sends to the legacy path into the legacy issue
queue, and the two oldest entries drive ``fetch_valid[1:0]`` and
``fetch[1:0]`` from registers (slot 0 oldest). The cache answers with
``fetch_take[1:0]``, contiguous from slot 0, in the same cycle. Slot 1 is
offered only as the second block of a pair: slot 0 has ``pair_next`` set, the
two sequence numbers are consecutive, and neither block carries a fault. The
FTQ computes ``pair_next`` when it fills its presentation registers, from the
physical windows of a block and the next block in FTQ order. It is set when
the two lie in one 64-byte line, or when their lines have opposite set parity
(PA bit 6) and their windows sit in opposite data banks (PA bit 5). A block
that waits in the FTQ's slot 0 is compared again when its next block is
loaded behind it, so its flag can rise while it waits and is exact whenever
both FTQ slots are valid. Every other field of a waiting slot 0 holds. A
block that U1 takes from slot 1 keeps the flag it was loaded with, which is
clear when its next block had not been translated by then, so that pair is
lost (seen after redirects). Because only U1's legacy blocks enter the
queue, a taken target whose probe hits is never fetched inside a pair. The
FTQ leaves the handoff fields of ``fetch_t`` at 0 and U1 fills them in
(``after_uoc``, ``uoc_carry``, ``uoc_carry_bits``, ``uoc_carry_ptr``).

A pair always starts at the head of the queue. A block that could pair with
the block before it or with the one after it therefore pairs with the one
before it, unless that block entered I1 alone. In a loop of blocks A, B and
C in which A and B pair, B and C pair and C and A collide, one pair forms
each iteration, and it is (A, B) unless A enters I1 alone. A enters alone
when B is not yet queued or the cache holds one credit. When the aligner is
the bottleneck, credits come back one window at a time, so B then enters
alone as well.

Instruction cache to aligner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cache sends up to two ``window_t`` per cycle (the fetch, 32 bytes of
data, the fault, and the set and way it was read from) on
``window_valid[1:0]`` with no ready, contiguous from slot 0 and in block
order. Each window costs one credit. The cache starts with
``FETCH_BUF_DEPTH`` credits and the aligner returns up to two per cycle on
``window_credit[1:0]``, one bit for each window it retires. The micro-op
cache sees the same two windows for its build pointers. The data-read event
counts bank reads (0 to 2 per cycle): a pair in one window is one read.

Aligner to decoder
~~~~~~~~~~~~~~~~~~

Stage P takes up to two windows per cycle and writes their marked
instructions, in order, into an instruction queue of ``INST_QUEUE_DEPTH``
entries. The second window's carry-in is set only when the first block is
not taken and ends on the first halfword of a 32-bit instruction. X takes up
to five entries from the head whatever blocks they belong to and presents
them as a group of ``slot_t``, valid bits contiguous from slot 0, taken whole
on ``slot_ready``. A slot is an instruction, a fetch fault, a partial
instruction or the marker of a block with no instruction. Each slot carries
its PC, raw bits, whether it is compressed or a straddler, its exact
breakpoint match, its fault, ``fuse_next`` (it fuses with the next slot),
``last`` (last slot of its block) and the block's sequence number. A group
holds at most four micro-op units, and the fifth slot is used only for the
second half of a pair that starts in the fourth. A group may hold slots of
any number of blocks with consecutive sequence numbers.

For a block with ``after_uoc`` set the aligner ignores its own carry. It
takes ``uoc_carry_bits`` as the carried halfword when ``uoc_carry`` is set,
and no carry otherwise. The straddler's PC and breakpoint bit follow the
usual rules.

Decoder to queue
~~~~~~~~~~~~~~~~

Up to four ``uop_t`` contiguous from slot 0, plus ``done_valid`` and
``done_seq`` (``DONE_WIDTH`` of each, contiguous from 0, oldest first), the
sequence numbers of the blocks that ended in the group. The group is taken
together when the queue has room for six. The build buffer and the write
order take the same group and reports in the same cycle. The queue reports,
in the cycle rename takes micro-ops, the sequence number of the youngest one
taken and the PC after it. The FTQ releases older blocks and keeps that PC
for a resync.

Snoop check
~~~~~~~~~~~

The instruction cache sends the snooped line to the FTQ for one cycle. The
FTQ answers in the next cycle and, on a hit, resyncs in that same cycle. The
cache acks the snoop after the answer.

Instruction cache
-----------------

The cache is 4 ways of 256 sets of 64-byte lines. Each way's tags sit in two
banks by set parity and its data in two banks by the half-line bit, so two
blocks can be read in one cycle when they do not meet in a bank. Valid bits,
pseudo-LRU trees and the way predictor sit in flops and are read for two
sets per cycle.

.. list-table::
   :header-rows: 1

   * - array
     - banks per way
     - rows
     - row contents
     - macro
   * - tag
     - 2, by set bit 0
     - 128, row set / 2
     - 30-bit tag, parity bit, padding to 64 bits
     - ``fakeram7_128x64``
   * - data
     - 2, by PA bit 5
     - 256, row set
     - 32-byte window, one parity bit per byte
     - ``fakeram7_256x256`` and ``fakeram7_256x32``

The tag banks hold 3,968 bits each, under the wrapper's flop threshold, so
their words are padded to the macro width to keep them in macros. In the
layout the RAMs are named ``g_way[N].g_bank[B].u_tag`` and
``g_way[N].g_bank[B].u_data``.

I1 and pairs
~~~~~~~~~~~~

I1 takes slot 0 of the legacy issue queue, or both slots when slot 1 is
offered, two credits are free and no fill write or snoop takes the cycle. A
pair reads the tag bank of each block's set in all 4 ways and the data bank
of each block's window in the predicted way of its set. Blocks in one line
share the tag read, and blocks in one window share the data row. Otherwise
the two sets differ in parity and the two windows in bank, so each bank is
asked for one row at most. The data-read event counts the data banks read in
the cycle.

A fill write or a snoop's tag read takes the whole I1 slot. The snoop reads
only the tag bank of its own set.

I2 outcomes
~~~~~~~~~~~

Each block of a pair is compared on its own. A block is delivered when its
predicted way holds its line with good tag and data parity and no other
valid way of its set fails tag parity. Otherwise the oldest block that is
not delivered acts:

- When another way holds the line with good parity, or the predicted way
  hit beside a failing way, the block is read again in that way (a replay)
  and the predictor is trained.
- Otherwise it misses. Every failing way and the victim are invalidated
  with one eviction notice for the block's set, and ERRINFO names the line.

The acting block, every younger block at I2 and the blocks at I1 in the same
cycle go to the redo queue, ahead of any queued blocks. So a pair whose
older block fails is read again whole, and a pair whose younger block alone
fails still delivers the older one. Queued blocks are read one per cycle,
the acting block in its replay way, and new blocks wait until the queue is
empty. The queue holds at most the blocks of I1 and I2 (4), because nothing
new enters while it is not empty.

Only one miss is outstanding. A block that misses while the miss unit is
busy waits at the head of the queue until it is free, so a pair that misses
in two lines starts the older miss first. When the older block of a pair
misses and the younger lies in the same line, both ride on the fill and
both windows leave with the last beat. After a fill error only the older
block gets its fault window, and the queue is emptied.

Windows leave one cycle after I2, or with the last beat, oldest in slot 0.
Slot 1's previous-line pointer is taken from slot 0 of the same cycle.

Hits and replays are known only at the end of I2, so the pseudo-LRU touches
and the predictor training, together with a fill install of the same cycle,
are registered and written one cycle later, in their original order. The
lookups and predictions of that cycle apply the registered updates to what
they read, so replacement and way prediction are the same as with a direct
write.

Aligner
-------

The aligner turns windows into decode groups in three stages. Stage P marks
the instructions of up to two windows and loads them into a stage register,
stage W writes the registered windows into the instruction queue, and stage
X forms the next group from the head of that queue. The fetch buffer in
front of P holds every window the cache holds a credit for
(``FETCH_BUF_DEPTH``), so the cache never waits on a ready.

.. code-block:: text

   window[0..1] ─► fetch buffer ─► P: boundaries, carry select, ranks ─► stage register ─► W: room, write ─► instruction queue ─► X: group ─► slots
                   (ring, bypass)     (window 0, window 1 x 2 carries)   (2 marked windows)                   (16 slot_t flops)

Fetch buffer
~~~~~~~~~~~~

The buffer is a ring that takes up to two windows and gives up to two per
cycle. When it holds fewer than two, arriving windows go straight to P in the
same cycle. The head selects sit in front of the whole window, so they come
from flops of their own rather than from the read pointer and the count:
one-hot picks of the two oldest stored entries, and the empty and one-entry
flags for the bypass. Each head is then an AND-OR over the stored entries
and the arriving windows. The pops are known only at the end of P, so the
next picks and flags are found beforehand for every pop count (0, 1 or 2)
from the pointer, the count and the pushes, and the pops select one set.
Every arriving window is written into the ring and counted, and a window
that P takes through the bypass in its arrival cycle leaves again by the
pops. The write enables therefore depend on the pushes and the write
pointer only, never on the pops, which come late in the cycle.

A window's credit returns in the cycle after P retires it into the stage
register, one bit per window. Two credits can come back in one cycle even
when the cache sends one window per cycle, because two buffered windows can
retire together. The stage register is storage beyond the credits, so a
window that waits there for room in the queue holds no credit.

Stage P
~~~~~~~

P looks at the two oldest windows. Each block's instruction starts are found
from its start halfword by a four-level prefix over the halfwords (every
halfword maps "the halfword before me starts an instruction" to "I start
one"), and a second prefix counts the marked positions to give each
instruction its rank in the block. Every halfword is also expanded and
checked against its successor as if it started an instruction, so the
fusion check runs beside the prefix and only its final AND waits for it.

The second window's boundaries are computed for both carry-in values, and
the first window's result selects one:

- A second window that follows the first carries a halfword only when the
  first block is not taken and ends on the first halfword of a 32-bit
  instruction. The straddler between the two windows of a pair is therefore
  found in the pair's own cycle.
- A second window with ``after_uoc`` takes the handed-over halfword, as the
  first window does.
- A taken block never dangles, so its target never sees a carry, even when
  the target lies in the same window (a tight loop whose window ends on a
  dangling first half after the loop).

P loads a window into the stage register when a slot of the register is
free at the end of the cycle, that is when it is empty or W writes the
window in it. The second window is loaded only beside the first. The carry
into the next window follows the last window loaded, because every loaded
window is written to the queue in order, and a flush empties the register
together with the carry. After a window with a fault is loaded, P drops every
window without a load until the flush, and still returns their credits.

Stage W
~~~~~~~

The stage register holds two marked windows: the halfwords with the carried
one at position 0, the window's VA, fault and sequence number, and the
boundary results (slot mask, ranks, fusion and breakpoint bits, last rank,
tail kind). W forms the slots from these registers and writes a window
whole or not at all. The free space it compares against includes the
entries X takes in the same cycle. W compares its counts with the free space
plus every take from 0 to 5 while X forms the group, and X's one-hot take
picks the result. The second window is written only beside the first and
only when both fit. A window that does not fit stays in the register, and
when the first window is written alone the second moves down to slot 0. A
window gives 1 to 16 entries, so a full window always fits the empty queue.

The queue is written a cycle later than when P wrote it directly, so a
window that arrives at an empty aligner reaches X one cycle later, and a
flush costs one more cycle before the first group. Throughput is unchanged:
P refills a slot in the cycle W empties it, so W can write two windows every
cycle, and the stage register adds two windows of buffering. On this tree
``make synth`` puts the aligner's worst endpoint at +232.5 ps (a stage
register entry), and the ``ipc-`` runs of ``make test-top`` measure the
same legacy IPC as before on every kernel, or up to 0.02 more.

Instruction queue
~~~~~~~~~~~~~~~~~

The queue holds ``INST_QUEUE_DEPTH`` ``slot_t`` entries in flops, with binary
head and tail pointers and a count. The fetch buffer and the queue keep their
pointers and count in the same ring block (``tk_aligner_ring``), which adds
and removes any number of entries up to a set step each cycle. Entry e takes
the marked position whose rank is the entry's offset from the tail. Offsets at
or past the first window's count take the second window's position whose rank
is the offset less that count. The write is a compare per entry and position
followed by an AND-OR, so there is no serial chain across the halfwords. Each
entry's write enable compares its offset with the first window's count and
with both counts, and the window writes only gate the two results.

.. list-table::
   :header-rows: 1

   * - entry kind
     - written for
   * - instruction
     - a whole instruction of the block, or the straddler at position 0
   * - fault
     - a block with a translation fault or fill error, as its only entry
   * - partial
     - the instruction a taken block ends inside
   * - empty
     - a block that owns no instruction, as its only entry

Every entry carries the block's sequence number and ``last`` on the block's
final entry.

Stage X
~~~~~~~

X reads five entries from the head and forms a group, which the slot register
holds until the decoder takes it:

- The first four entries are decode slots, whatever blocks they belong to.
- The group stops before a block whose sequence number does not follow the
  block before it. The block in between went to the micro-op cache, and the
  write order must take it between the two.
- The fifth entry is used only for the second half of a pair that starts in
  the fourth.

A group ends at most four blocks, because the fourth slot of a five-slot
group starts a pair and never ends a block. With the decoder always ready,
the unit testbench measures 4.0 instructions per cycle on straight-line
32-bit code and on loops of 6 and 1 and of 2, 3 and 3 instruction blocks sent
as pairs.

P's path is the head select, the boundary prefix, the rank count and the
second window's carry select into the stage register. W's path is the room
compare, the take select and the rank compare per entry into the queue
entries. The pops of the fetch buffer follow W's writes, so X's group, the
take select and the register's free slots reach the fetch buffer's picks.
X's path is the head select, one sequence compare per slot and the group
size.

Decoder
-------

D1 expands and decodes the five slots, and D2 merges pairs, eliminates nops
and packs up to four micro-ops. The running count of eliminated nops walks
the group in slot order, clears at every block end and carries into the next
group.

The decoder reports every block that ends in the group on ``done_valid`` and
``done_seq``, contiguous from report 0 and oldest first. Report k is the k-th
slot with ``last`` set, so an empty block or a fault ends its block like any
other slot. Four reports are the most a group can use, and ``DONE_WIDTH``
gives five.

Micro-op cache path
-------------------

The FTQ presents its two oldest unissued blocks from registers. Stage U1 in
the path controller matches both against the micro-op cache tags in one
cycle, chooses each block's path and writes the block either into the
micro-op cache's read queue or into the legacy issue queue. Both queues are
registers, so the instruction cache and the data banks start from flops.

.. code-block:: text

   FTQ slots ─► U1 (tags) ─┬─► read queue ─► U2 bank read ─► U3 data ─► U4 packer ─┐
                           │                                                       ├─► write order ─► queue
                           └─► legacy queue ─► I1 I2 ─► P X ─► D1 D2 ──────────────┤
                                                  │                                │
                              in-flight table ◄───┘      build buffer ◄────────────┘

Path choice
~~~~~~~~~~~

U1 takes block 0, or blocks 0 and 1, from the FTQ slots when their queues
have room. The controller is in stream or legacy mode, and each block is
decided in order with the mode left by the block before it.

- A block is *eligible* when ``UOC_EN`` is set, legacy mode is not forced,
  and the block is neither legacy-only nor faulted.
- In stream mode an eligible block that hits goes to the micro-op cache.
  Any other block goes to the legacy path and sets legacy mode.
- In legacy mode an eligible block that is not sequential (a taken target or
  the first block after a flush) is probed. A hit sends it to the micro-op
  cache and sets stream mode. Every other block goes to the legacy path.
- When block 0 goes to the legacy path, block 1 goes with it unless it is
  eligible and not sequential. Such a block owes a probe, so it waits and is
  probed as block 0 in the next cycle. A taken target is therefore never
  fetched inside a pair without having been looked up.
- Clearing ``UOC_EN`` or forcing legacy mode ends stream mode in the next
  cycle, whether or not a block follows. Stream mode then comes back only
  through a probe that hits.

Up to two blocks per cycle enter the legacy issue queue, which has four
entries. Its room is judged from the registered queue, so no I1 take reaches
the FTQ slots in the same cycle, and four entries let a pair enter while a
pair leaves. While the watchdog forces legacy mode, U1 sends one block per
cycle, because the watchdog counts ``FORCE`` by cycles with a legacy send.

Block 0's carry-in is the carry-out of the last block sent to the micro-op
cache when block 0 is sequential and stream mode holds, and 0 otherwise.
Block 1 is matched with carry-in ``!taken0 && carry_out0`` from block 0's hit.
A not-taken block ends at halfword 15, which is the end of every entry with
a carry-out, so block 0's carry-out needs no compare of its end, and a taken
block 0 gives none. Block 1's key, cut and line compares do not depend on the
carry-in, so only the final pick waits for block 0.

A hit gives the number of lines the block needs, and the read request
carries it with the block's end halfword. The banks read only those lines,
and the packer drops the micro-ops of the last line that end past the
block's end.
A sequential block sent to the legacy path right behind a block sent to the
micro-op cache gets ``after_uoc``, and with it that block's dangling halfword
and icache pointer when it has one (``uoc_carry``). The handoff follows the
path of the last block U1 took (``stream_q``), not the mode, so the halfword
is still handed over when stream mode ended without a legacy block. The
aligner takes that halfword as its carry. The dangling halfword is held in
the tag flops beside the carry-out flag, not in the data line, so that U1
hands it over in the same cycle without waiting for a data read.

U1's carry register holds the halfword, its icache pointer, the ASID of the
block that left it and a not-to-build bit. The entry that left the halfword
can be invalidated, and its icache way refilled with another line, before
the next block reaches U1. That block would then be built with a pointer to
the wrong line, and a later snoop of the halfword's line would miss its
entry. So the bit is set by every eviction notice that names the pointer's
set and way, by fence.i and by every sfence.vma of the carry's ASID or of
all ASIDs, and it is cleared only when a new hit loads the register. A block
that takes the halfword from the register passes the bit to its in-flight
row as the not-to-build mark (``legacy_stale``). Invalidations in the cycle
the block is sent reach its row through the build's own compare. A block 1
that takes block 0's halfword in the cycle of the hit needs no bit.

A build's write slot is granted in a cycle in which U1 takes no block. U1
grants at once when it has nothing to take, and otherwise after the request
has waited ``BUILD_WAIT_MAX`` cycles.

The instruction cache pulses ``fencei_flash`` in the cycle its valid bits are
flash-cleared, and the micro-op cache clears its own in the same cycle. The
build sees a breakpoint register write one cycle after the register changes,
at the rising edge of the register block's resync request.

Write order
~~~~~~~~~~~

U1 records the path of every block by sequence number. The controller keeps
the sequence number of the oldest unwritten block and accepts a group only
from the path that owns it. A group is a set of micro-ops with the number of
blocks that end in it. The decoder's group ends up to ``DONE_WIDTH`` (five)
blocks and the packer's up to six. The controller advances the oldest
unwritten block by the number of reports. The aligner never puts blocks whose sequence numbers
are not consecutive into one group, and neither does the packer, so a group
never spans a block of the other path. A group with no micro-op (an empty
block) is accepted without a write. After a flush the oldest unwritten block
is the FTQ's next sequence number.

A page-fault or access-fault micro-op ends the stream. From the cycle after
it is written, neither path has a group accepted until the next flush. A fill
error is found in the instruction cache after U1 has sent the younger blocks,
and their micro-op cache hits would otherwise be written behind the fault.

Micro-op cache
~~~~~~~~~~~~~~

``tk_uop_cache`` holds the tags in flops, two data banks behind
``tk_ram_1p``, the packer, the build buffer and the reuse filter.

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``tk_uop_cache_tags``
     - tag flops, valid, pending and used bits, invalidation, the U1
       lookups, the compares for stage P and the tag write
   * - ``tk_uop_cache_serve``
     - the serve rule over one set, for both carry-in values
   * - ``tk_uop_cache_plan``
     - the two stages of the allocation plan and the write slot's decision
   * - ``tk_uop_cache_data``, ``tk_uop_cache_packer``
     - read queue, bank reads (U2, U3) and the packer (U4)
   * - ``tk_uop_cache_inflight``
     - the legacy block register, the in-flight table and the check of the
       blocks that stage P takes
   * - ``tk_uop_cache_build``
     - capture, line writes and commit
   * - ``tk_uop_cache_filter``
     - reuse filter

- Set index is ``VA[5+log2(SETS)-1:5]``. A way's bank is ``way[0]`` and its
  row is ``set * ceil(WAYS/2) + way/2``. An entry's line k prefers bank
  ``set[0] ^ k[0]``.
- Each way holds a valid bit, the key (tag, ASID, translation enable, start
  halfword and carry-in), the entry's end halfword, its cut mask, the last
  halfword of each line but the last (15 past the last line), the entry's
  head way and line number, the line count, the carry-out flag and dangling
  halfword, and the inclusion pointers (icache set and way, and for a
  carry-in entry whose straddler began in another line, that line's set and
  way). Every way of an entry holds the same values.
- The cut mask has one bit per halfword. Bit h is set when a micro-op of the
  entry ends at h, and for the entry's end. A straddler at position 0 ends at
  halfword 0. The taken flag is not stored.
- One compare (``tk_uop_cache_serve``) applies the serve rule to the eight
  ways of a set: a valid head way with the key and all lines valid, the
  block's end bit set in the cut mask, and not a taken block at the end of
  an entry with a carry-out. It also gives the ways with the key whatever
  the end. It runs for both U1 lookups, for both blocks that stage P takes
  and for the allocation plan, and gives its result for both carry-in values
  so that the carry picks it last.
- The lines a served block needs are one plus the number of stored line ends
  below the block's end, found per way beside the key compare.
- The packer finds each micro-op's last halfword from its PC and length
  (modulo 16, so a straddler ends at 0) and keeps the micro-ops of a line that
  end at or before the block's end. They are a prefix of the line, and the
  last one kept ends the block. The room for the next bank reads still
  counts every line whole, which keeps these compares off the path from the
  bank outputs to the bank enables.
- Every invalidation takes one cycle and removes whole entries: an eviction
  notice by pointer, sfence.vma by ASID or all, fence.i by flash clear, and
  the victims of an allocation. The victims are cleared in the cycle after
  the write slot and are hidden from lookups in that cycle.
- A read request marks its entry's ways *used* one cycle after it leaves
  U1, and a refused build clears its set's marks.
- A read request stays *pinned* until its last line has been read, from its
  bank or from the line buffer. It pins only the ways of the lines it reads.
  An allocation never takes a pinned way.
- U2 reads up to two lines per cycle, in block order, across the queued
  requests. Each line comes from the line buffer or from its bank, and each
  bank serves one line per cycle. A build's line write takes its bank ahead
  of a read. U3 registers the data and U4 packs it into groups of up to six
  micro-ops, with each micro-op's ``seq`` set to its block and ``path`` to 1.
  An empty block's line is read like any other and leaves the packer as a
  group of its own with no micro-op.

Line buffer
~~~~~~~~~~~

``tk_uop_cache_data`` keeps the four lines most recently read from the data
banks in flops. Each entry holds a valid bit, the set and way of its line
(which give its bank and row) and the line. A loop of up to four lines then
streams at two lines per cycle, whichever banks its lines sit in.

- U2 compares the set and way of both candidate lines with the four entries.
  A line that hits is taken from the buffer and its bank enable stays low,
  so two lines of one bank are read in one cycle when one of them is
  buffered. Two bank reads that meet in one bank are still serialized. A
  build write still takes its bank ahead of a bank read, and a buffered
  line of that bank is read beside the write.
- Every bank read replaces one entry, in turn, with the older line of a
  cycle taken first. Its tag and valid bit are written at the end of U2 and
  its line at the end of U3, from the bank output that U3 also passes to
  the packer. A buffered read keeps a one-hot pointer to its entry, and U3
  selects the line with it.
- The tag leads its line by one cycle, as the bank's output does, so a hit
  in U2 always finds its own line in U3. A hit on an entry that a bank read
  of the same cycle replaces still reads the old line, because the new one
  lands a cycle later.
- A build write clears the valid bit of its row's entry in the write cycle.
  No bank read of that row can be in U2 or U3 then. Such a read was queued,
  and so pinned its way, at some cycle between the build's plan and its
  write, and the build never writes a way that was pinned in that time.
  Assertions check both stages. fence.i clears every valid bit together
  with the tags' flash clear, and reset clears them as well.
- A flush keeps the buffered lines, which are still copies of their rows,
  and the fills in U3 complete.

``lines_read_o`` gives the lines read for requests in the cycle and
``bank_reads_o`` those of them that read a bank, for ``CNT_UOC_LINES`` and
``CNT_UOC_BANK_READS``. The buffer and its select sit on the free clock, so
a buffered read never needs its bank clocked.

Build
~~~~~

U1 reports every block it sends to the legacy path, up to two per cycle. The
build keeps one row per FTQ index (the *in-flight table*) with the block's
key, taken flag, ASID, pointers, dangling-halfword candidate and a
not-to-build mark. The instruction cache's windows, up to two per cycle,
fill in the pointers and halfword 15 of their rows. An
eviction notice marks every row whose pointers it names, and sfence.vma
every row of its ASID. Because a window leaves the instruction cache one
cycle after its I2, the window is also compared with the notice of the cycle
before. A carry-in block inherits the mark of the block before it, whose
line supplied the straddler's first halfword. The mark belongs to the whole
row, so a notice that names only the earlier block's own previous line
(for a block behind a cached block, the line its handed-over halfword came
from) drops the carry-in build as well. This costs a build and never keeps
a stale one.

U1's path decision settles late in its cycle, so the build registers each
legacy block and writes its row one cycle later. The row index is decoded
before that register, and the rows being rewritten in the write cycle come
from a flop of one bit per row, which keeps the decode off the build's
start. The row's mark then takes the invalidations of both cycles. In the
write cycle the row still holds the older block of that FTQ index, so a
window, a capture start or a carry-in check that names it treats it as
already replaced. A window cannot arrive that early, because it passes the
legacy issue queue and I1 and I2 first.

A block is a build candidate when ``UOC_EN`` is set, its reuse filter bit was
set when U1 sent it (or ``FILTER_EN`` is clear), it is not legacy-only, it has
no fault, builds are not stopped by sfence.vma and the check at stage P found
no entry that serves it and no longer entry without a cut at its end.

The filter sets the bits of a cycle's legacy blocks in the next cycle, from
registered indices, because U1 knows which blocks go to the legacy path
only late in its cycle. A lookup in that next cycle compares its index with
the two registered ones, and a clear registered from the cycle before hides
the table but not those bits, so every block is judged on the bits the
specification gives it.

The aligner reports every block that P writes into the instruction queue,
up to two per cycle, with its sequence number and the carry-in P found for
it. The build registers the report, reads the block's key from its in-flight
row in the next cycle, runs two serve compares on the tags and registers the
result with the sequence number. In the cycle after that the result sets the
row's *checked* bit, or counts the block in ``CNT_UOC_NO_CUT`` when a longer
entry with the key has no cut at its end. The row's first micro-op reaches
the build no earlier than the cycle after, because the block passes X, D1
and D2 first. A row that P never reported stays unchecked and is not built.
The legacy write clears the bit, so a check of an older block of the same
FTQ index, matched by its full sequence number, never reaches a new row.
The check only reads the tags, so an entry built or invalidated after it is
left to the check before allocation.

The build buffer captures
the micro-ops of one candidate block as the queue accepts them, from its first
micro-op to the decoder's done report. A decoder group can hold the tail of
one block, several short blocks and the head of another. The build starts
only on the oldest candidate that begins in the group and takes only
micro-ops of that block's sequence number, so the other blocks of the group
are not built and no line mixes two blocks. The oldest is found by comparing
the sequence numbers of the first candidate by slot and the first candidate
with no micro-op. A straddling block of one halfword has no micro-op and
usually ends in the group that begins the next block. That next block is
sequential and is not looked up in legacy mode, so it can only hit once the
straddling block hits, and taking the next block instead would keep both on
the legacy path for good.

A build's carry-in is taken from the first
micro-op's PC (a straddler lies in the previous window). Its carry-out is set
when the block is not taken and its micro-ops stop at halfword 14, or it has
none and ends at halfword 15. As micro-ops are captured, the last halfword of
each sets its bit of the cut mask, and the last halfwords of the sixth and
twelfth micro-ops give the line ends. A taken block whose last micro-op does
not end at the block's end is dropped before allocation, because the
prediction ends inside an instruction.

The start decides the next build state in its own cycle, so the carry-in and
the mark are worked out for every decoder slot in parallel and the start
only selects one. The same holds for whether the block's done report is in
the group, whether one of its micro-ops has an exception and which slots
belong to it, and the age compare between the first candidate by slot and
the first with no micro-op is made for every pair. A start never overflows
the buffer, because a group holds fewer micro-ops than a line. In the later
capture cycles the micro-ops, the done report and the overflow are found by
compares with the held sequence number alone. The buffer's writes in the
start cycle do not wait for the count of the slots taken either. A block's
micro-ops sit in adjacent slots, so each goes to its slot number less the
start slot. The tags' commit and cancel come from the invalidation terms
alone and never depend on the decoder's group.

The tags plan the build's ways in two registered stages, which run every
cycle on the key and line count that the build holds. The build registers
the key's set as a one-hot select beside the key, and the first stage reads
the set's ways through it rather than decoding the set bits. It reads
the set's registered valid bits and runs the serve compare on the build's
key, carry-in and end. A valid entry with the key that ends at or after the
build's end either serves the block or has no cut there, and the build is
dropped in its slot. An entry with the key that ends earlier is *replaced*:
its ways are left out of the valid bits that the plan works on, so they
count as free ways and not against the window budget, except that a pinned
way is still never chosen. The first stage also works out the window budget
for every line count. The second chooses a way for every line: invalid ways
first, never a pinned way, and at most ``min(3, WAYS)`` ways for entries of
one window, counted by VA window. A victim's whole entry is taken, and the
replaced entry's ways are always among the victims, so its tags leave in the
cycle the new tags are written. A read of the replaced entry that is sent
after the first stage keeps the request low only when it pins a chosen way,
and a hit on it since the first stage does not hold the slot, because that
entry leaves anyway. The build asks for its write slot
once its key and line count have passed both stages, which for a block
captured over several cycles is the first BUILD_WAIT cycle, and one cycle
later for a block taken whole in its start cycle. The request is lowered
while the plan is stale, that is while an invalidation since the first
stage has removed a way of the set, or a read sent since then pins a
planned way or hits an entry that the plan evicts. An invalidation in the
granted cycle itself is not seen by the plan, so the build can evict an
entry although that invalidation frees a way. In the granted cycle a build that an entry serves or that
ends at no cut of a longer entry is dropped, and so is a build that found no
way it may take (each counted as an abort). Otherwise the slot is
registered, and in the next cycle the tags are written, the victims
invalidated and the new ways marked pending. It writes its lines one per cycle and sets the tags
valid in the cycle after the last write. An invalidation that hits the build's pointers or ASID in any of
these cycles cancels it. The build aborts on any micro-op with an exception
(the partial marker included),
more lines than ``min(3, WAYS)``, a mark in the in-flight table, fence.i, a
breakpoint register write, sfence.vma, and a flush before the block's done
report. A complete build survives a flush.

Gating, wake and watchdog
~~~~~~~~~~~~~~~~~~~~~~~~~

``tk_path_power`` sits beside the path controller. Its enables come from
flops, apart from the fill write, which raises the data RAM enable in its own
cycle. ``tk_clock_gate`` instances gate the instruction cache data and parity
macros (inside ``tk_icache_arrays``), the aligner and the decoder. The tags,
valid bits, miss, fill and snoop logic stay on the free clock. A flush
clocks the aligner and decoder even while they are gated, so that state a
flush clears, such as the aligner's carry, is never left stale. The first I1
after a wake wins over a snoop's tag read. The path is idle for gating when
the count of blocks sent to the legacy path, less the decoder's done reports
that the queue accepted, is zero. A block dropped behind a fault keeps the
count above zero until the next redirect or resync.

Two gate enables are formed from flops of the same clock edge as the flops
they gate: the legacy enable (``legacy_en_q`` in ``tk_path_power``) and the
flush term that is ORed into it, which comes from the FTQ's resync flop
(``resync_valid_q`` in ``tk_ftq_resync``). Synthesis lint reports both,
because the enable reaches the clock of the aligner and decoder through the
gate. They are safe because the gate latches its enable while the clock is
low:

- The enable flop changes just after a rising edge, while the clock is high
  and the latch is closed, so the gated clock cannot pulse or cut short in
  that cycle. The new enable passes the latch in the low phase and first
  decides the next rising edge.
- A gated flop therefore sees no edge caused by a register of the same edge,
  and in the netlist it reads only values from before that edge.
- The lint warning is about event order in simulation, where a derived clock
  can be evaluated after the registers of the same edge have taken their new
  values. The simulation model of ``tk_clock_gate`` is the same latch and
  every test passes with it, but we have not inspected the simulator's event
  order for the gated domains.
- The enable only has to settle before the next rising edge, which is the
  setup check of the gate cell's enable pin. The redirect input that also
  feeds the flush term has the same check.

We keep the structure, because the enable flops are what keep U1's late
decision away from the gates, and an enable from a negative-edge flop would
have half a cycle to settle.

The micro-op cache data banks sit behind one ``tk_clock_gate`` inside
``tk_uop_cache_data``. Its enable is the OR of three terms, each from a flop:

.. list-table::
   :header-rows: 1

   * - term
     - source
     - set
   * - ``data_clk_en_i``
     - ``tk_path_power``
     - ``GATE_EN`` clear, stream mode, or a block sent to the micro-op cache
       in the cycle before
   * - read queued
     - read queue count
     - a request waits for a line read, from a bank or the line buffer
   * - build write
     - build state ``BUILD_WRITE``
     - a line is written this cycle

The path controller's flop covers the cycle after a hit, which is the cycle
U2 makes the block's first read, so no wake delay is needed. It falls in the
same cycle as stream mode, also when ``UOC_EN`` clears or legacy mode is
forced with no block sent. The other two terms let every access clock its
bank on its own, so reads left in the queue after a switch to legacy mode
and the build writes of legacy mode never meet a gated bank. The queue, the
line buffer and the packer stay on the free clock. A queued read clocks the
banks even when its lines are buffered, because the buffer compare settles
in U2, too late for an enable that is taken from a flop. Its bank enable
stays low, so the bank is clocked but not accessed.
