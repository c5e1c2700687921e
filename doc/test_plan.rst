Test plan
=========

We verify the front end at the top level against a reference model, and give
the aligner a testbench of its own. The model (``dv/model``) and every test
were written from doc/interface.rst without reading the RTL. The harness
(``dv/harness``) plays the predictor, the ITLB, L2 and rename around
``tk_frontend`` and checks every micro-op that rename takes on the correct
path twice: against the model, fed with exactly the blocks the FTQ took, and
against the architectural commit order of the program.

Checks
------

The harness fails a run on any of these:

- a micro-op that differs from the model in any field but ``path``;
- a micro-op whose PC and count do not map onto the next commits (a lost,
  duplicated or misordered instruction);
- a wrong-path micro-op that no planted misprediction explains;
- a micro-op delivered after a snoop's ack from bytes of the snooped line
  older than that snoop (see `Stale delivery`_);
- a micro-op offered or taken after a page-fault or access-fault micro-op
  was taken, with no redirect or resync between them (the message names
  both micro-ops);
- any valid or ready output high during reset, or a ready low in the first
  cycle after reset;
- a handshake or counter that disagrees with the harness's own count;
- a block whose micro-ops come from both paths, or a micro-op from the
  micro-op cache for a block with an armed breakpoint address in
  ``[start - 2, end]``;
- no instruction retired for 20,000 cycles (the cycle watchdog).

Rename treats a fault on the correct path as a core treats a trap. It drops
``uop_ready_i``, runs the handler that the trace gives the entry, and
redirects 1 to 8 cycles after the handler is done to the next entry of the
trace, which holds the faulting instruction again or the code the handler
returns to. A fill error that the harness drew at random (see `Random fill
errors`_) is in no trace, so rename then redirects to the faulting
instruction itself. The reference model delivers nothing after a fault until
the next redirect or resync.

The counters are read through the register port at the end of every run.
CNT_UOPS_UOC, CNT_UOPS_LEGACY and CNT_INSTS must equal the harness's counts
of micro-ops taken by path and of their instruction counts. The others are
held to bounds the harness can count:

.. list-table::
   :header-rows: 1

   * - counter
     - bound
   * - CNT_IC_DATA_READS
     - at least the cycles in which an instruction cache data macro is read,
       at most the macro reads (both seen through ``tk_ram_upset``)
   * - CNT_UOC_HITS
     - at least the blocks whose micro-ops came from the micro-op cache, at
       most CNT_UOC_LOOKUPS
   * - CNT_UOC_BUILDS
     - at least the distinct keys (window, ASID, translation enable, start,
       carry-in) delivered from the micro-op cache, since a prefix needs no
       build of its own, and within one of the entries seen becoming valid on
       ``mon_build_o``
   * - CNT_UOC_LINES
     - at least the lines that hold the micro-ops of the blocks delivered
       from the micro-op cache (six to a line), at most three per
       CNT_UOC_HITS
   * - CNT_UOC_BANK_READS
     - at most CNT_UOC_LINES
   * - CNT_GATED_CYCLES
     - at most CNT_CYCLES
   * - micro-op cache counters, STATUS
     - 0 with ``--uoc off``

RTL assertions stay on in every run, and so do the concurrent forms of the
formal properties (see `Formal proofs`_). Among them, ``inclusion_a`` in
``tk_frontend`` checks in every cycle that each valid micro-op cache way
points at a valid instruction cache way, and for a straddler from another
line at that line's way too. That no micro-op built from old bytes is
delivered after a snoop's ack is checked in every run by the generation
monitor, and end to end by the snoop tests below against the bytes the
program holds after the snoop.

Stale delivery
--------------

The harness gives every PA line a generation, which L2 advances each time
it takes a snoop of the line. A fill carries the generation of the line when
L2 took its request, and the line's bytes in the instruction cache take that
generation from the fill's first beat. The top level shows, on
simulation-only outputs, every window the instruction cache hands to the
aligner and every micro-op cache entry that becomes valid:

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - ``mon_window_valid_o``, ``mon_window_seq_o``, ``mon_window_line_o``
     - per window slot: a window is handed over, its block's ``seq`` and
       its PA line
   * - ``mon_build_o``, ``mon_build_seq_o``
     - an entry becomes valid, and the ``seq`` of the block it was built
       from
   * - ``mon_evict_o``, ``mon_evict_set_o``
     - an eviction notice and its set (read by ``uoc_evict_fused`` only)

Each window is tagged with its line and the generation of the bytes it
read. A carry-in block also takes the tag of the line its straddler's first
halfword came from, which is the window of the block before or, behind a
cache hit, the tag of the entry that hit. An entry takes the tags of its
block's window when it becomes valid. Every micro-op that rename takes is
then checked against the tags of its window (legacy path) or of the entry
of its block's key (micro-op cache), and fails the run when a tag of a line
that its instruction spans is older than the last acked snoop of that line.
A window that names another line than the block's translation fails too.

The monitor does not depend on the bytes changing, so the random snoops of
the kernel and mix runs are checked as well as the rewriting tests. It
replaces the older check of the blocks that the FTQ held when a snoop was
taken, which still runs but lets off every block of a line that L2 is asked
for again after the snoop.

Planted faults
~~~~~~~~~~~~~~

These are deliberate test bugs. Each was applied with ``sed`` to a copy of
``rtl/`` under ``build/harness/planted/NAME``, never to ``rtl/`` itself, and
run on a harness built from that copy with the RTL assertions left out, so
that only the harness's checks can fail the run::

  cp -r rtl build/harness/planted/NAME/
  sed -i 'EDIT' build/harness/planted/NAME/rtl/tk_frontend.sv
  make BUILD=build/harness/planted/NAME \
    RTL_LIST=build/harness/planted/NAME/rtl/tk_frontend.f \
    HARNESS_MODEL_FLAGS="--cc --exe --top-module tk_frontend -fno-dfg \
      --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
      +define+TK_NO_ASSERT -o tk_harness" \
    build/harness/planted/NAME/tk_harness

The runs are ``kernel-sort-snoop-uoc`` and ``kernel-fusion-snoop-uoc`` with
their flags from dv/tests.mk at seed 11, and ``--test uoc_snoop_rewrite
--elf build/harness/harness/cases/rewrite.elf --seed 11``.

