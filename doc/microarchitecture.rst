Tinker-UOC microarchitecture
============================

The front end is a chain of decoupled units joined by valid/ready or credit
interfaces. Blocks enter the FTQ from the predictor, are translated, and are
issued in order. On the legacy path a block is read from the instruction
cache (I1, I2), split into instructions by the aligner (P, X), decoded and
fused (D1, D2) and written to the micro-op queue, which feeds rename six
micro-ops per cycle. Every RAM access takes two stages, an address stage and
a data stage that registers the macro's output.

.. code-block:: text

   predictor ──► FTQ ──► I1 I2 ──► fetch buffer ─► P X ──► D1 D2 ──► queue ──► rename
                  │      icache      (aligner)    (aligner)  (decoder)   │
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
   * - ``tk_icache``
     - tags and data per way behind ``tk_ram_1p``, valid bits, pseudo-LRU and
       way predictor in flops, replay, parity, miss and fill, snoop, fence.i
   * - ``tk_aligner``
     - fetch buffer on credit, boundary prefix, straddler carry, fusion
       pairing, groups of up to five slots
   * - ``tk_decoder``
     - expansion, RV64GC decode, pair merge, nop elimination, up to four
       micro-ops per cycle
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

FTQ to instruction cache
~~~~~~~~~~~~~~~~~~~~~~~~

``fetch_valid``/``fetch_ready`` with a ``fetch_t`` presented from a register:
sequence number, VA and PA window, start and end halfword, taken, sequential,
the 17-bit breakpoint mask (bit 0 for halfword -1, bit i+1 for halfword i),
the translation fault, legacy-only, ASID and translation enable.

Instruction cache to aligner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cache sends a ``window_t`` (the fetch, 32 bytes of data, the fault, and
the set and way it was read from) with a one-cycle valid and no ready. It
sends only while it holds a credit. It starts with ``FETCH_BUF_DEPTH``
credits and the aligner returns one for every window it retires.

Aligner to decoder
~~~~~~~~~~~~~~~~~~

A group of up to five ``slot_t``, valid bits contiguous from slot 0, taken
whole on ``slot_ready``. A slot is an instruction, a fetch fault, a partial
instruction or the marker of a block with no instruction. Each slot carries
its PC, raw bits, whether it is compressed or a straddler, its exact
breakpoint match, its fault, ``fuse_next`` (it fuses with the next slot),
``last`` (last slot of its block) and the block's sequence number. A group
holds at most four micro-op units and slots of at most two blocks. The fifth
slot is used only for the second half of a pair that starts in the fourth.

Decoder to queue
~~~~~~~~~~~~~~~~

Up to four ``uop_t`` contiguous from slot 0, plus the sequence numbers of the
blocks that ended in the group, taken together when the queue has room for
six. The queue reports, in the cycle rename takes micro-ops, the sequence
number of the youngest one taken and the PC after it. The FTQ releases older
blocks and keeps that PC for a resync.

Snoop check
~~~~~~~~~~~

The instruction cache sends the snooped line to the FTQ for one cycle. The
FTQ answers in the next cycle and, on a hit, resyncs in that same cycle. The
cache acks the snoop after the answer.
