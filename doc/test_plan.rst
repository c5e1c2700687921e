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
- a micro-op delivered after a snoop's ack from a block that read the
  snooped line before the snoop (see `Known weaknesses`_);
- any valid or ready output high during reset, or a ready low in the first
  cycle after reset;
- a handshake or counter that disagrees with the harness's own count;
- no instruction retired for 20,000 cycles (the cycle watchdog).

RTL assertions stay on in every run.

Runs
----

``make test SEED=11`` runs the model self-check, the aligner testbench and
``test-top``, which holds the runs below.

.. list-table::
   :header-rows: 1

   * - run
     - what it drives
   * - ``kernel-NAME``
     - each of the ten loop kernels with 5% planted mispredictions, 30%
       rename stalls and 24-cycle L2 latency
   * - ``kernel-crc32-uoc``
     - crc32 with ``--uoc on`` (same design until the micro-op cache lands)
   * - ``kernel-sort-snoop``, ``kernel-fusion-snoop``
     - kernels with random snoops and parity upsets
   * - ``smc-patch``
     - self-modifying code with fence.i, snoops and parity upsets
   * - ``ipc-NAME``
     - every kernel with rename always ready, measuring instructions per
       cycle against 3.6
   * - ``test-NAME``
     - the directed tests below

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
     - page and access faults; nothing after a fault until a redirect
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
micro-op cache and the path controller. They join this plan with those units:
a parity invalidation while the block is at D2, sfence.vma swept around the
commit, the straddler's second pointer, the tag written before its data, a
victim read by a lookup in flight, the H, M, T loop, and a fill outstanding
when the idle timer reaches SLEEP_AFTER.

Cases for units not built yet
-----------------------------

- M-mode code at the VA of a cached user loop must miss (key with the
  translation enable).
- First lines of a set spread over both banks, with a loop of 160 windows.
- A breakpoint armed on the second instruction of a pair cached fused.
- sfence.vma for one ASID during a build.
- A wake after a run of hits longer than the idle timer's range, and the
  miss-to-I1 bound for every WAKE_CYCLES.

Known weaknesses
----------------

- The harness cannot see which blocks read a line before a snoop's
  invalidation. It lets off every block that uses a snooped line once L2
  takes a new request for that line after the snoop, so a block that read
  the old bytes and is not resynced goes unseen when a younger block missed
  on the same line.
- Only blocks that the FTQ holds when a snoop is taken are treated as
  possibly holding old bytes. A block taken during the snoop's tag read is
  not, so an error there would go unseen.
- Random snoops do not change the line's bytes, so a stale micro-op built
  from the same bytes would still match the model. The ``fence_i`` test
  rewrites the loop's lines and the ``smc-patch`` run rewrites code, which
  covers stale bytes on those paths only.