.. list-table::
   :header-rows: 1

   * - fault
     - edit
     - run and the check that failed it
   * - ``evict``: the micro-op cache ignores every eviction notice
     - ``s/^      \.evict_valid_i     (evict_valid),$/      .evict_valid_i     (1'b0),/``
       (the micro-op cache instance only)
     - ``kernel-sort-snoop-uoc``: the generation monitor, at cycle 1032
       (a micro-op at 0x100ca built from generation 0 of line 0x403 after
       the ack of its snoop). ``kernel-fusion-snoop-uoc``: the generation
       monitor, at cycle 242. ``uoc_snoop_rewrite``: the li form check, at
       cycle 356 (``addi`` at 0x10200 after L2 rewrote it into ``xori``)
   * - ``prev``: the micro-op cache loses the second inclusion pointer of a
       straddler from another line
     - ``s/^      \.window_i          (window),$/      .window_i          (window_no_prev),/``
       and, before ``tk_uop_cache #(``, ``window_no_prev`` declared as
       ``window`` with ``prev_valid`` cleared in every slot
     - ``kernel-fusion-snoop-uoc``: the generation monitor, at cycle 705
       (the straddler at 0x1203e built from generation 0 of line 0x480).
       ``uoc_snoop_rewrite``: the li form check, at cycle 468 (the
       straddler at 0x1023e shows ``addi`` after L2 rewrote it into
       ``xori``). ``kernel-sort-snoop-uoc`` passed, since none of its
       snoops met a cached straddler from another line

With the assertions in, ``inclusion_a`` fails ``evict`` first (at cycle 455
of ``kernel-sort-snoop-uoc``). On a copy of ``prev`` built with the
assertions in, no assertion fired and the same harness checks failed
``kernel-fusion-snoop-uoc`` and ``uoc_snoop_rewrite``, because
``inclusion_a`` checks the second pointer only where the entry has one.

Runs
----

``make test SEED=11`` runs the model self-check, the aligner testbench and
``test-top``, which holds the runs below.

.. list-table::
   :header-rows: 1

   * - run
     - what it drives
   * - ``kernel-NAME``
     - each of the ten loop kernels with the micro-op cache off, 5% planted
       mispredictions, 30% rename stalls and 24-cycle L2 latency
   * - ``kernel-NAME-uoc``
     - the same runs with the micro-op cache on and the same seed
   * - ``kernel-NAME-target``, ``kernel-NAME-target-uoc``
     - the same pair of runs with mispredictions planted by the branch model
       (see `Planted mispredictions`_), the second with ``--figures``
   * - ``kernel-sort-snoop``, ``kernel-fusion-snoop`` and their ``-uoc``
       forms
     - kernels with random snoops and parity upsets, cache off and on
   * - ``smc-patch``, ``smc-patch-legacy``
     - self-modifying code with fence.i, snoops and parity upsets, cache on
       and off
   * - ``mix-NAME``
     - twelve runs with settings the runs above leave out: L2 latencies of 1
       to 400 cycles, up to a quarter of the blocks mispredicted, rename
       stalled in up to 90% of cycles, snoops and upsets on other kernels,
       random fill errors with the cache on and off, and the self-modifying
       program with mispredictions (``MIX_RUNS`` in dv/tests.mk gives each
       setting)
   * - ``ipc-NAME``
     - every kernel with the cache off and rename always ready, measuring
       instructions per cycle against 3.6
   * - ``upc-NAME``
     - every kernel with the cache on, rename always ready and no planted
       misprediction, measuring micro-ops per cycle from the cache
   * - ``param-NAME``
     - crc32 as in ``kernel-crc32-uoc`` on a harness built with other
       parameters (see `Parameter builds`_)
   * - ``test-NAME``
     - the directed tests below
   * - ``test-NAME-uc8x4``
     - the fault tests (see `Silence after a fetch fault`_) on the harness of
       ``param-uc8x4``
   * - ``test-NAME-seedN``
     - a directed test at a seed at which it failed in a campaign of seeds 1
       to 40, kept as a regression run after the fault was mended
       (``test-uoc_straddle_snoop-seed8``), and ``uoc_evict_fused`` at seeds
       1, 2 and 3 besides ``SEED``, because its timing comes from the seed
   * - ``test-NAME-uc8x4``
     - a ``power_uoc_bank_off`` test on the ``param-uc8x4`` harness

Target measurement
------------------

``make test`` prints one line per kernel and figure, naming the target and
whether it was met. A missed target does not fail the run and is listed in
the README's known issues. Every figure comes from counters read through the
register port, which the harness has checked against its own counts.

.. list-table::
   :header-rows: 1

   * - figure
     - runs
     - definition
     - target
   * - share
     - ``kernel-NAME-uoc``, ``kernel-NAME-target-uoc``
     - CNT_UOPS_UOC over CNT_UOPS_UOC plus CNT_UOPS_LEGACY, wrong-path
       micro-ops included
     - at least 85%
   * - data reads
     - ``kernel-NAME`` against ``kernel-NAME-uoc``, and
       ``kernel-NAME-target`` against ``kernel-NAME-target-uoc``
     - CNT_IC_DATA_READS per 1,000 instructions of the program's commit
       order, cache on against cache off
     - at least 80% fewer
   * - micro-ops per cycle
     - ``upc-NAME``, ``test-uoc_ten_uops``
     - micro-ops taken from the cache over the cycles of every hit run of 32
       cycles or more
     - at least 5.5

A hit run is the steady state after a loop has been built. It starts in a
cycle in which rename takes a micro-op from the micro-op cache and ends in
the last such cycle before rename takes a legacy micro-op, or before a
redirect or resync. Cycles inside a run in which nothing is taken count
against it. The cycles before a run (the wake after a miss) do not, because
the miss bound covers them. Runs shorter than 32 cycles are warm-up or loop
exits and are left out. The line also prints how many micro-ops from the
cache the runs cover, so that a figure from a small part of the kernel can
be seen.

Planted mispredictions
----------------------

The harness plays the predictor, and ``--mispredict P`` mispredicts a share
P of the correct-path blocks it sends. ``--mispredict-model`` chooses how.

- The *stress* model (the default) ends a block early at a random halfword,
  runs a taken block on to halfword 15, or sends it to a random target within
  1 KiB or anywhere in the program. Its wrong paths are random blocks that
  are taken to random targets a quarter of the time. Every run but the
  target runs uses it, because it reaches block shapes that real code never
  gives.
- The *branch* model mispredicts as a branch predictor does. A conditional
  branch goes the other way. An indirect jump or a return that ends its
  block goes to another target that it took earlier in the commit order.
  The wrong path then follows the code as a static predictor would, with
  direct jumps and backward branches taken and forward branches not taken,
  and an indirect jump sent to the target it last took before the
  misprediction (not taken when it has none). Blocks end at window ends and
  at taken branches, and the wrong path runs until rename redirects.

Only blocks that hold a conditional branch, or end in an indirect jump or
return with another earlier target, can be mispredicted by the branch
model. Before the run the harness walks the whole commit order in blocks
with nothing mispredicted and counts the share E of such blocks. Each of
them is then mispredicted with probability min(1, P / E), so that P of all
correct-path blocks are mispredicted. The run prints a ``MISPREDICT`` line
with the share actually planted, which differs from P by the draw and
because rename's redirects start some blocks mid-window. A conditional
branch whose target is the next instruction is never chosen.

Parameter builds
----------------

Each parameter point is a harness of its own, built with ``-G`` on
``tk_frontend``, and runs crc32 with the cache on. A build compiles without
C++ optimization in about 1.5 CPU minutes (4.5 at ``-O2``), and its run
takes a few seconds. The builds run in ``test-top`` but stay out of
``harness-runs``, which the mutant survey repeats for every mutant.

.. list-table::
   :header-rows: 1

   * - run
     - parameters
   * - ``param-uc8x4``
     - ``UC_SETS_P`` 8, ``UC_WAYS_P`` 4
   * - ``param-uc16x8``
     - ``UC_SETS_P`` 16, ``UC_WAYS_P`` 8
   * - ``param-uc32x4``
     - ``UC_SETS_P`` 32, ``UC_WAYS_P`` 4
   * - ``param-uc64x8``
     - ``UC_SETS_P`` 64, ``UC_WAYS_P`` 8
   * - ``param-ftq8``, ``param-ftq16``
     - ``FTQ_ENTRIES`` 8 and 16
   * - ``param-uq24``
     - ``UQ_ENTRIES`` 24

The four ``power_uoc_bank_off`` tests also run on the ``param-uc8x4``
harness, as ``test-NAME-uc8x4``, and stay out of ``harness-runs`` with it.

Directed tests
--------------

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``straddle_window``
     - 32-bit instructions across windows, after 16- and 32-bit code
   * - ``straddle_page``
     - a straddler across a 4 KiB page
   * - ``fuse_window_boundary``, ``fuse_page_boundary``
     - a fusible pair across a window or page boundary is never fused
   * - ``fuse_pairs``
     - each pair in 32-bit and compressed forms, and look-alikes that must
       not fuse
   * - ``nop_runs``
     - nops mid-block, at block ends and before a taken branch
   * - ``bkpt_pair``
     - a breakpoint on the second instruction of a pair: the first is
       delivered alone, then the breakpoint micro-op
   * - ``bkpt_write``
     - a breakpoint armed while blocks wait in the FTQ and queue
   * - ``itlb_fault``
     - page and access faults; nothing after a fault until a redirect or
       resync
   * - ``straddle_fault``
     - a fault on a straddler's second page (``exc_high``) and on its first
       page (block ``[15..15]``)
   * - ``fill_error``
     - a fill error on either beat, with and without carry-in
   * - ``parity_tag``, ``parity_data``
     - upsets in the tag and data arrays: the stream stays correct and the
       counter and ERRINFO report them
   * - ``snoop_miss``
     - a snoop on the line of the outstanding miss
   * - ``snoop_queued``
     - a snoop on a line whose blocks wait in the queue: resync before ack
   * - ``snoop_tag_parity``
     - a snoop whose line's tag has an upset still invalidates it before the
       ack
   * - ``fence_i``
     - fence.i with a miss open, with a snoop and with a redirect, over
       rewritten code
   * - ``redirect_stages``
     - a redirect at every cycle offset after a block is taken
   * - ``reset_traffic``
     - reset with a fill outstanding and a snoop open, then an access on
       every port in the first cycle after reset
   * - ``empty_block``
     - a block ``[15..15]`` at a loop head and a taken target on a straddler
   * - ``partial_taken``
     - a taken prediction on the first halfword of a 32-bit instruction
   * - ``context_switch``
     - a redirect with a new ASID and translation enable
   * - ``reg_access``
     - every register, illegal and misaligned addresses, read-only writes
   * - ``decode_sweep``
     - every compressed encoding, every RV64GC form, reserved and illegal
       32-bit encodings and seeded random words, fetched on the wrong path
       and compared field by field with the model
   * - ``random_init``
     - a random start state, compared with a second instance started from
       another random state

Micro-op cache unit testbench
-----------------------------

``make test-uop-cache`` drives ``tk_uop_cache`` alone at four sizes (32x8,
the shipped size, 8x4, 64x8 and 4x2) against its own model
(dv/uop_cache). Its 57 tests run at ``SEED`` (55 at 8x4 and 4x2, where
``bank_same_unbuffered`` and ``bank_same_one_buffered`` are skipped and say
so, because too few sets share a parity). The random tests are checked by the model in every
cycle, and a lookup that hits with no valid entry in the model is a stale
delivery and fails the run.

The model keys an entry without its end and applies one predicate to
every lookup, to the check at the aligner and to the check in the write
slot: the key matches, the block's end is a cut of the entry, and the block
is not taken at the entry's end when the entry carries out. A hit must
deliver the entry's micro-ops up to the block's end and no others. The
testbench also checks the unit's line events in every run:

- ``lines_read_o`` summed over a run lies between the lines of the reads
  whose last micro-op was taken and the lines of every read sent (a
  redirect may drop a read half done). A read needs the lines that hold
  the block's micro-ops, one for a block with none.
- ``bank_reads_o`` is never above ``lines_read_o`` in a cycle.
- ``no_cut_o`` summed over a run lies between the legacy blocks that
  certainly meet a longer entry with no cut at their end and those that
  may. A block whose entry came or went within eight cycles of its check
  counts only towards the upper bound.
- The hit's line count may name the lines the block reads or the whole
  entry. The carry-out flag is checked only for a block that is not
  taken, because a taken block hands over no halfword.

These tests cover the prefix, replacement and line buffer rules:

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``prefix_hits``
     - prefixes of the longest entry that fits, ending at a cut after 1 to
       15 micro-ops, each reading exactly the lines it needs, then fetched
       on the legacy path and never built; other starts and carry-in miss
   * - ``prefix_carry_out``
     - a body ``[0..11]`` cached, then its exit block ``[0..15]`` with a
       dangling halfword replaces it; the body and the blocks taken at 13
       and 14 hit the carry-out entry, the block taken at 15 does not, and
       the straddler's block hits behind the exit block
   * - ``no_cut_pair_first``
     - blocks ending on the first instruction of a fused pair of a longer
       entry miss, are not built and are counted once each in ``no_cut_o``;
       a block taken on the first halfword of a 32-bit instruction is never
       built
   * - ``replace_longer``
     - a longer block replaces a shorter entry with no abort, and the
       shorter block then hits the new entry and is not built again
   * - ``replace_read_in_flight``
     - a replacing build meets a read of the old entry held in the packer
       (the old line buffered too); the read delivers the old micro-ops and
       the build still completes. The old and new lines come from ways with
       different bytes, so a write over the pinned row shows in the data
   * - ``replace_invalidated``
     - the old entry's line is invalidated while the replacing build waits,
       and the build completes; then a notice on the line both read drops
       the build while a held read of the old entry still delivers it
   * - ``replace_sfence``
     - sfence.vma of the entry's ASID while a replacing build waits: the
       build aborts, both miss, and the build after the redirect completes
   * - ``taken_inside_after_fence_i``
     - after fence.i a block taken at its dangling halfword 15 is never
       built, the block not taken is built with carry-out, and the taken
       block still misses
   * - ``buffer_repeat``
     - one line read eight times costs one bank read; five lines read in
       turn and then the first and last again cost six
   * - ``buffer_write_and_fence_i``
     - a build write to a buffered row (a one-line replacement from a way
       with other bytes) removes the copy, so the first read after it is a
       bank read with the new micro-ops; after fence.i the rebuilt line is
       read from its bank
   * - ``bank_same_unbuffered``
     - six one-line entries of three micro-ops in bank 0 read two per cycle
       in turn, which the four-line buffer cannot hold, so the reads of a
       cycle are serialized (0.90 to 1.10 blocks per cycle)
   * - ``bank_same_one_buffered``
     - one entry of bank 0 read every other block stays buffered while the
       blocks between cycle through six other lines of bank 0, so each
       cycle's two reads meet in one bank with one line buffered (at least
       0.78 pairs per cycle). A buffer hit need not refresh a line, and
       then the buffered line is read from its bank again with every
       fourth bank read, which gives 0.80

