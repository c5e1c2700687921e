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
to C9 come from breaking down, on the crc32, collatz, strings, sort and memcpy
kernels, where the micro-ops that the legacy path delivers with the micro-op
cache on come from. Rows whose fix is not built say so. Rows C10 and C11
come from pipelining the micro-op cache tags for the clock.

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
       ``pair_straddle`` (the last fails, see the README's known issues)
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
       12 since that compare was mended.
     - ``make test`` case ``uoc_snoop_cached`` at seeds 1 to 12, then the
       share and data-read figures of every kernel
   * - C6
     - In legacy mode a fall-through block whose entry is valid is not
       probed, goes to the legacy path and is built again, only to be
       dropped as a duplicate in its write slot. The single build buffer is
       busy meanwhile and passes over blocks that are not cached (the largest
       cause of blocks never built on every kernel measured).
     - target miss (85%)
     - Not built. Tried: block 0's key compare at U1 also reports a valid
       entry with the same key for either carry-in, and such a legacy block
       is treated as not seen by the reuse filter. The specification makes
       every legacy block whose filter bit was set a build candidate, and
       ``make test-uop-cache`` test ``random_filter`` failed on a build that
       its model expected, so the rule would change in the specification
       first.
     - none
   * - C7
     - In legacy mode only taken targets are probed. After one block of a
       loop misses, the blocks behind it stay on the legacy path until the
       back edge, although their entries are valid (6% to 12% of all
       micro-ops on the kernels measured). Probing them as U1 does today is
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
       the write order and the resync sources.
     - needs a test with a straddler at the end of a legacy window ahead of
       a cached block, in stream and legacy mode
   * - C8
     - crc32's table loop is a one-line entry and a two-line entry in
       consecutive windows. Its three lines per iteration sit two in one bank
       and one in the other, so reads in block order pair only two of every
       three lines and the loop streams at one iteration in two cycles
       (5.0 micro-ops per cycle).
     - target miss (5.5)
     - Not built. Proposed: keep the last two lines read from each bank in
       registers tagged by row and cleared by a build write to that row, so
       a loop rereads its lines without a bank access. It breaks the
       statement that reads meeting in one bank are serialized, which
       ``make test-uop-cache`` test ``bank_same_serialize`` checks, so the
       specification would change first.
     - none yet
   * - C9
     - collatz's hot loop is two blocks of one and four micro-ops. The
       predictor port and U1 take two blocks per cycle, so the loop streams
       at one iteration and five micro-ops per cycle at best.
     - target miss (5.5)
     - None within the specification, whose predictor port carries two
       blocks per cycle.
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
