Design review
=============

The plan was reviewed before any RTL by reading only the requirements and
the plan. Each row below is a case that broke the plan, the fix that was
taken, and the test or run that shows the fix. A second reading of the plan
later found cases S1 to S5. Rows R13 to R16 come from the review of the
change to two blocks per cycle on the legacy path. Rows C1 to C4 come from a
review of the changes made while the micro-op cache was built (the dangling
halfword held in the tag flops, the taken flag, data banks without parity). Rows whose unit is not
built yet say so, and their tests are in the test plan for that unit. Rows C5
to C9 come from breaking down where the micro-ops that the legacy path
delivers with the micro-op cache on come from, first on the crc32, collatz,
strings, sort and memcpy kernels and then on all ten (see "Micro-op cache
figures" below). Rows whose fix is not built say so. Rows C10 and C11
come from pipelining the micro-op cache tags for the clock. Rows R17 to
R21 come from the review of the change that keys micro-op cache entries
without their end and serves blocks by prefix. Rows C12 and C13 are faults
of the fault and gating rules found by test cases written from the
specification.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Loop H, M, T with M missing in stream. T is fetched on legacy after
       M, passes the filter and is built a second time while its entry is
       valid, so U1 matches two entries.
     - data corruption
     - The build compares its key with the set's tags and drops a duplicate.
     - ``make test`` case ``uoc_tail_miss`` (builds bounded by the keys)
   * - R2
     - A cached and B not. A(k+1) hits and runs ahead while B(k+1) waits on
       legacy behind B(k). Each path waits for the other.
     - hang
     - Blocks carry their FTQ index and the queue takes writes only from the
       path that holds the oldest unwritten block.
     - ``make test`` case ``uoc_alternate``
   * - R3
     - A taken branch lands on a 32-bit instruction at halfword 15. The block
       ``[15..15]`` owns no micro-op, is never released and the FTQ fills.
     - hang
     - An entry is released when a micro-op of a younger block is taken. A
       block with no micro-op is legal on both paths.
     - ``make test`` cases ``empty_block`` and ``uoc_empty_block``
   * - R4
     - Builds finish while lookups are in flight and are dropped every
       iteration, so the hit rate stays near 80%.
     - target miss
     - A finished build waits for a write slot that the path controller
       grants within a bound.
     - ``make test`` cases ``uoc_tail_miss`` and ``uoc_flush_build`` (a
       complete build survives a redirect or resync), and the share printed
       for every kernel
   * - R5
     - A 10-micro-op loop across a window boundary gives two blocks per
       iteration and only 5.0 micro-ops per cycle.
     - target miss
     - Two blocks per cycle from the predictor, two lookups and two line reads
       per cycle.
     - ``make test`` runs ``upc-crc32`` and the other ``upc`` runs
   * - R6
     - A window at stage P points at a way that a parity refill moved. Its
       entry survives a later snoop of the new way and delivers old bytes.
     - data corruption
     - Legacy blocks carry their pointer and ASID to the build buffer, and
       every invalidation marks matching blocks in flight not to be built.
     - ``make test`` cases ``uoc_snoop_cached``, ``uoc_evict_parity`` and
       ``uoc_sfence_build``; ``make model`` checks the rule and
       ``make model-faults`` finds it broken
   * - R7
     - The data RAMs are gated with a fill outstanding, so the tag is written
       and the data is not.
     - data corruption
     - Gate only with no fill outstanding; enables rise for every fill write.
     - ``make test`` case ``power_fill_sleep``; ``make model`` checks the
       rule and ``make model-faults`` finds it broken
   * - R8
     - Reset with a fill outstanding and a snoop unacked. L2 waits for the
       ack forever and the old fill lands under a new request.
     - hang, data corruption
     - L2 abandons every open transaction when the front end resets.
     - ``make test`` case ``reset_traffic``; ``make model`` and
       ``make model-faults``
   * - R9
     - A 12-input packer holding 4 cannot take a 10-micro-op window and
       delivers 5.0 per cycle.
     - target miss
     - The packer takes lines one at a time or holds 18.
     - ``make test`` case ``uoc_ten_uops`` (micro-ops per cycle printed)
   * - R10
     - A 64-entry window filter evicts each key of a 100-window loop before
       its second fetch, so nothing is built.
     - target miss
     - 512 one-bit entries hashed on ASID, window and start, cleared after a
       programmable interval.
     - ``make test`` cases ``uoc_hundred_windows``, ``uoc_filter_on``,
       ``uoc_filter_off`` and ``uoc_filter_interval``
   * - R11
     - U1 compare, controller logic and clock-gate enable in one cycle nearly
       fill the clock period.
     - timing failure
     - The FTQ presents its two oldest blocks from registers; the miss is
       registered before the enables rise.
     - ``make test`` cases ``power_miss_bound`` and ``power_long_streak``
       (1 + WAKE_CYCLES cycles, at most 4); ``make synth`` still fails
       other paths behind U1 (README known issues)
   * - R12
     - An upset in the tag of the way holding L hides L from a snoop, which
       acks while an entry still points at that way.
     - data corruption
     - A snoop treats every way of its set with a tag parity error as a hit.
     - ``make test`` cases ``snoop_tag_parity`` and ``uoc_snoop_cached``;
       ``make model`` and ``make model-faults``
   * - S1
     - M-mode firmware at the VA of a user loop hits the user's micro-op
       cache entries, because the key lacks the translation mode.
     - data corruption
     - The translation enable rides with the ASID, in the entry key and in
       the rule for reusing a translation.
     - ``make test`` cases ``context_switch`` and ``uoc_xlate_key``
   * - S2
     - A fault micro-op at a straddler's PC does not say which of its two
       pages faulted, so the OS may fix the wrong page forever.
     - hang
     - Fault micro-ops carry ``exc_high`` when the straddler's second
       halfword faulted.
     - ``make test`` case ``straddle_fault``
   * - S3
     - A stale taken prediction inside a 32-bit instruction drops it every
       time. Rename sees nothing to redirect on and the FTQ fills.
     - hang
     - The incomplete instruction is delivered as a partial micro-op at its
       PC, so rename redirects.
     - ``make test`` case ``partial_taken``
   * - S4
     - A breakpoint armed while pairs sit in the FTQ and queue is missed by
       them, and the write has no defined point in the stream.
     - wrong delivery
     - A breakpoint write resyncs and responds after the resync.
     - ``make test`` case ``bkpt_write``
   * - S5
     - First lines of a set all go to one bank, so a set holds four one-line
       entries, not eight, and a 160-window loop misses.
     - target miss
     - The bank follows the way; a first line prefers its parity bank and
       reads that meet in one bank are serialized.
     - ``make test-uop-cache`` bank tests; no top-level 160-window run yet
   * - R13
     - A 6-instruction and a 1-instruction block of one loop arrive as a pair,
       but a decode group holds two blocks, so 3.5 per cycle.
     - target miss
     - An instruction queue at P; X takes five from its head whatever blocks
       they belong to.
     - ``make test-aligner`` tests ``groups_across_blocks``,
       ``groups_across_blocks_stalls`` and the ``throughput_`` loops
       (6 + 1 and 2 + 3 + 3 blocks); ``make test`` legacy IPC per kernel
   * - R14
     - The same loop with its window boundary on a line boundary pairs
       nothing.
     - target miss
     - Tags banked by set parity and data by half line, so every
       fall-through into the next line pairs.
     - ``make test`` cases ``pair_line_cross``, ``pair_line_halves`` and
       ``pair_straddle`` (which reaches its across-line pair through a
       redirect, because the pair forms only with two free credits)
   * - R15
     - A tight loop taken to halfword 0 of its own window, with a dangling
       32-bit first half at halfword 15 after it, gives the second block of a
       pair a false carry.
     - data corruption
     - The second block's carry-in is set only when the first is not taken
       and ends on a dangling first halfword.
     - ``make test-aligner`` tests ``carry_tight_loop`` and
       ``carry_into_pair``; ``make test`` case ``pair_tight_loop``
   * - R16
     - In a rotated loop every legacy pair is (Q, P), and P, the taken target
       the probe checks, is never probed or is delivered twice.
     - duplicated micro-ops, target miss
     - Every block passes U1 before its path is chosen, and only blocks that
       U1 sent to the legacy path form pairs.
     - ``make test`` case ``pair_rotated_loop`` (the pair monitor fails a
       run in which a block taken into I1 is delivered from the micro-op
       cache)
   * - R17
     - A loop body ``[0..9]`` is cached. The loop's exit block ``[0..15]``
       ends on a dangling halfword, passes the filter and replaces the body's
       entry with one that carries out. Under the rule that a taken block
       never hits a carry-out entry, the body then misses on every pass.
     - target miss
     - The exclusion applies only when the taken block ends at the entry's
       end. One predicate (an entry serves a block) decides every lookup,
       the check at the aligner and the check before allocation.
     - ``make test`` case ``prefix_loop_exit`` and ``make test-uop-cache``
       test ``prefix_carry_out``
   * - R18
     - After fence.i a stale taken prediction ends at the dangling halfword
       15 of a window. Its block is built with no carry-out, and the block
       not taken later hits that entry and loses the straddler.
     - data corruption
     - A taken block whose end is not the end of an instruction is never
       built.
     - ``make test`` case ``prefix_fence_stale`` and ``make test-uop-cache``
       tests ``taken_inside_after_fence_i`` and ``no_cut_pair_first``
   * - R19
     - Few instructions have equivalent encodings, so a missed eviction
       notice can pass the rewrite check when the new bytes decode like the
       old, and the second inclusion pointer (the straddler's line) goes
       untested.
     - missed data corruption
     - A generation monitor bound into the testbench, and a snoop program
       with a rewritable instruction in every window.
     - the generation monitor in every ``make test`` run, and the cases
       ``uoc_snoop_rewrite`` and ``uoc_evict_fused`` (doc/test_plan.rst,
       "Stale delivery" and "Planted faults")
   * - R20
     - The targets would rest on stimulus chosen after the results were
       seen.
     - measurement
     - Target runs with a branch predictor's wrong paths, measured on the
       tree before the change, per loss class, beside the stress runs.
     - the ``kernel-NAME-target`` and ``kernel-NAME-target-uoc`` runs of
       ``make test``, measured before and after the change (see "Micro-op
       cache figures")
   * - R21
     - collatz's loop of 1 + 4 micro-ops in two blocks cannot pass 5.0
       micro-ops per cycle at two blocks per cycle.
     - target miss
     - Listed as a known issue. No third lookup per cycle is added. The
       ``upc-collatz`` figure (5.52 after the change) is the average over
       every hit run of 32 cycles or more, so it passes 5.5 although this
       loop alone cannot. It is not a figure of the loop.
     - ``make test`` run ``upc-collatz``
   * - C1
     - Entry A (not taken, dangling halfword in line L) hits and U1 holds its
       halfword and L's pointer. Before the next block B reaches U1, L is
       evicted and refilled with another line. B goes to the legacy path
       with the stale pointer and is built pointing at a way that no longer
       holds L, so a later snoop of L misses B's entry.
     - data corruption
     - U1's carry register has a not-to-build bit, set by every eviction
       notice naming its pointer, by fence.i and by every sfence.vma of its
       ASID or of all ASIDs. B carries it into its in-flight row, so B is
       never built.
     - assertion ``stale_carry_never_built_a`` in ``tk_frontend`` (follows
       the notices apart from the path controller and checks every commit),
       with cover ``stale_carry_sent_c``
   * - C2
     - When block 0 goes to the legacy path, block 1 waits, and one block per
       cycle issues to I1, so the legacy path stays at one block per cycle.
     - target miss (3.6)
     - The legacy path at two blocks per cycle, with R13 to R16. U1 sends
       two legacy blocks per cycle, except a taken target that still owes
       its probe, which waits a cycle.
     - ``make test`` legacy IPC per kernel and the ``pair_`` cases
   * - C3
     - An upset in a micro-op cache data row delivers a wrong micro-op on
       every hit, and nothing records it.
     - data corruption (single-event upset)
     - Parity per micro-op beside each bank, checked at U3, with invalidation
       of the entry and a resync. Not built: the specification states that
       the banks carry no parity, and the harness injects upsets only into
       the instruction cache (README known issues).
     - none
   * - C4
     - The specification keeps a taken block off an entry with a dangling
       halfword, but the microarchitecture's hit rule left that out, so the
       partial marker could be lost.
     - data corruption
     - The hit rule states the exception; the RTL follows the specification.
     - ``make test-uop-cache`` test ``taken_flag_key`` and ``make test`` case
       ``uoc_empty_block``
   * - C5
     - A loop body of two lines and the loop's exit block share one window.
       The exit block is fetched once per pass, passes the filter and is
       built. Three ways per window hold only one two-line entry, so the
       build evicts the loop body, which is built again on the next pass.
       Wrong-path blocks after planted mispredictions do the same. On the
       kernels 19% to 33% of all micro-ops were misses on entries evicted
       this way, and almost no entry was evicted by another window.
     - target miss (85%, 80%)
     - A used mark per way, set when a hit on the entry is taken and cleared
       for a new entry. Allocation never takes a marked entry of the build's
       own window, and prefers unmarked entries of other windows. A build
       that cannot fit its window without a marked entry is dropped and
       clears its set's marks, so an entry that stops hitting is a victim at
       the next build of its window, while a window with more hot lines than
       three ways keeps its residents instead of exchanging them. Dropping
       the build from every full set instead failed ``make test-uop-cache``
       test ``build_then_hit`` at 4 sets by 2 ways, which expects a build to
       evict another window's entry. With the marks the share rose on every
       kernel (crc32 49.0% to 60.9%, memcpy 63.8% to 82.5%, ``make test``
       before the two-block legacy path). ``make test`` case
       ``uoc_snoop_cached`` then delivered old bytes after a snoop at some
       seeds. The cause was the FTQ's snoop compare, which skipped retained
       blocks whose translation had not returned, and it passes at seeds 1 to
       12 since that compare was mended. The window budget of
       ``min(3, WAYS)`` ways is now the larger cause. With the marks a
       window that needs four or five lines keeps three and refuses the
       rest at every build. A budget of six ways raised the share on every
       kernel in a trial (crc32 56.1% to 85.1%), but the requirements allow
       at most three ways per window, so it is not built.
     - ``make test`` case ``uoc_snoop_cached`` at seeds 1 to 12, then the
       share and data-read figures of every kernel
   * - C6
     - In legacy mode a fall-through block whose entry is valid is not
       probed, goes to the legacy path and is built again, only to be
       dropped as a duplicate in its write slot. The single build buffer is
       busy meanwhile and passes over blocks that are not cached (the largest
       cause of blocks never built on every kernel measured). Without
       planted mispredictions this locks a loop out of the cache for good.
       In the reference loops of fusion and nops the first block is a taken
       target that is never built, because every pass the buffer is holding
       the duplicate of a later block of the loop (0x10080 in fusion, 0x10040
       in nops) when it arrives. The blocks of that loop behind its head give
       35.2% of fusion's micro-ops and 14.5% of nops' in the runs without
       mispredictions.
     - target miss (85%)
     - Built with the prefix key. Every legacy block that stage P takes is
       checked against the tags with the carry-in P found, and a block that
       an entry serves is never a build candidate (doc/microarchitecture.rst,
       "Build"). Entries are keyed without their end, so a loop's blocks
       that end at a cut of a longer entry hit it. Earlier trials, before
       the specification changed: block 0's key compare at U1 also reports
       a valid entry with the same key for either carry-in, and such a
       legacy block is treated as not seen by the reuse filter. The specification makes
       every legacy block whose filter bit was set a build candidate, and
       ``make test-uop-cache`` test ``random_filter`` failed on a build that
       its model expected, so the rule would change in the specification
       first. Tried again with the filter left as it is: a legacy block that
       U1 did not probe and whose key has a valid entry for either carry-in
       is not a build candidate. Without planted mispredictions the loops
       are cached again (fusion 61.5% to 98.2%, nops 79.8% to 96.4%) and
       ``upc-nops`` gives 6.00, but the share of the kernel runs moved by
       -4.0 to +0.1 points (nops 77.3% to 73.3%), so matching either carry-in
       is too coarse as it stands.
     - ``make test-top`` runs ``upc-nops`` and ``upc-fusion``, and the
       assertion ``StartNeverServed``
   * - C7
     - In legacy mode only taken targets are probed. After one block of a
       loop misses, the blocks behind it stay on the legacy path until the
       back edge, although their entries are valid (4% to 14% of all
       micro-ops on the ten kernels). Probing them as U1 does today is
       unsafe because their carry-in depends on the legacy block before
       them, which U1 has not decoded.
     - target miss (85%)
     - Not built. Proposed: probe such a block with carry-in clear, mark its
       read request as assumed, and have the decoder's done report of the
       block before it say whether that block left a dangling halfword. The
       write order accepts the cached block's group only after that report,
       so a wrong assumption is found before any of its micro-ops is
       written. It then refuses the group and requests a resync, which
       restarts at the straddler's PC. It changes the aligner's done report,
       the write order and the resync sources, and the specification, which
       looks up a block in legacy mode only when it is not sequential.
       Measured on a scratch copy that probed such a block only where its
       carry-in was clear (taken from the testbench, so no resync was
       needed), the share moved by -1.0 to +3.0 points (crc32 56.1% to
       58.7%, nops 77.3% to 80.3%, saxpy 77.1% to 76.1%, fusion 80.0% to
       79.1%), which does not pay for the change. Probing with carry-in
       clear and no check delivered wrong micro-ops on crc32, memcpy,
       strings, matmul and collatz, where a straddler was lost.
     - needs a test with a straddler at the end of a legacy window ahead of
       a cached block, in stream and legacy mode
   * - C8
     - crc32's table loop is a one-line entry and a two-line entry in
       consecutive windows. Its three lines per iteration sit two in one bank
       and one in the other, so reads in block order pair only two of every
       three lines and the loop streams at one iteration in two cycles
       (5.0 micro-ops per cycle). The five hit runs that ``upc-crc32``
       measures (5.12) include this loop. The other 660 hit runs of the
       program last under 16 cycles, and 641 of all 665 runs end at a block
       of ``crc32_bitwise``'s loop (0x10028) or of the table-building loop
       (0x100a8), whose windows need five and four lines and keep three
       (C5).
     - target miss (5.5)
     - The specification now lets two lines of one bank be read in one
       cycle when one of them is buffered, and the data banks keep the last
       four lines read in a line buffer tagged by set and way, which a
       build write to the row clears. The loop's three lines are then read
       from the buffer two per cycle, and ``upc-crc32`` rose from 5.12 to
       5.99 (``make test-top``, seed 11).
     - ``make test-top`` run ``upc-crc32``. The ``make test-uop-cache``
       test ``bank_same_serialize`` still expects the old serialization
       and fails until its model follows the new rule
   * - C9
     - collatz's hot loop is two blocks of one and four micro-ops. The
       predictor port and U1 take two blocks per cycle, so the loop streams
       at one iteration and five micro-ops per cycle at best. Most hit runs
       end at block 0x10024, whose window holds more lines than three ways
       (C5). Its even path is two one-line entries of window 0x10020, whose
       first lines prefer the same bank and are read one per cycle.
     - target miss (5.5)
     - None within the specification, whose predictor port carries two
       blocks per cycle. A window budget of four ways gave 5.28. Six ways
       gave 3.90, because the even path then streams as well, at one line
       per cycle. Balancing a window's first lines across the banks mended
       that (5.59) but slowed saxpy and matmul (see "Micro-op cache
       figures").
     - ``make test`` run ``upc-collatz``
   * - C10
     - The allocation plan missed the clock by 2.5 ns, so it was split into
       two registered stages and the slot's tag write was registered too.
       The plan then sees the set as it stood two cycles before the slot. An
       invalidation in between can remove the duplicate the plan found, or
       free a way while the plan evicts a live entry, and the write's victims
       stay valid for a cycle after the slot.
     - data corruption
     - The plan is marked stale when an invalidation removes a way of its
       set, and the build lowers its slot request until a fresh plan has
       passed both stages. The victims are hidden from lookups in the cycle
       before their valid bits clear.
     - ``make test-uop-cache`` random runs, whose model expects a build to
       complete whenever its set has room
   * - C11
     - A read that U1 sends after the plan's first stage can pin a way the
       plan chose, and the build would then overwrite a line that the read
       still has to fetch.
     - data corruption
     - The build lowers its slot request while a queued read pins a planned
       way, and U1 sends no read in the granted cycle, so the queue holds
       every read that can meet the plan. It also lowers the request while
       the plan evicts an entry hit since the first stage, which the plan
       would have kept, because without this the share fell on fusion from
       80.0% to 76.6%.
     - ``make test-uop-cache`` random runs (assertions ``AllocNotPinned``
       and ``write_not_pinned_a``)
   * - C12
     - A is cached, and A is taken to C, whose line was never fetched, and
       C is taken to B, which is cached. U1 sends C to the legacy path and
       B to the micro-op cache before C's fill returns with an error. C's
       access fault is written, its done report hands the queue to the
       micro-op cache path, and B's micro-ops follow in the next cycle with
       no redirect.
     - wrong stream
     - The write order holds both paths from the cycle after a page-fault
       or access-fault micro-op is written until the next flush, whatever
       the number of path switches behind it.
     - ``make test`` runs ``test-fault_silence_fill`` and
       ``test-fault_silence_switches`` at both cache sizes and
       ``mix-crc32-fault-uoc``; assertion ``NothingAfterFault``; proof
       ``write_order-safe`` (``fault_stops_a``)
   * - C13
     - A one-window loop streams from the micro-op cache, then CTRL is
       written with GATE_EN alone and the predictor sends nothing. The mode
       changed only when U1 took a block, so STATUS read 3 and the data
       banks stayed clocked until the next legacy block.
     - power
     - Stream mode ends in the cycle after UOC_EN is cleared or legacy mode
       is forced. The mode flop that drives the dangling halfword's handoff
       still follows the last block taken, so the next sequential legacy
       block takes the halfword.
     - ``make test`` runs ``test-power_uoc_bank_off``,
       ``test-power_uoc_bank_off_on`` and ``test-power_uoc_bank_off_carry``
       at both cache sizes; assertion ``uoc_data_off_when_disallowed_a``

Micro-op cache figures
----------------------

We broke the micro-op cache figures of ``make test SEED=11`` down on this
tree to find why the data-read reduction fell with the two-block legacy
path, why nops has no hit run of 32 cycles, and what raises the share. The
kernel runs were repeated with ``--figures``, which attributes every legacy
micro-op to the block it belongs to and records what ends each hit run, and
``dv/harness/targets.sh`` prints those lines when a log holds them. Trials
of RTL changes ran on scratch copies of the tree and are not built. The
figures were measured on commit 0b6bff3, before the FTQ and aligner changes
that followed it. With those changes ``make harness-runs`` gives the same
figures to within 0.5 points (crc32 56.6% and 34%).

A legacy block is sorted by how it reached the legacy path.

- *Unprobed* blocks are sequential blocks behind a legacy block, which U1
  does not look up in legacy mode.
- *Missed* blocks were looked up (in stream mode, or as a taken target or
  the first block after a flush) and missed.
- Either kind is *cached* when an earlier block with the same key was
  delivered from the micro-op cache in the same run, so its entry was
  evicted, invalidated or is still valid but was not probed. Otherwise it
  is *cold*, which means it was never built or was built and never hit.

Data reads
~~~~~~~~~~

The cache-off run now counts a pair of blocks in one window as one bank
read (doc/interface.rst, ``CNT_IC_DATA_READS``), where the tree before the
two-block legacy path counted one read per block. A scratch copy of this
tree that counts one read per block read at I1 gives the third column. The
tree before the two-block path (commit 9683f0f) is in the fourth column,
and the same tree with this tree's used marks in the fifth, since the marks
were measured before the two-block path but landed after it.

.. list-table::
   :header-rows: 1

   * - kernel
     - this tree
     - one read per block
     - 9683f0f
     - 9683f0f with the marks
     - this tree, no mispredictions
   * - collatz
     - 39%
     - 43%
     - 35%
     - 44%
     - 81%
   * - compressed
     - 55%
     - 55%
     - 29%
     - 62%
     - 98%
   * - crc32
     - 35%
     - 39%
     - 34%
     - 34%
     - 83%
   * - fusion
     - 53%
     - 53%
     - 57%
     - 59%
     - 70%
   * - matmul
     - 46%
     - 47%
     - 48%
     - 50%
     - 91%
   * - memcpy
     - 47%
     - 51%
     - 43%
     - 56%
     - 95%
   * - nops
     - 50%
     - 52%
     - 35%
     - 49%
     - 81%
   * - saxpy
     - 48%
     - 50%
     - 42%
     - 50%
     - 87%
   * - sort
     - 47%
     - 52%
     - 46%
     - 52%
     - 95%
   * - strings
     - 36%
     - 37%
     - 32%
     - 34%
     - 70%

On these runs crc32 did not fall (34% on both older trees, 35% now), but it
would read 39% under the old rule, so the rule hides a gain of about four
points.
Collatz fell from 44% to 39%, and the rule accounts for four of the five
points. Fusion fell from 59% to 53%, and the rule for none of it. Its
cache-on run reads 7,373 rows where the older tree with the marks read
6,607, and its cache-off run 15,670 where it read 16,088. Without planted
mispredictions fusion reads 2,912 rows with the cache on against 130 on
the older tree, because the C reference loop at its end is never built on
this tree (C6). Keeping unprobed cached blocks out of the build buffer
raises fusion's reduction to 56% (see the trials below), which leaves about
three points to the cache-off run's fewer reads and to the wrong paths.

Most reads of the cache-on run come from the planted mispredictions, and
they are made in the cache-off run as well. Every wrong path starts at a
random halfword within 1 KiB of the block or anywhere in the program, so
its blocks rarely match a cached key and are read on the legacy path until
the redirect. With mispredictions the cache-on run makes 2.1 to 3.8 bank
reads per legacy block that it delivers, against 1.4 in the cache-off run.
On crc32 8,330 of the 9,943 cache-on reads (84%) go away when nothing is
mispredicted, so the reduction could not pass 45% on that run even with
every correct-path block cached. The last column gives the same runs with
``--mispredict 0``. The 80% target is within reach of the cache only
without planted mispredictions, or with wrong paths that stay in hot code.

Hit runs
~~~~~~~~

In ``upc-nops`` every hit run ends at a legacy block, and none at a
redirect, a resync or a snoop (the run has none). A cycle in which rename
takes nothing does not end a run. 292 of the 308 runs end
at block 0x110ee (``skip``), the target of the branch that is taken every
other pass. Window 0x110e0 needs four one-line entries (the ``run_end``
block for both branch outcomes, ``skip`` and the jump's target), and the
window budget keeps three. The used marks keep the three that hit, so
``skip`` is refused at every build and counted in ``CNT_UOC_ABORTS``. With
a window budget of four ways ``upc-nops`` gives one hit run of 3,803 cycles
at 5.62 micro-ops per cycle.

On 9683f0f, with or without the marks, the one hit run of ``upc-nops``
(2,355 cycles at 6.00) was the C reference loop at the end of the program,
not the nops loop, whose window already lacked a way for ``skip``. On this
tree that loop is never built (C6), so no run is left. The two-block legacy
path took it away, not the marks. Keeping unprobed cached blocks out of the
build buffer brings it back (2,339 cycles at 6.00).

In ``upc-crc32`` and ``upc-collatz`` the runs end the same way, at blocks
of windows that need more than three lines (C8, C9).

Share
~~~~~

Wrong-path micro-ops count in the share, and the planted mispredictions go
to cold code. On the kernel runs 7.2% (compressed) to 16.4% (collatz) of
all micro-ops are wrong-path micro-ops from the legacy path, so collatz
(16.4%) and matmul (15.2%) cannot reach 85% unless wrong-path blocks hit as
well.

The table gives the share of all micro-ops that each source delivered on
the legacy path, from the ``kernel-NAME-uoc`` runs.

.. list-table::
   :header-rows: 1

   * - kernel
     - share
     - unprobed cached
     - unprobed cold
     - missed cached
     - missed cold
   * - collatz
     - 51.0%
     - 5.3%
     - 7.2%
     - 23.8%
     - 12.7%
   * - compressed
     - 79.4%
     - 4.3%
     - 4.5%
     - 2.9%
     - 8.9%
   * - crc32
     - 56.1%
     - 5.2%
     - 3.3%
     - 26.0%
     - 9.4%
   * - fusion
     - 80.0%
     - 4.2%
     - 5.4%
     - 1.4%
     - 9.0%
   * - matmul
     - 64.5%
     - 6.2%
     - 7.5%
     - 8.6%
     - 13.2%
   * - memcpy
     - 82.6%
     - 4.9%
     - 3.2%
     - 2.8%
     - 6.5%
   * - nops
     - 77.3%
     - 5.6%
     - 5.3%
     - 2.7%
     - 9.1%
   * - saxpy
     - 77.1%
     - 6.3%
     - 4.3%
     - 4.8%
     - 7.6%
   * - sort
     - 77.1%
     - 5.3%
     - 4.0%
     - 6.1%
     - 7.4%
   * - strings
     - 52.4%
     - 14.1%
     - 7.3%
     - 17.3%
     - 8.8%

The missed cached micro-ops of crc32, collatz and strings are entries that
the window budget turned out (C5). We tried these changes on scratch copies
of the RTL.

- *Budget 4* and *budget 6* let the entries of one window use four or six
  ways, with the used marks unchanged.
- *Balanced banks* adds to budget 6 that an entry's first line prefers the
  bank holding fewer first lines of its window's entries. A tie keeps the
  set parity.
- *C7* probes a sequential block 0 in legacy mode when its carry-in is
  clear, which the testbench supplies (row C7).
- *No duplicate builds* keeps a legacy block that U1 did not probe, and
  whose key has a valid entry for either carry-in, from being a build
  candidate (row C6). The last column combines it with budget 6.

Every run of the table passed. Each cell gives the share, the reduction in
data reads and the micro-ops per cycle, from ``kernel-NAME``,
``kernel-NAME-uoc`` and ``upc-NAME``.

.. list-table::
   :header-rows: 1

   * - kernel
     - this tree
     - budget 4
     - budget 6
     - budget 6, balanced banks
     - C7
     - no duplicate builds
     - budget 6, no duplicate builds
   * - collatz
     - 51.0%, 39%, 5.09
     - 64.3%, 44%, 5.28
     - 78.8%, 55%, 3.90
     - 78.2%, 54%, 5.59
     - 52.0%, 39%, 5.09
     - 49.0%, 38%, 5.11
     - 79.3%, 56%, 3.90
   * - compressed
     - 79.4%, 55%, 5.99
     - 80.9%, 58%, 5.99
     - 83.2%, 58%, 5.99
     - 83.9%, 60%, 5.99
     - 81.7%, 56%, 5.99
     - 79.6%, 52%, 5.99
     - 83.6%, 56%, 5.99
   * - crc32
     - 56.1%, 35%, 5.12
     - 77.6%, 45%, 5.51
     - 85.1%, 47%, 5.70
     - 87.0%, 53%, 5.70
     - 58.7%, 36%, 5.12
     - 55.6%, 33%, 5.12
     - 85.8%, 51%, 5.70
   * - fusion
     - 80.0%, 53%, 5.63
     - 79.9%, 51%, 5.63
     - 80.6%, 54%, 5.63
     - 83.0%, 58%, 5.63
     - 79.1%, 53%, 5.63
     - 80.1%, 56%, 5.76
     - 82.6%, 54%, 5.76
   * - matmul
     - 64.5%, 46%, 5.98
     - 74.7%, 52%, 5.94
     - 79.3%, 53%, 5.94
     - 79.5%, 53%, 4.38
     - 66.1%, 50%, 5.98
     - 64.5%, 49%, 5.98
     - 79.6%, 56%, 5.94
   * - memcpy
     - 82.6%, 47%, 5.55
     - 85.4%, 50%, 5.55
     - 87.7%, 52%, 5.55
     - 87.1%, 51%, 5.55
     - 84.8%, 50%, 5.55
     - 81.4%, 47%, 5.65
     - 88.6%, 55%, 5.65
   * - nops
     - 77.3%, 50%, none
     - 81.1%, 56%, 5.62
     - 81.6%, 56%, 5.62
     - 82.5%, 55%, 5.84
     - 80.3%, 55%, none
     - 73.3%, 45%, 6.00
     - 80.6%, 52%, 5.76
   * - saxpy
     - 77.1%, 48%, 5.99
     - 79.4%, 50%, 5.99
     - 82.0%, 53%, 6.00
     - 80.2%, 49%, 5.21
     - 76.1%, 47%, 5.99
     - 76.9%, 49%, 5.99
     - 81.9%, 52%, 6.00
   * - sort
     - 77.1%, 47%, 5.97
     - 81.3%, 50%, 5.98
     - 86.2%, 57%, 5.98
     - 85.0%, 56%, 5.71
     - 79.7%, 50%, 5.97
     - 77.7%, 46%, 5.97
     - 84.7%, 52%, 5.98
   * - strings
     - 52.4%, 36%, 5.91
     - 60.9%, 39%, 5.72
     - 72.1%, 45%, 5.92
     - 73.7%, 48%, 5.92
     - 51.9%, 37%, 5.91
     - 51.1%, 36%, 5.81
     - 74.1%, 46%, 5.77

The window budget gives the largest gain, but the requirements allow at
most three ways per window, so budgets 4 and 6 only show what that limit
costs. Neither can be built. No variant raises every figure. Budget 4 lowers the
micro-ops per cycle of strings (5.91 to 5.72) and matmul (5.98 to 5.94), and
budget 6 those of collatz (5.09 to 3.90), because loops that were on the
legacy path become hit runs at a lower rate. On collatz it is the even
path, whose two one-line entries read one bank each pass. Balancing the
banks mends collatz (5.59) but costs saxpy (5.21) and matmul (4.38), which
we did not trace. The first-line bank rule needs more work before the
budget could be raised.

The two changes together reach the share and data-read targets on every
kernel when nothing is mispredicted. With ``--mispredict 0`` and the other
kernel flags, budget 6 with no duplicate builds gives a share of 94.1%
(strings) to 98.6% (memcpy, compressed) and 95.0% to 98.4% fewer data
reads. With the planted mispredictions the share is 74.1% to 88.6% and the
reduction 45.6% to 56.5%, which the wrong paths bound as shown above. We
handed the duplicate rule to the owners of the micro-op cache and the path
controller with these figures, and it is not built.

Baseline before the prefix-hit change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These figures were measured on the RTL of commit bfc1f2f, before any change
for prefix hits, at SEED=11 by the runs ``kernel-NAME``, ``kernel-NAME-uoc``,
``kernel-NAME-target`` and ``kernel-NAME-target-uoc`` of ``make
harness-runs`` (part of ``make test``). ``dv/harness/targets.sh`` prints them.
Every run passed.

The stress runs plant mispredictions as before, sending a block to a random
halfword or ending it at one. The target runs (``--mispredict-model
branch``) plant them as a branch predictor makes them, at a conditional
branch, an indirect jump or a return, and the wrong path then follows the
program's code until rename redirects (doc/test_plan.rst, "Planted
mispredictions"). In both, 5% of the correct-path blocks are mispredicted
(4.9% to 5.3% planted on the target runs). The share counts every micro-op
delivered, wrong path included. Reads are instruction cache data reads per
1,000 instructions of the program.

.. list-table::
   :header-rows: 1

   * - kernel
     - share, stress
     - reads off, on, stress
     - fewer reads, stress
     - share, target
     - reads off, on, target
     - fewer reads, target
   * - collatz
     - 50.8%
     - 410.3, 237.2
     - 42.2%
     - 69.5%
     - 411.7, 96.8
     - 76.5%
   * - compressed
     - 77.2%
     - 202.4, 96.8
     - 52.2%
     - 94.6%
     - 217.9, 13.8
     - 93.7%
   * - crc32
     - 54.2%
     - 263.6, 192.9
     - 26.8%
     - 74.0%
     - 269.0, 55.0
     - 79.5%
   * - fusion
     - 79.8%
     - 276.2, 122.5
     - 55.7%
     - 90.8%
     - 266.6, 69.6
     - 73.9%
   * - matmul
     - 65.4%
     - 411.7, 219.7
     - 46.6%
     - 88.4%
     - 459.0, 26.2
     - 94.3%
   * - memcpy
     - 81.7%
     - 279.5, 146.2
     - 47.7%
     - 90.8%
     - 295.5, 34.0
     - 88.5%
   * - nops
     - 73.6%
     - 195.0, 100.9
     - 48.2%
     - 88.7%
     - 186.2, 51.4
     - 72.4%
   * - saxpy
     - 76.7%
     - 346.5, 183.6
     - 47.0%
     - 91.7%
     - 371.4, 17.4
     - 95.3%
   * - sort
     - 78.6%
     - 300.3, 153.4
     - 48.9%
     - 89.4%
     - 321.1, 24.7
     - 92.3%
   * - strings
     - 49.4%
     - 285.6, 192.1
     - 32.8%
     - 53.2%
     - 343.8, 91.6
     - 73.4%

Under the branch model the share target of 85% is met by seven kernels and
missed by collatz, crc32 and strings. The read target of 80% is met by five
and missed by collatz, crc32 (79.5%), fusion, nops and strings.

The ``-uoc`` runs give every legacy micro-op a loss class, as a share of
all micro-ops. *Wrong path* holds every legacy micro-op that rename
discards. The other classes hold correct-path micro-ops only, with the
meanings given at the top of this section, and *cold* joins the unprobed
and missed cold blocks. No kernel has a barred block, so that class is left
out.

.. list-table::
   :header-rows: 1

   * - kernel
     - run
     - wrong path
     - unprobed cached
     - missed cached
     - cold
   * - collatz
     - stress
     - 16.9%
     - 2.1%
     - 25.3%
     - 4.8%
   * - collatz
     - target
     - 9.7%
     - 0.6%
     - 16.4%
     - 3.7%
   * - compressed
     - stress
     - 8.0%
     - 4.6%
     - 3.0%
     - 7.2%
   * - compressed
     - target
     - 4.5%
     - 0.4%
     - 0.0%
     - 0.5%
   * - crc32
     - stress
     - 14.2%
     - 1.1%
     - 26.5%
     - 4.0%
   * - crc32
     - target
     - 6.5%
     - 0.7%
     - 12.9%
     - 5.9%
   * - fusion
     - stress
     - 10.4%
     - 3.5%
     - 1.7%
     - 4.5%
   * - fusion
     - target
     - 8.0%
     - 0.0%
     - 0.0%
     - 1.2%
   * - matmul
     - stress
     - 16.6%
     - 1.9%
     - 7.8%
     - 8.2%
   * - matmul
     - target
     - 2.9%
     - 1.2%
     - 0.0%
     - 7.5%
   * - memcpy
     - stress
     - 12.5%
     - 0.3%
     - 2.7%
     - 2.7%
   * - memcpy
     - target
     - 3.8%
     - 0.0%
     - 5.4%
     - 0.1%
   * - nops
     - stress
     - 10.1%
     - 6.2%
     - 5.1%
     - 5.0%
   * - nops
     - target
     - 5.6%
     - 0.0%
     - 2.2%
     - 3.5%
   * - saxpy
     - stress
     - 15.5%
     - 0.8%
     - 4.0%
     - 2.9%
   * - saxpy
     - target
     - 3.6%
     - 0.1%
     - 4.2%
     - 0.4%
   * - sort
     - stress
     - 14.0%
     - 0.2%
     - 4.4%
     - 2.9%
   * - sort
     - target
     - 4.9%
     - 0.0%
     - 4.5%
     - 1.2%
   * - strings
     - stress
     - 13.4%
     - 14.0%
     - 18.5%
     - 4.7%
   * - strings
     - target
     - 5.5%
     - 17.4%
     - 22.0%
     - 1.9%

With wrong paths that follow the program's own code, the wrong-path class
falls to 2.9% to 9.7% of all micro-ops, from 8.0% to 16.9% under the stress
model. What is left on collatz, crc32 and strings is mostly cached code that
missed or was not probed, which points at the window budget (C5, C8) and at
the sequential blocks that legacy mode does not look up. On fusion and nops
the wrong-path class is the largest that remains (8.0% and 5.6%).

After prefix hits, served blocks and the line buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The same runs on the tree that keys entries without their end, serves
blocks by prefix, keeps served blocks out of the build buffer, replaces a
shorter entry and reads through the line buffer (``make test SEED=11``,
printed by ``dv/harness/targets.sh``). Every run passed. The columns are
those of the baseline above.

.. list-table::
   :header-rows: 1

   * - kernel
     - share, stress
     - reads off, on, stress
     - fewer reads, stress
     - share, target
     - reads off, on, target
     - fewer reads, target
   * - collatz
     - 75.1%
     - 462.1, 206.6
     - 55.3%
     - 86.5%
     - 431.3, 33.8
     - 92.2%
   * - compressed
     - 85.0%
     - 212.3, 93.2
     - 56.1%
     - 94.9%
     - 226.4, 13.4
     - 94.1%
   * - crc32
     - 66.2%
     - 290.8, 169.6
     - 41.7%
     - 86.5%
     - 288.8, 22.1
     - 92.3%
   * - fusion
     - 85.2%
     - 287.2, 121.2
     - 57.8%
     - 91.3%
     - 289.5, 74.9
     - 74.1%
   * - matmul
     - 77.6%
     - 425.6, 202.7
     - 52.4%
     - 93.3%
     - 480.0, 17.1
     - 96.4%
   * - memcpy
     - 86.4%
     - 311.4, 159.7
     - 48.7%
     - 97.6%
     - 309.0, 26.6
     - 91.4%
   * - nops
     - 82.1%
     - 203.8, 101.7
     - 50.1%
     - 91.9%
     - 207.6, 48.8
     - 76.5%
   * - saxpy
     - 81.8%
     - 387.1, 193.9
     - 49.9%
     - 97.9%
     - 377.3, 7.7
     - 98.0%
   * - sort
     - 83.1%
     - 307.9, 153.3
     - 50.2%
     - 92.8%
     - 332.3, 17.1
     - 94.8%
   * - strings
     - 65.1%
     - 301.8, 181.7
     - 39.8%
     - 68.9%
     - 364.9, 65.4
     - 82.1%

Under the branch model the share target of 85% is met by 9 kernels and
missed by strings. The read target of 80% is met by 8 kernels and missed by
fusion (74.1%) and nops (76.5%). Both targets hold together on 7 kernels
(collatz, compressed, crc32, matmul, memcpy, saxpy, sort). Under the stress model the share rose by 4 to 24 points
on every kernel and the reduction by 1 to 15 points, and the share target
is met by compressed, fusion and memcpy only.

The legacy micro-ops per loss class after the change, as a share of all
micro-ops:

.. list-table::
   :header-rows: 1

   * - kernel
     - run
     - wrong path
     - unprobed cached
     - missed cached
     - cold
   * - collatz
     - stress
     - 13.4%
     - 1.9%
     - 7.3%
     - 2.4%
   * - collatz
     - target
     - 7.0%
     - 0.8%
     - 4.4%
     - 1.4%
   * - compressed
     - stress
     - 8.1%
     - 2.8%
     - 0.6%
     - 3.5%
   * - compressed
     - target
     - 4.0%
     - 0.4%
     - 0.0%
     - 0.7%
   * - crc32
     - stress
     - 10.5%
     - 1.0%
     - 20.2%
     - 2.1%
   * - crc32
     - target
     - 3.6%
     - 0.0%
     - 5.6%
     - 4.3%
   * - fusion
     - stress
     - 9.4%
     - 2.1%
     - 0.2%
     - 3.1%
   * - fusion
     - target
     - 7.6%
     - 0.0%
     - 0.0%
     - 1.1%
   * - matmul
     - stress
     - 12.5%
     - 1.4%
     - 3.8%
     - 4.7%
   * - matmul
     - target
     - 1.9%
     - 0.3%
     - 0.1%
     - 4.4%
   * - memcpy
     - stress
     - 11.6%
     - 0.3%
     - 0.5%
     - 1.2%
   * - memcpy
     - target
     - 2.3%
     - 0.0%
     - 0.0%
     - 0.1%
   * - nops
     - stress
     - 9.3%
     - 4.5%
     - 0.3%
     - 3.8%
   * - nops
     - target
     - 4.6%
     - 0.0%
     - 0.0%
     - 3.4%
   * - saxpy
     - stress
     - 13.5%
     - 0.9%
     - 2.5%
     - 1.4%
   * - saxpy
     - target
     - 1.6%
     - 0.0%
     - 0.0%
     - 0.5%
   * - sort
     - stress
     - 11.0%
     - 0.2%
     - 3.8%
     - 2.0%
   * - sort
     - target
     - 3.7%
     - 0.0%
     - 2.3%
     - 1.2%
   * - strings
     - stress
     - 11.8%
     - 9.9%
     - 10.9%
     - 2.3%
   * - strings
     - target
     - 4.5%
     - 11.9%
     - 12.6%
     - 2.1%

Against the baseline the missed-cached class fell most (crc32 from 12.9%
to 5.6% and collatz from 16.4% to 4.4% under the branch model), because a
window's prefixes now share one entry within the three ways, and the
unprobed-cached class fell to almost nothing on every kernel but strings,
because a block whose entry is present no longer holds the build buffer.
strings keeps 11.9% unprobed cached and 12.6% missed cached micro-ops,
which the breakdown before the change traced to the window budget of three
ways (C5). We did not trace them again. fusion and nops keep most of their loss on
the wrong paths (7.6% and 4.6%), which read the instruction cache in both
runs and bound their read reduction.