The new rules changed five earlier tests. ``lookup_key_fields`` now expects
a hit for an earlier end at a cut and a miss for a later one.
``bank_same_serialize`` became ``bank_same_buffered``: two one-line entries
in one bank stay in the line buffer, so the loop must reach 0.90
iterations per cycle instead of 0.45 to 0.55, and ``bank_same_unbuffered``
keeps the serialization check. In ``taken_flag_key`` and
``duplicate_dropped`` a block that an entry serves is kept out of the build
buffer at the aligner, so it is never captured and no abort is counted. A
taken block that ends inside an instruction is never built, and the
documents no longer fix whether it is captured and aborted first, so
``abort_partial_marker`` and ``taken_flag_key`` accept 0 or 1 abort for it.

Every random test also cuts 6% of its blocks short, taken at an earlier cut
or (one in four) at the first instruction of a pair or the first halfword
of a 32-bit instruction, and starts its loop again behind them. This gives
prefix hits, replacements when the whole block comes back, blocks with no
cut and re-reads of buffered lines. A random test fails when it saw no
prefix hit or no line read from the buffer. A replacement needs the shorter
block built before the longer one, which one run may not draw, so
``random_replacements`` fails when the seven random runs together saw none.
A block that the reuse filter may have kept out counts only towards the
upper bound of ``no_cut_o``.

Where the model leaves a choice to the unit it widens its expectation
rather than guess. We use this in two places:

- The tags plan a build's ways before its slot, so the ways that an
  invalidation frees in the slot cycle count as taken, and the build may
  evict an entry then.
- The check at the aligner may be made in any cycle from the window report
  to the capture, so a block whose entry came, went or was planned over in
  that time may be captured or not. A replacing build makes the old entry
  uncertain from its slot on, because a lookup misses from the cycle the
  old tags leave.
- When a read pins the ways of the entry that a build replaces, the build
  may wait for the read. The model gives it up to 400 cycles.
- A finished build may hold its slot request while a lookup or an
  invalidation changes its set, or while reads pin ways of its set, because
  the tags plan it again. The model allows eight cycles from the last of
  these before it fails the run.
- A carry-in build inherits the mark of the block before it. A block
  behind a cached block is also marked by the line its handed-over
  halfword came from, so the build after it may be dropped by a notice on
  that line.

Each test that failed in a seed campaign is also run at that seed with
every ``test-uop-cache`` (``UOP_CACHE_PINNED`` in
dv/uop_cache/uop_cache.mk).

A random test draws sfence.vma and faults whenever no redirect is pending.
The redirect that follows a fence.i, a breakpoint write, an sfence.vma or
a fault is sent even when the test's list of items has run out.

``notice_sweep`` sends an eviction notice for a build's line at every delay
from 0 to 63 cycles after its block, across the build's capture, data write
and commit, and then sends the block again. The model checks the stream
whether the build was dropped, cancelled or kept.

Directed tests of the micro-op cache
------------------------------------

These run with the cache on. Each also requires that the code it aims at
came from the cache (the path bit) before or during the case, so that a
case the cache never reached fails rather than passing empty. Programs
other than ``fuse`` and ``pages`` are in ``uoc.S``.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``uoc_fuse_window``, ``uoc_fuse_page``
     - a fusible pair across a window or page boundary, delivered unfused
       from the cache
   * - ``uoc_bkpt_pair``
     - a pair cached fused, then BKPT0 armed on its second instruction every
       other iteration: the first is delivered alone, and no micro-op of the
       armed block comes from the cache
   * - ``uoc_sfence_build``
     - sfence.vma for ASID 5 while its first iterations are being built,
       with a new page of other immediates, so a hit on an old entry is a
       mismatch; ASID 7 must hit on its first block after each sfence.vma.
       Only ASID 5 is mispredicted, because the blocks that a mispredicted
       ASID 7 iteration leaves in its window can take the window's three
       ways and evict the entry that is checked
   * - ``uoc_xlate_key``
     - the same VA in ASID 0, translated to a changed copy of its page and
       untranslated, alternating; both must come from the cache and neither
       may hit the other's entries
   * - ``uoc_empty_block``
     - a loop whose only taken target is a block ``[15..15]`` (R3); the
       straddler after it must come from the cache
   * - ``uoc_straddle_snoop``
     - snoops with new bytes of the line that holds a cached straddler's
       first halfword, for a sequential straddler and one behind a block
       ``[15..15]``
   * - ``uoc_tail_miss``
     - loop H, M, T in lines of their own, M skipped in most iterations and
       snooped out every 500 cycles (R1, R4): CNT_UOC_BUILDS stays within
       the keys taken plus, per snoop, the keys of M's line, and H and T
       come from the cache
   * - ``uoc_alternate``
     - a cached block and a legacy-only block alternating (R2); the second
       is kept off the cache by an armed address on the second halfword of
       one of its instructions, which matches no instruction
   * - ``uoc_ten_uops``
     - one window of ten micro-ops per iteration at full rate (R9), printing
       micro-ops per cycle
   * - ``uoc_hundred_windows``
     - a loop of 100 windows of six micro-ops (R10); at least 95 windows
       must come from the cache
   * - ``uoc_snoop_cached``
     - snoops with new bytes of lines whose micro-ops came from the cache
       within 100 cycles (R6); every other snoop finds an upset in every tag
       of its set (R12)
   * - ``uoc_evict_parity``
     - a cached line evicted by four lines of its set, a snoop with new
       bytes while it is absent, its refill, an upset in the first tag read
       after the refill, and a second snoop with new bytes 0 to 6 cycles
       after that read
   * - ``uoc_snoop_rewrite``
     - a loop of four lines (``rewrite.S``) with a li form
       (``addi``/``xori``/``ori rd, x0, imm``) in every window and one
       straddling each line end, so that its operation lies in the line
       before its block. Forty snoops, each of a line whose li forms came
       from the cache within 100 cycles, rewrite every li form whose first
       halfword the line holds into the next of the three forms. They give
       rd the same value, so the commit order holds, and the micro-op shows
       another operation. Every micro-op taken at a li form must show the
       form L2 holds, checked before the model's comparison, and rewritten
       straddlers must come from the cache
   * - ``uoc_evict_fused``
     - a loop whose fused ``lui``/``addi`` pair is cached, then four lines of
       its instruction cache set. A snoop with new bytes of the pair's line
       (even rounds) or of the last conflict line (odd rounds) is sent 0 to
       8 cycles after the L2 request of the last conflict line, whose fill
       evicts the pair's line. The refill's first tag read (even rounds) or
       data read (odd rounds) of the set fails parity. Eight rounds, and an
       eviction notice of the set must come while a snoop is open

Rename is held from the snoop request to its ack in the snoop tests with new
bytes, so that every micro-op taken after the ack must carry the new bytes.

Directed tests of prefixes, replacement and the line buffer
-----------------------------------------------------------

These run the program ``prefix.S`` (dv/harness/prefix.cc) with the cache on.
Each case is a loop in windows of its own, and the walk decides its
branches by a rule per branch. A test that needs a prediction the program
cannot give plants it: the harness's predictor ends a chosen correct block
taken at a chosen halfword, and the block after it takes the wrong path
until rename redirects. Each test also checks that its case happened (the
counts it prints), so that a run that never reached the case fails.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``prefix_loop_exit``
     - a body ``[0..9]`` taken seven passes in eight and an exit block
       ``[0..15]`` with a dangling halfword (R17); the exit block must come
       from the cache, and then the body in at least 80% of its passes
   * - ``prefix_fence_stale``
     - eight rounds of fence.i, each followed by a prediction taken at the
       loop window's dangling halfword 15 (R18); the block not taken must
       come from the cache again after the stale block, and the straddler
       from the cache at least 100 times
   * - ``prefix_pair_first``
     - every fifth pass planted taken at the end of the first instruction of
       a cached lui/addi pair; that block misses, the lui comes alone from
       the legacy path and never from the cache, and CNT_UOC_NO_CUT is not 0
   * - ``prefix_nop_end``
     - every fifth pass planted taken at the end of a 32-bit nop that the
       entry eliminates; the ``NOP`` micro-op never comes from the cache, and
       CNT_UOC_NO_CUT is not 0
   * - ``prefix_one_line``
     - a three-line block ``[0..15]`` and its five-micro-op prefix
       ``[0..5]``, each half the passes; with no misprediction CNT_UOC_LINES
       must equal the lines that hold the micro-ops delivered from the cache
   * - ``replace_in_flight``
     - phases of 400 passes of ``[0..9]``, then the same with ``[0..15]``
       every third pass, so the longer block's build replaces the entry
       while the short block streams from it; in half the phases a snoop
       with new bytes of the loop's line follows the longer block by 1 to
       12 cycles
   * - ``replace_sfence``
     - the same phases, with sfence.vma of ASID 0 (the loop runs
       untranslated) 2 to 16 cycles after the longer block is taken, and a
       rename redirect after each
   * - ``prefix_bkpt_pair``
     - BKPT0 armed on the second instruction of a pair inside ``[0..15]``
       while the prefix ``[0..2]`` keeps hitting; the first instruction
       comes alone and no armed block comes from the cache
   * - ``prefix_straddle_end``
     - a prefix ``[0..6]`` hit, then the whole block with its dangling
       halfword, then the straddler's block, all from the cache in
       consecutive blocks at least 50 times
   * - ``buffer_rewrite``
     - a two-window loop cached and buffered, then eight rounds that
       alternate a snoop with new bytes (rename held, so reads queue) and
       fence.i with new bytes; the loop must come from the cache again after
       each round
   * - ``buffer_one_bank``
     - three one-line entries in windows of one set parity at full rate,
       printing micro-ops per cycle; CNT_UOC_BANK_READS must stay below a
       tenth of CNT_UOC_LINES, because the line buffer holds all three
       lines

Directed tests of the two-block fetch
-------------------------------------

These run the program ``pairs.S`` with the micro-op cache off, except
``pair_rotated_loop`` and ``uoc_stale_carry``. Each case is a loop placed
with ``.org`` so that its blocks fall where the pair rule puts them (one PA
line, or opposite PA bits 6 and 5), and the harness maps VA to PA keeping
the page offset. A monitor reads ``mon_fetch_o``, ``mon_fetch_seq_o`` and
``mon_fetch_pair_o`` before each clock edge and fails the run on:

- a pair that is not two consecutive blocks, holds a block whose translation
  faults, or lies in two lines that share a set parity or a data bank;
- a block taken into I1 and delivered from the micro-op cache;
- a block that delivers more micro-ops than the model gives it.

A run without the pair port, or in which a wanted pair entered I1 fewer
than three times, fails, since a case that never paired proves nothing.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``pair_window``
     - two blocks of one window (a forward jump inside it); such a pair is
       one bank read, so at most one data row may be read in its I1 cycle
   * - ``pair_line_halves``
     - the two windows of one line
   * - ``pair_line_cross``
     - a fall-through from the upper window of one line into the next line,
       and a jump between two lower windows of the same set parity that must
       never pair
   * - ``pair_page_cross``
     - a fall-through across a 4 KiB page in ASID 1, whose two pages are not
       neighbours in PA
   * - ``pair_replay_older``, ``pair_replay_younger``
     - a pair whose older (younger) block's set also holds two other lines of
       the loop, so its way prediction is always wrong. The block's data row
       must be read in two ways within eight cycles of the pair entering I1
       in at least three pairs, which shows the replay
   * - ``pair_double_miss``
     - a redirect point on the last filler instruction before the pair,
       every second pass; the predictor stops after that block, both lines
       are snooped out, and rename's redirect after the acks brings the pair
       in with both lines absent and every credit free; over 12 rounds the
       older line must reach L2 first, both lines must be refetched in at
       least 6, and the pair must enter I1 with both lines absent at least
       once
   * - ``pair_parity_younger``
     - one flipped bit in the younger block's data row (bank PA bit 5, row
       set) of every way read within eight cycles of the pair entering I1,
       eight times, since the first read may be of a mispredicted way; the
       parity counter, ERRINFO and a refetch of the line must follow
   * - ``pair_snoop``
     - a snoop with new bytes of the older or the younger line, sent 0 to 2
       cycles after the pair enters I1; it must resync before its ack, and at
       least two snoops of each line must be taken within two cycles of the
       pair's I1 cycle
   * - ``pair_fence_i``
     - a fence.i over new bytes 0 to 2 cycles after a pair enters I1; at
       least two must be taken within two cycles of the pair's I1 cycle
   * - ``pair_redirect``
     - a redirect 1 to 12 cycles after a pair enters I1, three times at each
       offset, with planted mispredictions besides
   * - ``pair_straddle``
     - a straddler between the windows of a pair, in one line and across a
       line. The loop pairs its first two windows with the straddler in one
       line. Every second pass retires the instruction after that straddler
       as a redirect point, so fetch restarts at the next instruction with
       the fetch buffer empty and that block heads the legacy issue queue
       with the block behind it, which carries the second straddler in from
       the next line. Both pairs must enter I1 at least three times, and the
       second straddler must be taken exactly once from the younger block of
       at least three of those pairs
   * - ``pair_empty_block``
     - a block ``[15..15]`` as the younger and as the older block of a pair
   * - ``pair_tight_loop``
     - the tight loop of R15, ``[0..9]`` taken to halfword 0 of its own
       window above a dangling first halfword at halfword 15, paired with
       itself
   * - ``pair_rotated_loop``
     - the rotated loop of R16 with the cache on, entered through its jump;
       at least 90% of its micro-ops must come from the cache (the filter
       needs two legacy fetches per block, against some two thousand
       iterations), and no block may be delivered twice
   * - ``uoc_stale_carry``
     - design review C1, cache on and FILTER_EN clear: a cache hit that
       leaves a dangling halfword, whose next block waits in front of U1 on
       a held ITLB lookup while a snoop of another line of the set meets an
       upset tag in every way and so drops the hit's line; the next block
       then goes to the legacy path and must not be built from the stale
       pointer (``inclusion_a``, ``stale_carry_never_built_a``), and every
       other round snoops the hit's line with a new straddler

Silence after a fetch fault
---------------------------

These tests run the program ``faults.S`` (dv/harness/faults.cc) with the
cache on, in ASID 5 with translation on. CTRL is written as UOC_EN and
GATE_EN before the redirect that enters ASID 5, so every legacy block is a
build candidate. The loop page (VA 0x500000) and the miss page (VA
0x501000) hold only 32-bit ``addi``, and the predictor cuts them into the
blocks that the test's trace gives.

A loop of A (0x500000 [0..15], not taken) and B (0x500020 [0..15], taken to
A) runs 60 passes, and its blocks must come from the cache in the last
pass. Rename then redirects to A, which now ends at halfword 7, taken to C
(0x501040 [0..3]) on a line never fetched, and C is taken to B. Rename is
always ready.

C faults. Rename stays ready for 600 cycles before it traps and redirects to
C, and the harness's check fails the run on any micro-op offered or taken in
that time. The stretch is kept below the watchdog's LIMIT of 1,024 cycles,
so no resync is expected in it, although the rule would allow one. After
the trap C's line is fetched again without an error, and the loop runs 40
more passes, which must include micro-ops from the cache. A run also fails
when the FTQ took no block behind C before C's fault reached rename,
because such a case holds nothing back.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``fault_silence_fill``
     - L2 answers C's miss with an error on the first beat
   * - ``fault_silence_page``, ``fault_silence_access``
     - C's page gives a page fault or an access fault in the ITLB, and the
       handler maps it before the trap's redirect
   * - ``fault_silence_switches``
     - the loop also holds E (0x500080 [0..15]), and behind C come B (a
       hit), D (0x501100 [0..3], on another line never fetched) and E (a
       hit); the error is on the second beat
   * - ``fault_silence_pair``
     - C is taken to the other window of its line (0x501060 [0..3]), which
       must enter I1 with C (``mon_fetch_pair_o``), and then to F (0x501200
       [0..15], a third new line), so the blocks right behind the fault are
       legacy

Each test also runs on the 8 by 4 micro-op cache (``-uc8x4``).

Random fill errors
~~~~~~~~~~~~~~~~~~

``--fill-error-rate P`` gives a block an error on one beat of its line's
fill, with probability P, when that block will send the next request of
the line. The line must be absent from the instruction cache as far as the
harness can tell, no request, fill or snoop of it may be open, and no older
block since the last flush may lie in it. The model then expects an access
fault for the block. A flush drops the error while L2 has not taken its
request. Random snoops leave a line with an error alone, because a snoop
that poisons the fill voids the error.

``mix-crc32-fault-uoc`` (cache on) and ``mix-sort-fault`` (cache off) run
at P = 0.5 with a snoop every 50 cycles on average, so that lines the
snoops drop are fetched again often. Each run fails when no fill error
reaches rename on the correct path.

Control settings
----------------

These tests change CTRL and FILTER through the register port while a loop
runs, and run the program ``control.S``. A register write takes effect from
the next block looked up, so a test judges only blocks that the FTQ takes
after the write's response, and reads counters only once the blocks looked
up before it have drained (400 cycles later).

The reuse filter tests pass over a region of four windows, each pass behind
a spacer loop of 100 iterations. The spacer holds an armed address on the
second halfword of an instruction, so it is legacy-only and never occupies
the build buffer, and every build finishes before the next pass. Rename
stalls but nothing is mispredicted, so every block taken is delivered once.
The specification does not give the filter's hash, so two windows can share
a bit. The programs keep the keys fetched between filter clears to a handful
to make that unlikely, and a failure of ``uoc_filter_on`` should first be
checked for it.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``uoc_force_legacy``
     - a loop of three lines with FORCE_LEGACY set from reset, then cleared
       and set again for four rounds: no block taken after the write while
       it is set comes from the cache, CNT_UOC_HITS stays still, and every
       round reaches the cache again once it is cleared
   * - ``uoc_enable_toggle``
     - the same with UOC_EN cleared and set again; CNT_UOC_BUILDS also stays
       still while it is clear, and the stream is checked throughout
   * - ``uoc_filter_on``
     - one-shot windows, then the region in six passes: CNT_UOC_BUILDS is 0
       at the first pass, the second pass comes from the legacy path, and
       every later pass from the cache
   * - ``uoc_filter_off``
     - the same with FILTER_EN clear: something is built before the first
       pass, and every pass after the first comes from the cache
   * - ``uoc_filter_interval``
     - INTERVAL written as 16 with reserved bits set (it must read back 16),
       so the filter is cleared between passes and the first five passes
       come from the legacy path; then INTERVAL 4096, and the last of ten
       passes must come from the cache
   * - ``uoc_flush_build``
     - FILTER_EN clear. A snoop drops ring_x's entry, so its next fetch must
       be legacy. One to seven cycles after rename takes its last micro-op
       (the build is complete and usually still waits for its slot), a
       redirect or a resync from a snoop of another retained line flushes
       the front end. The predictor then pauses 100 cycles, and ring_x must
       hit on its next fetch because a complete build survives a flush.
       Sixteen rounds, half of each (see below)

The build buffer holds one block, and a block that passes while another
block's build waits for its slot is not built. In ``uoc_flush_build`` the
snoop of ring_x's line used to come while ring_x was being delivered, and
its resync restarted the predictor inside ring_x. The rest of ring_x then
came as a block of another key, which was built in its place, and its build
was still waiting when the next whole ring_x passed, so that ring_x was
never built before the flush. The test therefore holds the predictor and
lets the front end drain before each snoop of ring_x's line, so that the
resync restarts on a block boundary, and it arms the flush only when
ring_x's first and last micro-ops came from one legacy block.

Gating, wake and watchdog
-------------------------

These tests run the program ``power.S``. Its hot block branches back to
itself a scheduled number of times and then falls through to an exit block
in the next line. The exit holds an armed address on the second halfword of
an instruction, so it is legacy-only and every exit is a micro-op cache miss
at U1. The top level has simulation-only monitor outputs (``mon_*_o``, left
out under ``SYNTHESIS``) that show the blocks U1 sends to each path, the
blocks the instruction cache takes into I1, and the gated, forced and trip
state. The harness keeps the idle timer from them as the specification
defines it and times every miss from its U1 cycle to its I1 cycle. The wake
bound is 4 cycles for every miss, and 1 + WAKE_CYCLES for a miss that wakes
a gated path.

.. list-table::
   :header-rows: 1

   * - test
     - case
   * - ``power_miss_bound``
     - for WAKE_CYCLES 0 to 3 in turn, hit runs of 1 to 600 iterations, each
       ended by the exit, with unrelated snoops now and then; every miss is
       timed and classed as not gated, gated below saturation or saturated,
       and each class must occur for each WAKE_CYCLES
   * - ``power_long_streak``
     - hit runs of 1,500 to 4,000 iterations, far beyond the idle timer's
       range, with SLEEP_AFTER 255 and then 16 and WAKE_CYCLES 3; at least
       four wakes must come with the timer saturated
   * - ``counter_wrap``
     - hit runs of 2,500 to 6,000 iterations with SLEEP_AFTER 255 and
       rename stalled 30% of cycles. More than 768 cycles into a gated run
       GATE_EN is cleared and set again, and with the idle timer saturated
       the path must gate again within 32 cycles of the second write's
       response (at least four times). CNT_CYCLES, read every 4,096 cycles
       up to past 2^17, must rise by exactly the cycles between its reads.
       On a scratch copy whose idle timer wrapped at 256 the test failed,
       gating again only after 993 cycles.
   * - ``power_fill_sleep``
     - R7: the exit's line is snooped out and a planted misprediction sends a
       wrong-path block into it with an L2 latency of 140. Rename redirects
       before the fill returns, so the legacy path is empty while the hot
       loop hits past SLEEP_AFTER 4. The path must never be gated with a fill
       open, and the next exit must read the installed line without a new L2
       request. Twelve rounds
   * - ``power_watchdog``
     - LIMIT 24 and FORCE 6 against an L2 latency of 200, with the exit's
       line snooped out before each exit, so trips come during a fill and
       while hit blocks wait behind the missing exit. CNT_WDOG_TRIPS must
       equal the trips seen, no block may hit while forced, forced legacy
       mode must last exactly FORCE legacy blocks after the trip's resync,
       and a hit must follow it
   * - ``power_wdog_redirect``
     - the ``power_watchdog`` setting, with rename redirecting to the oldest
       instruction not taken in the cycle of one trip in three and in the
       cycle after the next. The redirect cancels the trip's resync request,
       so no resync may come after it within LIMIT cycles of the trip, while
       the third trip must resync. CNT_WDOG_TRIPS must count every trip, and
       the FORCE blocks after a redirect must go to the legacy path. Snoops
       wait while a trip is checked, and a trip that meets an open snoop is
       not checked
   * - ``power_gating_stream``
     - the loop kernel of ``power.S`` run twice from reset with the same
       trace and seed, with GATE_EN set and clear: the blocks taken and the
       correct-path streams must be equal, CNT_GATED_CYCLES above 0 in the
       first run and 0 in the second. Rename stalls vary the timing, but
       nothing is mispredicted (see below)
   * - ``power_registers``
     - POWER and WDOG read at their defaults, written with reserved bits set
       and read back, a write to STATUS refused; then every 17th cycle a
       STATUS read while the loop runs with exits that trip the watchdog.
       Its gated and forced bits must equal the monitor's in the cycle the
       read was taken, and each of the three fields must be seen set
   * - ``power_uoc_bank_legacy``
     - the hot loop with UOC_EN clear, then eight rounds forced to the legacy
       path and freed. With UOC_EN clear the micro-op cache data banks must
       never be clocked and nothing may be built. While forced, the banks may
       be clocked in at most three cycles for each build or abort, and the
       first round must build. The first cache block of every free phase must
       be a cold hit (sent while the banks were gated) on the hot block,
       built while forced
   * - ``power_uoc_bank_wake``
     - the loop kernel with 3% planted mispredictions and rename stalled 30%
       of cycles, forced to the legacy path and freed at random intervals.
       At least 40 cold hits must occur and at least 40 must be delivered
       from the cache as the first block after legacy micro-ops
   * - ``power_uoc_bank_duty``
     - the loop kernel, or a kernel given with ``--commits``; prints the
       share of legacy-mode and stream-mode cycles in which the banks are
       clocked
   * - ``power_uoc_bank_off``
     - the loop of ``bankoff.S`` at 0x130000, one window ``[0..15]`` taken to
       itself, streamed from the cache for 200 blocks in a row. The
       predictor stops, the front end drains, STATUS must read stream mode,
       and CTRL is written with GATE_EN alone. With no further block the
       banks must be gated and STATUS [0] clear within the bound below, and
       stay so through 2,000 idle cycles (STATUS read every 50) and the
       legacy blocks after them
   * - ``power_uoc_bank_off_reads``
     - the same loop with rename held for 12 to 52 cycles, so that hits wait
       to be read, then the predictor stopped, UOC_EN cleared and rename let
       go 0 to 20 cycles after the response. In each of six rounds micro-ops
       from the cache must be taken after the response. The banks and
       STATUS are judged through a 400-cycle idle stretch, and no block
       taken after the response may come from the cache
   * - ``power_uoc_bank_off_on``
     - UOC_EN cleared and set again 1 to 12 cycles after the response, with
       the predictor stopped, in 24 rounds that alternate a clear with blocks
       in flight and one after the front end has drained. The first block
       taken after the second response must hit, and the banks are judged
       wherever the bound falls before that response
   * - ``power_uoc_bank_off_carry``
     - a loop whose head ``[0..15]`` ends on the first halfword of a ``lui``.
       The head is held alone in the FTQ and must come from the cache, UOC_EN
       is cleared 0 to 3 cycles after its first micro-op is taken, and the
       predictor sends the next block 0 or 8 cycles after the response, so
       that block goes to the legacy path with carry-in. In each of eight
       rounds the straddler must be the first micro-op of that block, come
       from the legacy path and be delivered once. The banks are judged as
       above, and UOC_EN is set again after 12 legacy passes

The stream is a function of the blocks taken, so ``power_gating_stream``
compares two runs only when they take the same blocks. Planted
mispredictions are drawn from the random stream that also paces rename, L2
and the ITLB, so once gating shifts the timing the two runs plant different
ones. A misprediction that ends a block between a lui and its addi
legitimately delivers the two unfused, and rename's redirect then starts a
block at the addi. Each run still matched the model. The test therefore
plants none and checks that both runs took the same blocks.

The three ``power_uoc_bank`` tests watch the data banks' clock enable
(``mon_uoc_data_en_o``) and U1's sends. A block sent to the micro-op cache
must find the banks clocked in the next cycle, and stream mode must keep
them clocked. The monitor follows stream mode from U1's sends, and ends it
when a CTRL write that clears UOC_EN or sets FORCE_LEGACY is taken, or when
the watchdog forces legacy mode.

The four ``power_uoc_bank_off`` tests use the same monitor and run
``bankoff.S``. With UOC_EN clear the banks must stay gated once the reads of
the last hits are done, and the specification gives no delay for this. A
hit's lines are read before rename can take its micro-ops, so we count from
the later of the cycle in which rename takes the last micro-op from the
cache and the response of the CTRL write, from which the write is in force.
From 4 cycles after that point the banks must be gated in each cycle, and
STATUS reads taken must show [0] clear, until UOC_EN is set again. The path
controller needs one cycle to leave stream mode and the enable one more to
follow it, as it follows a send. We allow the 4 cycles that the
specification gives a wake of the legacy path, which leaves two cycles for a
setting that is registered on its way.

Every run also checks the watchdog from the ports. A trip needs LIMIT
cycles in which rename is ready and takes nothing, so the harness counts
such cycles and CNT_WDOG_TRIPS must not exceed the trips they allow. With
the cache off the idle timer never counts, so CNT_GATED_CYCLES and the
gated bit of STATUS must read 0 unless SLEEP_AFTER is 0.

Protocol model cases
--------------------

Each counterexample of the protocol models (doc/protocol_models.rst) maps to
a test. Those whose unit is built are covered as follows.

.. list-table::
   :header-rows: 1

   * - model fault
     - covered by
   * - R8, fill owed after reset
     - ``reset_traffic``
   * - R8, ack owed after reset
     - ``reset_traffic``
   * - R12, snoop skips a failing tag
     - ``snoop_tag_parity``
   * - late eviction notice
     - assertion in ``tk_icache``
   * - early re-issue of a poisoned miss
     - ``snoop_miss``
   * - poisoned fill forwarded, fence.i without poison
     - ``fence_i``
   * - FTQ compare before the invalidation
     - ``snoop_queued``

The cases of the build model, and R7 of the message model, belong to the
micro-op cache and the path controller:

.. list-table::
   :header-rows: 1

   * - model fault
     - covered by
   * - the H, M, T loop
     - ``uoc_tail_miss``
   * - sfence.vma swept around the commit
     - ``uoc_sfence_build``, at one offset per round
   * - the straddler's second pointer
     - ``uoc_straddle_snoop``, ``uoc_snoop_rewrite``
   * - a parity invalidation while the block is at D2
     - ``uoc_evict_parity`` and the ``-snoop-uoc`` kernels, by random timing
       only
   * - a fill outstanding when the idle timer reaches SLEEP_AFTER
     - ``power_fill_sleep``
   * - the tag written before its data, a victim read by a lookup in
       flight
     - no directed test, only the random runs of ``test-uop-cache``

Coverage
--------

``make coverage`` measures line and branch coverage of ``rtl/`` and reports
every cover point (the ``TK_COVER`` properties) by name. It builds the
top-level harness, the aligner testbench and the micro-op cache testbench at
its shipped size (32x8) once each with Verilator's ``--coverage-line`` and
``--coverage-user``, and runs on them the runs of ``make test``: every
top-level run but the seven parameter builds, the aligner tests, and the
micro-op cache tests with their pinned runs at 32x8. The run lists are
those of dv/tests.mk and the unit fragments. Each run writes its own counts,
``verilator_coverage`` merges them and ``dv/coverage/report.py`` reports
them by unit.

Verilator counts a block of statements as one line point and each side of
an ``if`` or ``?:`` as one branch point. We count a source line as hit when
a point that holds it was hit, and merge the points of one line across the
builds and instances. Only files under ``rtl/`` count, not the RAM models.

The targets are 90% of lines and 90% of branches, with every cover point
hit or excluded. The target fails below either figure, on a missed cover
point, on a run that fails (its counts would be missing), and on an
exclusion that matches no point.

``make coverage SEED=11`` gave these figures (source lines and branch
sides hit, of those counted):

=====================  ===============  ===============
unit                   lines            branches
=====================  ===============  ===============
FTQ                    271 of 271       68 of 68
instruction cache      473 of 475       182 of 182
aligner                208 of 208       88 of 88
decoder                525 of 526       159 of 160
micro-op cache         924 of 927       268 of 271
path controller        206 of 208       72 of 72
micro-op queue         120 of 120       42 of 42
registers              129 of 129       20 of 20
top level              75 of 77         23 of 24
RAM and gate wrappers  3 of 3           2 of 2
``rtl/``               2,934 of 2,944   924 of 929
                       (99.7%)          (99.5%)
=====================  ===============  ===============

Of the 85 cover points, 82 were hit and three are excluded.

Exclusions are listed in ``dv/coverage/exclusions.tsv``, each with its
reason. A row names a file glob and a cover point, a source text or a
branch side, never a line number, so it survives lines moving and files
being split within the glob. A row that matches nothing fails the report,
and is then rewritten or removed. Three cover points and one branch side
are excluded:

.. list-table::
   :header-rows: 1

   * - point
     - reason
   * - ``tk_icache.first_fetch_beats_snoop``
     - not reached, and believed unreachable from reading the RTL. A snoop
       turns urgent after waiting three cycles for the tag slot, and while
       the path is gated or waking no fetch or fill holds the slot.
   * - ``tk_uop_cache_build.CoverWriteStall``
     - unreachable, because the data banks take a build write in every
       cycle out of reset
   * - ``tk_uop_cache_tags.CoverCommitCancelled``
     - not reached. The build aborts on every notice, sfence.vma or
       fence.i that meets it before its commit, so the tags never see a
       commit whose ways were all invalidated. ``notice_sweep`` puts a
       notice at every delay up to 63 cycles and did not reach it.
   * - the else side of ``if (MAX_LINES > 2)`` in ``tk_uop_cache_tags``
     - MAX_LINES is 3 in every build

The points not hit are listed in ``build/coverage/missed.txt``. They are the
``default`` arms of four state or operation cases (``tk_decode_slot``,
``tk_icache_fence``, ``tk_icache_snoop`` and ``tk_path_power``), the
breakpoint side of a partial micro-op's exception in ``tk_decode_slot`` (a
partial instruction that carries an armed breakpoint), one side of an
inclusion check of ``tk_frontend`` that runs only in simulation, and three
branch sides of the micro-op cache build and tags. None is excluded, because
the targets are met without it, and a test of a partial instruction with a
breakpoint is not written yet.

Formal proofs
-------------

``make formal`` runs SymbiYosys proofs on single units of the front end,
built from the shipped RTL with smaller parameters: a micro-op cache of 4
sets by 2 ways (``UC_SETS_P`` 4, ``UC_WAYS_P`` 2), a queue of 12 entries
(``UQ_ENTRIES`` 12, the least the queue allows) and an FTQ of 4 blocks
(``FTQ_ENTRIES`` 4, 2 for inclusion), which the harnesses model as a limit
on the blocks in flight. The instruction cache's size is a package
constant, not a parameter, so no proof instantiates the cache. The
inclusion proof keeps one tracked way of it, and the others abstract I1.

Each proof is a harness module in ``dv/formal`` that instantiates the
unit, drives every other input freely within the assumptions listed below
and checks immediate assertions, since the proofs read the design through
Yosys's ``read_slang``. The design is read with ``SYNTHESIS`` defined, and
the clock gate cell is modelled as a gate that always passes the clock, so
a read of a gated bank is not seen by the proofs. The power tests above
cover the gates. The proofs run two at a time under one time limit
(``FORMAL_JOBS`` and ``FORMAL_TIMEOUT`` in ``dv/formal/formal.mk``), and
the target fails on any proof that does not pass, times out or is
undecided.

Every property is also written as a concurrent assertion in
``dv/formal/fv_frontend_bind.sv``, which is bound into ``tk_frontend`` in
every build of the top-level harness, so it runs in all ``test-top`` runs.
There the specimens are every pair of micro-ops rename takes in turn, runs
of eliminated nops in front of a pair (one at a time), and every block with
an armed address.

Method
~~~~~~

We follow two references. From "Formal Verification of Macro-op Cache for
Arm Cortex-A77, and its Successor CPU" we take the colored specimens of its
sections "Macro-op Cache Ordering Checker", "Macro-op Fusion with Nop
Elimination: Ordering Check", "Breakpoint Check" and "Coherence Checking
Between Instr Cache and Macro-op cache", the reduced cache of "Reduce Number
of Tracked Sets in Caches" and the initial-value abstraction of "IVAs –
Initial Value Abstractions". From the formal verification tutorial
"Jumping the Hurdles" we take the specimen values of its section "Specimen
values", the counter abstraction of "Your own counter abstractions", the
cut points of "Simplify using Cutpoints (stop-at)", the helper invariants
of "Other techniques", the sanity covers of "Code review" and the argument
for a bounded depth of "Confidence (or not) in bounded proofs".

- Colors. Where the harness makes the micro-ops (queue, write order), the
  micro-op of the first specimen instruction carries 1 in ``imm[1:0]``, that
  of the second 2, and every other micro-op 0. Where the unit makes them
  (decoder), the specimens are known by PC.
- Specimen choice. Which block instance holds a specimen is chosen freely
  in the cycle U1 takes it, once between flushes, so one proof covers every
  block. A flush drops the specimens.
- Initial-value abstraction. The specimen PCs, the pair's register, the
  armed choice, the tracked instruction cache way and whether that way holds
  a line at the start are registers with no reset whose next value is their
  own. Each starts with any value and keeps it, so one proof covers every
  value. Storage that the RTL does not reset (queue entries, data rows)
  starts with any contents.
- Counter abstraction. The FTQ is reduced to a count of blocks in flight
  (at most ``FTQ_ENTRIES``) and the two paths to FIFOs of sequence numbers.
  In the fair task of the write order every wait of the environment is a
  counter with an assumed limit (``FAIR_WAIT``, 0 in ``make formal``): the
  queue's room, the wake of I1, the take of an offered I1 slot, a group
  once a block is ready, and the groups a block takes. The queue's fair
  task has rename ready in every cycle.
- Cut points. The inclusion proof frees the outputs of the data banks, line
  buffer and packer (``u_data``) and of the reuse filter (``u_filter``), so
  pins, bank readiness, line counts and filter bits take any value.
- Covers. The decoder and inclusion proofs each have a cover task, which
  shows that the checked case is reached within the proof's depth.
- Helper invariants. The queue and write-order proofs assert the units'
  own bookkeeping (pointers, occupancy, which blocks sit where) beside the
  properties, which lets k-induction close.
- Small values. In the inclusion proof, keys, ASIDs and instruction cache
  set numbers take a few values only (16 windows, 2 ASIDs, 4 sets), and in
  the decoder proof every PC lies in one 64-byte line, since both units
  only compare or pass these on.

Properties and results
~~~~~~~~~~~~~~~~~~~~~~

The times are wall clock, as ``make formal`` printed them in the final
``.ci/run``, with eight proofs running at once (``FORMAL_JOBS=8``).
Together they add up to 1,032 s.

.. list-table::
   :header-rows: 1

   * - property
     - assertions
     - proof
     - engine
     - result
     - time
   * - ordering of two addresses
     - ``write_order_a``
     - ``write_order-safe``
     - k-induction (smtbmc, yices)
     - unbounded, induction depth 3
     - 53 s
   * -
     - ``queue_order_a``
     - ``queue-safe``
     - k-induction (smtbmc, yices)
     - unbounded, induction depth 3
     - 28 s
   * - ordering across a fused pair with an eliminated nop
     - ``fused_order_a``, ``fused_count_a``, ``fused_hidden_a``, ``fused_once_a``
     - ``fusion-safe``
     - BMC (abc bmc3)
     - bounded, depth 10
     - 130 s
   * -
     - ``pair_after_first_c``, ``pair_with_first_c`` (covers)
     - ``fusion-cover``
     - smtbmc, bitwuzla
     - reached within depth 10
     - 20 s
   * - breakpoint pair, never from the micro-op cache
     - ``bkpt_never_cached_a``
     - ``write_order-safe``
     - k-induction (smtbmc, yices)
     - unbounded, induction depth 3
     - (above)
   * - breakpoint pair, earlier instruction delivered
     - ``first_written_bound_a`` (24 cycles), ``queue_bound_a``
     - ``write_order-fair``, ``queue-fair``
     - PDR (abc pdr), k-induction (smtbmc, yices)
     - unbounded, in a prompt environment (see below)
     - 19 s, 17 s
   * - no deadlock between the paths
     - ``owner_progress_a``, ``owner_progress_uoc_a``
     - ``write_order-safe``
     - k-induction (smtbmc, yices)
     - unbounded, induction depth 3
     - (above)
   * - nothing written after a fetch fault until a flush
     - ``fault_stops_a``
     - ``write_order-safe``
     - k-induction (smtbmc, yices)
     - unbounded, induction depth 3
     - (above)
   * - inclusion
     - ``inclusion_hit_a``, ``inclusion_tags_a``
     - ``inclusion-safe``
     - BMC (smtbmc, bitwuzla)
     - bounded, depth 19
     - 466 s
   * -
     - ``evicted_under_entry_c`` (cover)
     - ``inclusion-cover``
     - smtbmc, bitwuzla
     - reached at step 15, within depth 17
     - 299 s
   * - nothing lost or duplicated
     - ``accepted_written_a``, ``written_once_a``, ``queue_once_a``, ``queue_written_a``
     - ``write_order-safe``, ``queue-safe``
     - k-induction (smtbmc, yices)
     - unbounded, induction depth 3
     - (above)
   * - delivery within a bound
     - ``queue_bound_a`` (5 cycles from the write)
     - ``queue-fair``
     - k-induction (smtbmc, yices)
     - unbounded, induction depth 3
     - (above)

What each proof covers
~~~~~~~~~~~~~~~~~~~~~~

- Ordering of two addresses is proved in two parts. ``write_order-safe``
  covers the path controller (U1 path choice, legacy issue queue, path
  table and write order) with the FTQ, the micro-op cache tags, I1 and both
  paths abstracted: two colored specimens are written into the queue in
  program order whichever paths their blocks take. ``queue-safe`` covers
  the queue: colored micro-ops leave it in write order. The aligner,
  decoder, packer and data banks are left out and are assumed to keep each
  path's own order.
- The fused pair is proved on the decoder alone. A first instruction, a
  canonical nop, and a lui/addi pair on one register follow each other in
  one block. The pair must leave the decoder after the first instruction as
  one ``LI`` micro-op of length 8 and count 3, the nop and the addi never on
  their own, and each once. The aligner is abstracted to its slot rules.
  The write order and queue then keep the pair's place, by the ordering
  proofs. The proof is bounded to depth 10. The specimen slots can be split
  over at most three groups, and with no stall the last of them leaves the
  decoder by step 5. The cover task reaches such a case at step 4. Beyond the
  depth only stalls are left, and a stall holds the decoder's state.
- The breakpoint pair covers the write order: the armed specimen's block is
  legacy-only, as the FTQ marks a block with an armed address, and its
  micro-op is never written from the micro-op cache (``bkpt_never_cached_a``).
  That the earlier specimen is eventually delivered is proved as a bound:
  it is written within 24 cycles of U1 (``first_written_bound_a``,
  ``write_order-fair``) and then taken by rename within 5 cycles
  (``queue-fair``). The bound holds only in an environment that answers at
  once: the queue has room in every cycle, I1 is allowed and takes every
  offered block, each path offers a group in every cycle it holds a block,
  every group ends a block and a group is held until taken. The fair task
  assumes the invariants that the safe task proves, because it only narrows
  that task's environment. With waits of up to three cycles PDR did not
  finish (a run with a 128-cycle bound was stopped after 32 minutes), nor
  with waits of one cycle and a 64-cycle bound (stopped after 5 minutes).
  For slower paths eventual delivery therefore rests on ``owner_progress_a``
  (the path holding the oldest unwritten block is never held off by the
  other path) and the queue's bound. A page-fault or access-fault micro-op
  ends the stream until a flush (``fault_stops_a``), so the two progress
  properties hold until such a write, and the fair task's decoder writes
  none.
  The FTQ's breakpoint compare is left out.
- Inclusion covers ``tk_uop_cache`` (tags with their serve compares and way
  plan, build with its in-flight table, start and buffer) with the
  instruction cache reduced to one tracked way and its eviction notices,
  fence.i and fills driven freely under the rules below. The blocks that
  stage P takes are driven too, with a free carry-in, since the check on the
  tags only keeps blocks out of the build. Only the block's own line pointer
  is checked. The straddler's previous-line pointer is left free, so its
  half of inclusion rests on ``inclusion_a`` in simulation. The proof is bounded to depth 19, and an entry on the
  tracked way can first be valid at step 15 (the cover task reaches an
  eviction notice under such an entry there), so it covers the first four
  cycles of an entry's life only. The last step alone took about two
  minutes, and each further one takes longer.
- Nothing lost or duplicated: a group the write order accepts is written in
  the same cycle, each specimen is written once, and the queue gives each
  written specimen to rename exactly once. Loss inside a path (aligner,
  decoder, packer) is left out.
- Delivery within a bound: with rename ready in every cycle, the queue gives
  a written micro-op to rename within 5 cycles (``queue-fair``).

Assumptions
~~~~~~~~~~~

Each rule comes from doc/interface.rst or doc/microarchitecture.rst.

- Everywhere: reset in the first cycle only. No valid input during reset.
- Queue: writes contiguous from slot 0. The first specimen is written no
  later than the second (in an earlier cycle or slot), each once between
  flushes. Fair task: rename always ready.
- Write order: U1 sees consecutive sequence numbers and never a block
  ``FTQ_ENTRIES`` or more past the oldest unwritten one. After a flush the
  next number is at most ``FTQ_ENTRIES`` ahead and the first block is not
  sequential. I1 takes contiguously from slot 0 and only what is offered.
  Each path answers its blocks in order, a group holds at most two blocks
  of consecutive numbers, and a block never ends before its specimen
  micro-op. The armed specimen's block is legacy-only. The write order's
  room and the build slot request are free.
- Decoder: the aligner's slot rules (contiguous, held while not taken,
  consecutive blocks, a pair whole in one group and one block with clean
  halves, the fifth slot only for a pair's second half). Every slot's PC
  lies in the specimens' 64-byte line, and other instructions are drawn from
  representatives (both canonical nops, ``add``, an illegal word, and
  lui/addi pairs).
- Micro-op cache: U1 sends hits ahead of legacy blocks in sequence order,
  reads only hits with room, each with its block's end, grants the build
  slot only on request and in a cycle without blocks, and keeps at most
  ``FTQ_ENTRIES`` legacy blocks in flight. A window leaves the instruction
  cache at least 3 cycles after U1. Stage P takes up to two blocks per cycle
  in order, none before the cycle its window leaves, and the decoder's group
  for a block comes at least 3 cycles after P, one block per group. A notice
  names at least one way. The tracked way is filled only when empty, and a
  window names it only when it held its line in that cycle or the one
  before, or is being filled. Keys use 16 windows and 2 ASIDs, and pointers
  4 instruction cache sets. ``FTQ_ENTRIES`` is 2 here.

Internal names
~~~~~~~~~~~~~~

The harnesses connect to unit ports, and read these registers for the
helper invariants and one inclusion check. They must be checked again when
the units change.

- ``tk_uop_queue``: ``head_q``, ``tail_q``, ``occupancy_q``, ``space_q``,
  ``present_q``, ``entry_q``, ``window_q``.
- ``tk_path_ctrl``: ``next_seq_q``, ``path_q``, ``legacy_valid_q``,
  ``legacy_entry_q``.
- ``tk_uop_cache``: ``u_tags.valid_q``, ``u_tags.way_q[set][way].ptr``,
  and the instances ``u_data`` and ``u_filter`` whose outputs are cut.
- ``tk_frontend`` (bound checker): ``flush``, ``ftq_pending``,
  ``read_valid``, ``present``, ``lookup_info``, ``bkpt``, ``slot_valid``,
  ``slot``, ``slot_ready``, ``dec_valid``, ``dec_uop``, ``dec_ready``,
  ``pack_valid``, ``pack_uop_valid``, ``pack_uop``, ``pack_ready``,
  ``wr_valid``, ``wr_uop`` and ``u_icache.u_state.valid_q``. These still
  held when the tags and build were split, and the checker passed in
  ``kernel-crc32-uoc``.

Cases not covered yet
---------------------

- First lines of a set spread over both banks, with a loop of 160 windows.

Known weaknesses
----------------

- Random fill errors fall only on lines that the harness knows to be
  absent, so a line evicted by replacement or by a parity error is fetched
  again without one, and no random snoop meets a fill with an error.
- The unit testbench cannot tell the line buffer's clear by fence.i apart
  from the clear by a build write. fence.i also removes every entry, and a
  row is read again only after a build has written it. Only the bank-read
  count after the rebuild shows it.
- At the top level the harness cannot see the cycle in which a replacing
  build writes. ``replace_in_flight`` and ``replace_sfence`` show only that
  the short block streamed from the cache within 30 cycles after the longer
  block went to the legacy path, and the stream check shows that no wrong
  micro-op came of it. The unit tests ``replace_read_in_flight`` and
  ``replace_invalidated`` hold the read and the grant to fix the order.
- A prefix and the entry that replaces it deliver the same micro-ops when
  both were built from the same bytes, so a read that took the new line
  would pass. The unit tests that need to see this move the line to a way
  whose bytes changed before the replacing build.
- The generation monitor takes an entry's tags from the last entry seen
  becoming valid with the same key. If a stale entry stayed valid beside a
  newer one with the same key, which the duplicate check forbids, a hit on
  the stale one would be checked against the newer tags and go unseen.
- The monitor tags an entry with its block's window. A build that took
  micro-ops from bytes other than its block's window would be tagged
  wrongly, and only the rewriting tests (``uoc_snoop_rewrite``,
  ``uoc_straddle_snoop``, ``uoc_snoop_cached``, ``uoc_evict_parity``,
  ``uoc_evict_fused``, ``smc-patch``) compare such micro-ops with new
  bytes.
- Random snoops do not change the line's bytes, so the model comparison
  cannot see a stale micro-op in the kernel and mix runs, and only the
  generation monitor checks them there.
- The 64-bit wrap of the counters is not tested. The counters are
  read-only, a write to one gives an error and has no effect, and they
  restart at zero only on reset, so a wrap needs 2^64 cycles.
  ``counter_wrap`` checks only the carries of CNT_CYCLES out of its low 16
  bits, and the saturation of the idle timer.
- The instruction cache data reads are seen by the names that the
  specification gives its arrays (``g_way[N]`` and ``u_data``). A macro of
  another unit with the same names would be counted with them.
