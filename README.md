# Tinker-UOC

Tinker-UOC is the instruction-delivery front end of an RV64GC application
core. It takes predicted fetch blocks from a branch predictor and delivers
micro-ops to rename, up to six per cycle. It is written in SystemVerilog for
one 425 MHz clock on ASAP7.

Every unit is built: fetch target queue, 64 KiB instruction cache, aligner,
4-wide fusing decoder, 1,536-micro-op cache, path controller with clock
gating, wake timing and a watchdog, and the 48-entry micro-op queue. The
legacy path reads up to two blocks per cycle from the instruction cache. The
measured targets that are missed are listed under known issues.

```text
                                        ┌────────────── resync_pc ◄─────────────────────────────────────┐
predictor ══2══► FTQ (32) ══2══► U1 ────┬─► read queue ► U2 U3 banks ► U4 packer ════6═══╗                 │
                 ITLB port      tags    │                                               ╠═► write order ═► queue (48) ═6═► rename
                 4 bkpts        filter  └─► legacy ═2═► I1 I2 icache ═2═► P X aligner ► D1 D2 decoder ═4═╝
                    ▲             ▲              64 KiB, 4-way             │                     │
                    │             └── eviction notices, fence.i, sfence ◄──┘   build buffer ◄────┘
                    └────────────── release and delivered PC ◄──────────────────────────────────────────┘
```

## Features

- Fetch target queue of 32 blocks, two enqueued per cycle, page-run
  translation through the ITLB port with up to four lookups outstanding,
  four breakpoint comparators, two blocks presented to U1 from registers
  with a pair flag computed as each is loaded, retention until a younger block's micro-op is taken, redirect, and resync
  from the oldest instruction not yet delivered.
- Instruction cache of 64 KiB, 4 ways and 64-byte lines, with the tags of
  each way in two banks by set parity and the data in two banks by half
  line, so that two blocks are read per cycle when their reads do not
  collide, a redo queue behind a block that replays or misses, way
  prediction and replay, tag and data parity with invalidate and refetch, one L2 miss
  with fill forwarding, fill errors, snoops (including ways whose tag fails
  parity), poison of a snooped miss, fence.i and eviction notices.
- Aligner with an 8-window fetch buffer on credit, two windows per cycle,
  a parallel-prefix boundary search with the second window's carry chosen
  from both values, straddling instructions across windows and pages, the
  dangling halfword handed over from the micro-op cache, and a 16-entry
  instruction queue from which groups of up to five instructions are taken
  across any number of blocks of consecutive sequence numbers.
- Decoder for RV64GC with Zicsr and Zifencei, illegal-instruction detection,
  lui/addi, auipc/addi, auipc/jalr and slli/srli fusion, nop elimination, and
  fault, breakpoint and partial-instruction micro-ops.
- Micro-op cache of 32 sets by 8 ways of six-micro-op lines, tags in flops,
  two lookups per cycle (the second keyed on the first's carry-out), two
  data banks read one line each per cycle behind a buffer of the last four
  lines read, so that two lines per cycle come from any mix of buffer and
  banks, a 6-wide packer, entries of one to three lines and zero-micro-op
  entries keyed without their end, which serve every block that ends at one
  of their cuts and read only the lines it needs, at most three ways per window,
  inclusion pointers with invalidation by eviction notice, ASID, sfence.vma
  and fence.i, a check of every block that the aligner takes so that a served
  block is never built, a build buffer that replaces shorter entries, pinned ways, used
  marks that keep entries that hit from being evicted by their own window's
  builds, and a 512-entry reuse filter. Sets 8 to 64 and ways 4 to 8 are parameters.
- Path controller with per-block path choice at U1 for up to two blocks per
  cycle on either path, legacy pairs offered to the instruction cache from a
  four-entry issue queue, block-ordered writes into the queue with any
  number of switches in flight, a build write slot within a bound, clock
  gates on the instruction cache data RAMs, the aligner, the decoder and the
  micro-op cache data banks (clocked in legacy mode only for build writes and
  queued reads), a saturating idle timer, wake timing of at most 4 cycles
  from U1 to I1, and a forward-progress watchdog that forces legacy mode.
- Micro-op queue of 48 entries, six written and six delivered per cycle.
- Register block with the full map and a C header in `include/`.

The ports, micro-op format, stream rules and registers are specified in
[doc/interface.rst](doc/interface.rst).

## Running

```sh
make test SEED=11     # reference model, aligner and micro-op cache testbenches, top-level harness
make lint             # Verilator -Wall and slang
make elab             # synthesis lint: no latches, loops, undriven or multiply driven nets
make model            # protocol models (outside CI)
make formal           # SymbiYosys proofs on the queue, write order, decoder and micro-op cache
make synth            # synthesis at the slow corner, with a timing and area summary
make pnr              # layout of the units at both corners, with equivalence (outside CI)
make gate             # the synthesized netlist from unknown state, in the four-state simulator
build/tk_harness --elf sw/loops/crc32.elf --commits build/sw/crc32.commits --uoc on \
  --mispredict 0.05 --l2-latency 24 --rename-stall 0.3 --seed 11
```

`.ci/run` installs what it needs and runs lint, test, elab, the mutants of
the units whose tests pass (`make mutants-ci`), each mutant against its own
named test, and the formal proofs, and prints the time of each step with the
load average. The proof tools are not installed by it.
`make test` builds and runs its four parts under one make with `JOBS`
slots, and Verilator's own make joins that job server, so the unit
testbenches, the top-level harness and the seven parameter builds share the
cores and each run starts once its build is done. The parameter builds link
the top-level harness objects instead of compiling them again. Every Verilator build compiles
through ccache when it is installed, with the cache in `build/ccache`, so a
mutant rebuilds only the C++ files that its line changes. CI does not rerun
an equivalence proof of a surviving mutant whose recorded input digest still
matches, and reruns it otherwise. `make mutants-equiv` reruns every proof and
records the digests (see [dv/mutants/README.rst](dv/mutants/README.rst)). The
time CI took on a clean checkout with an empty HOME is under known issues.
The tools that run each step are listed in [tools/README.rst](tools/README.rst).

The architectural instruction order comes from QEMU user mode, not Spike,
which no package registry here serves (see [sw/README.rst](sw/README.rst)).
QEMU logs every executed PC and the bytes of every rewritten instruction,
which gives the self-modifying program its patched bytes.

## Measured results

Every figure below was measured by `make test SEED=11`, which prints it.
Legacy instructions per cycle are measured with rename always ready and no
planted mispredictions, over the whole program, against the 3.6 target.

| kernel | instructions | legacy IPC | target 3.6 |
|---|---|---|---|
| collatz | 41,181 | 3.97 | met |
| compressed | 48,653 | 3.87 | met |
| crc32 | 57,703 | 3.96 | met |
| fusion | 56,740 | 4.00 | met |
| matmul | 33,904 | 3.92 | met |
| memcpy | 64,329 | 3.97 | met |
| nops | 55,823 | 3.91 | met |
| saxpy | 62,189 | 3.97 | met |
| sort | 48,415 | 3.95 | met |
| strings | 54,704 | 3.96 | met |

The micro-op cache figures are printed by the same target, per kernel. The
share of micro-ops from the cache and the data reads per 1,000 instructions
come from the kernel runs with the cache on and off (5% planted
mispredictions, rename stalled 30% of cycles, L2 latency 24). Micro-ops per
cycle from the cache are measured with rename always ready and no planted
misprediction, over the hit runs of 32 cycles or more in which every micro-op
taken came from the cache (doc/test_plan.rst, "Target measurement").

| kernel | from the cache (85%) | fewer data reads (80%) | micro-ops per cycle (5.5) |
|---|---|---|---|
| collatz | 50.8% missed | 42% missed | 5.10 missed |
| compressed | 77.2% missed | 52% missed | 5.99 met |
| crc32 | 54.2% missed | 27% missed | 5.12 missed |
| fusion | 79.8% missed | 56% missed | 5.63 met |
| matmul | 65.4% missed | 47% missed | 5.99 met |
| memcpy | 81.7% missed | 48% missed | 5.55 met |
| nops | 73.6% missed | 48% missed | no hit run, missed |
| saxpy | 76.7% missed | 47% missed | 5.99 met |
| sort | 78.6% missed | 49% missed | 5.97 met |
| strings | 49.4% missed | 33% missed | 5.81 met |

The throughput measurement is memcpy, whose five hit runs cover every
micro-op the cache delivered (5.55 per cycle). The directed test
`uoc_ten_uops`, a window of ten micro-ops in two lines, streams at 6.00.
nops gave no hit run of 32 cycles in which every micro-op came from the
cache, so it has no figure (see the known issues). The kernel runs with the
cache on and the `upc-` runs also print `FIGURES` lines, which sort every
legacy micro-op by the block it came from and why that block went to the
legacy path, and count what ended each hit run (doc/design_review.rst,
"Micro-op cache figures").

The miss bound is measured by the test `power_miss_bound`, from the cycle U1
sends a block to the legacy path in stream mode to the cycle the instruction
cache takes it into I1, over hit runs of 1 to 600 iterations (the idle
timer saturated in the longest).

| WAKE_CYCLES | 0 | 1 | 2 | 3 |
|---|---|---|---|---|
| worst U1 to I1, cycles (bound 4) | 1 | 2 | 3 | 4 |

`make test SEED=11` runs the reference model's self-check, the aligner
testbench (40 tests), the micro-op cache testbench (57 tests at 32x8 and
64x8 sets by ways and 55 at 8x4 and 4x2, and nine pinned runs at seeds that
once failed) and 145 top-level runs, which include seven parameter builds
(micro-op cache 8x4, 16x8, 32x4, 64x8, FTQ 8 and 16, queue 24), sixteen
tests of the two-block legacy path, eleven tests of prefix hits,
replacement and the line buffer, and ten `mix-` runs of the kernels with
other L2 latencies, misprediction rates, rename stalls and snoop rates.
After the prefix tests were added, `make test-uop-cache` and the harness
runs were run again on this tree: the tests listed as known issues fail and
every other test and run passes. The parameter builds, the aligner
testbench and the model self-check were not run again. `make
lint` and `make elab` pass. `make model` checks the two protocol models
(1,677,030 and 811,861 states, both under a minute), and was not rerun this
time because neither model changed. The mutant results are in
[dv/mutants/README.rst](dv/mutants/README.rst).

### Formal proofs

`make formal` runs SymbiYosys proofs on the queue, the write order, the
decoder and a micro-op cache of 4 sets by 2 ways, with colored specimen
instructions. The properties, their engines, what each proof covers and
its assumptions are in doc/test_plan.rst ("Formal proofs"). Every figure
below was printed by `make formal`, two proofs at a time.

| property | proof | result | time |
|---|---|---|---|
| ordering of two addresses | `write_order-safe`, `queue-safe` | unbounded (k-induction) | 43 s, 21 s |
| fused pair with an eliminated nop | `fusion-safe` | bounded, depth 10 | 100 s |
| breakpoint pair: never from the cache | `write_order-safe` | unbounded (k-induction) | (above) |
| breakpoint pair: earlier one delivered | `write_order-fair`, `queue-fair` | unbounded (PDR, k-induction), in an environment that answers at once | 10 s, 9 s |
| inclusion | `inclusion-safe` | bounded, depth 19 | 331 s |
| nothing lost or duplicated | `write_order-safe`, `queue-safe` | unbounded (k-induction) | (above) |
| delivery within a bound | `queue-fair` | unbounded (k-induction) | (above) |

The same properties run as concurrent assertions, bound into the front end,
in every `test-top` run, and `make test-top` passed all 134 runs with them.

### Synthesis

`make synth` synthesizes the design at the ASAP7 slow corner (SS, 0.63 V,
100 C) with one 425 MHz clock (2,353 ps) and the RAMs on fakeram macros. The
constraints and settings are in `syn/`, and the tool and its options are in
[tools/README.rst](tools/README.rst). Every port has separate minimum and
maximum delays, and only data ports are timed, because resets are unbuffered
before placement. `syn/timing_summary.py` prints the worst setup slack, the
ten worst paths and the cell count and area, and fails on negative slack.

| design | worst setup slack | cells | area |
|---|---|---|---|
| full front end | -35.4 ps | 419,907 | 96,486 um2 |
| legacy front end, before the micro-op cache joined the top level | +42.8 ps | 123,534 | 44,086 um2 |

The area includes the macros: eight 128x64 tag macros, eight 256x256 and
eight 256x32 data macros for the instruction cache, and twenty-six 128x64
for the micro-op cache data. All 62 failing endpoints of the full design run
from the aligner's fetch buffer picks into the instruction queue entries (44
cells, see the known issues). The micro-op cache tags plan a build's ways
over two registered stages, which took the full design from -2,481.7 ps to
within the clock everywhere else.

### Layout

The full front end is past the requirements' limit of 40,000 cells for a
block laid out whole, so `make pnr` lays out units one after another, each
synthesized alone, taken from floorplan to GDS by OpenROAD-flow-scripts at
the WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C) corners with one
425 MHz clock, and proved equal to its RTL. The flow, its constraints and
the units left out are described in [doc/layout.rst](doc/layout.rst). Every
figure below was printed by `make pnr` (slack in ps, area and die in um2,
minutes of wall time with two cores on a shared machine), which took 35
minutes for the seven units.

| unit | size | cells synthesized | cells routed | area | die | macros | setup WC | hold WC | setup BC | hold BC | DRC | unrouted | equivalence | minutes |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| tk_path_ctrl | shipped | 4,528 | 8,545 | 887 | 2,358 | 0 | 864.2 | 29.0 | 1144.5 | 13.5 | 0 | 0 | equal | 2 |
| tk_decoder | shipped | 8,038 | 10,936 | 1,200 | 3,777 | 0 | 670.2 | 35.6 | 1309.6 | 13.9 | 0 | 0 | equal | 2 |
| tk_uop_queue | ENTRIES=24 | 31,659 | 43,727 | 5,507 | 16,270 | 0 | 460.3 | 79.8 | 994.5 | 28.9 | 0 | 0 | equal | 5 |
| tk_ftq | shipped | 23,770 | 30,195 | 3,849 | 12,107 | 0 | 426.9 | 71.5 | 1122.5 | 26.3 | 0 | 0 | equal | 3 |
| tk_aligner | shipped | 56,734 | 73,030 | 8,156 | 24,332 | 0 | 87.4 | 63.0 | 1031.8 | 18.9 | 0 | 0 | equal | 10 |
| tk_icache | shipped | 38,030 | 68,345 | 35,479 | 112,614 | 24 | 42.8 | 22.2 | 865.6 | 36.2 | 0 | 0 | equal | 6 |
| tk_uop_cache_data | shipped | 49,144 | 76,061 | 18,827 | 57,655 | 26 | 236.5 | 28.4 | 896.8 | 32.9 | 0 | 0 | equal | 6 |

Every unit meets setup and hold at both corners with no timing exception,
and every net is routed with no DRC violation. The aligner and the
instruction cache miss the clock at synthesis and meet it after layout. The
micro-op cache outside its data banks is not laid out, because it
synthesizes to 103,326 cells even at 8 sets by 4 ways, as measured by
`make pnr-synth-tk_uop_cache PNR_PARAMETERS_tk_uop_cache='SETS=8 WAYS=4'`.

### Gate-level tests

`make gate` runs the netlist of `make synth` in the four-state simulator
with the kit's cell models, from unknown state. `make gate-reset` holds
reset for 8 cycles with idle inputs and passes when every control output is
known for the 64 cycles after it. `make gate-kernel` runs the crc32 kernel
with the micro-op cache on through the top-level harness, built on the
netlist.

| target | result |
|---|---|
| `make gate-reset` | passed: all 19 control outputs known in every one of the 64 cycles after reset |
| `make gate-kernel` | passed: crc32, 57,703 instructions in 24,484 cycles, 54.2% of micro-ops from the micro-op cache, as in the RTL run |

The monitor ports exist in simulation only, so the tests that time the wake
or count pairs do not run on the netlist (doc/layout.rst).

## Known issues

- The micro-op cache does not yet follow the specification's prefix rules.
  It keys entries by their end, builds a block that ends at no cut of a
  longer entry, builds a longer block as a second entry instead of
  replacing the shorter one, keeps a served block out only in the write
  slot, and has no line buffer. The tests of these rules fail and are listed
  in `KNOWN_FAILING_RUNS` (dv/tests.mk, five `prefix_` and `buffer_` runs)
  and `UOP_CACHE_KNOWN_FAILING` (dv/uop_cache/uop_cache.mk, 22 unit tests),
  each with its reason.
- The micro-op cache misses its share and data-read targets on every kernel
  (table above). We made three attempts: the bank and window budget of the
  first build, the used marks (doc/design_review.rst, C5), and a breakdown of
  every legacy micro-op by the block it came from (doc/design_review.rst,
  "Micro-op cache figures", printed by the `kernel-*-uoc` and `upc-*` runs).
  The breakdown shows three limits. With 5% planted mispredictions, 7% to
  16% of all micro-ops come from wrong-path blocks on the legacy path, which
  bounds collatz and matmul below 85% and crc32's read reduction near 45%.
  Windows that need four or five lines keep three, because the requirements
  allow at most three ways per window (trials with four and six ways raised
  the share but cannot be built). In legacy mode only taken targets are
  looked up (C7, tried and not worth its cost).
- The micro-op cache figures in the table above predate prefix hits and the
  check at stage P, which keeps blocks that an entry serves out of the build
  buffer (C6). They are measured again once the line buffer of the data
  banks joins the same tree.
- Micro-ops per cycle miss 5.5 on crc32 and collatz (C8, C9; collatz's
  two-block loop of five micro-ops cannot pass 5 within two blocks per
  cycle).
- Pipelining the micro-op cache tags for the clock (C10, C11) made a build
  wait one more cycle for its slot, and starting a build on the oldest
  eligible block of a decode group mended a loop that was never cached
  (`test-uoc_straddle_snoop-seed8`). Between them the seed-11 share moved
  against the tree before them (table above): crc32 56.1% to 54.2%, strings
  52.4% to 49.4%, nops 77.3% to 73.6% and compressed 79.4% to 77.2%, while
  sort and matmul rose. The data-read reduction fell on crc32 (35% to 27%),
  strings and compressed (3 points each) and rose on collatz and fusion (3
  points each). At seeds 12 and 13 the start rule alone moved the same
  kernels by -5 to +3.4 points in both directions (averages over seeds 11
  to 13 from -1.9 to +0.1 points), so part of it is the wrong paths
  diverging, but a small real loss is not ruled out.
- `test-decode_sweep` takes about 13 seconds alone, but it once exceeded the
  120-second run timeout while seven parameter builds and other jobs loaded
  the machine.
- The micro-op cache data banks carry no parity, so an upset there is
  delivered on every hit and not recorded (doc/design_review.rst, C3). The
  harness injects upsets only into the instruction cache.
- `make synth` misses the 425 MHz clock by 35.4 ps (table above), at 62
  endpoints from the aligner's fetch buffer picks into the instruction queue
  entries. A run two commits earlier, before the build buffer registered
  U1's legacy blocks, missed by 60.3 ps in the micro-op cache build and tags
  with the aligner passing, so small changes move paths elsewhere by 100 to
  200 ps. This round made four attempts (the tags' plan in two stages, the
  pseudo-LRU update a cycle late, the fetch buffer's flags picked by pop
  count, the U1 legacy block registered in the build), and the clock is
  still missed.
- The RTL is above the 7,000 to 9,000 lines (`wc -l` of rtl/*.sv and
  rtl/*.svh) that the requirements expect. The micro-op cache tags and build
  are split into modules of at most 450 lines of logic (tk_uop_cache_tags.sv
  has 609 lines with its assertions), and tk_ftq.sv (856 lines) and
  tk_icache.sv (799) are still past the requirements' split guide of about
  600 lines of logic.
- Mutants M09, M31 and M35 change a reset value and are counted as proved
  equal, but the equivalence tool does not compare reset values (M31 passed
  although it changes a port in the first cycle after reset), so these rows
  rest on the reasons written in dv/mutants/equivalent.tsv. M27 (micro-op
  cache) survives, cannot change what the unit delivers, and is waived
  because its proof did not finish (see dv/mutants/README.rst).
- CI misses its ten-minute aim. On a clean clone of the final tree with an
  empty HOME (`env -i HOME=$(mktemp -d) PATH=$PATH CI=true .ci/run`, 8
  cores and no other job), `.ci/run` passed in 797 s. It printed 24 s for
  `make -k -j8 -O lint`, 357 s for `make -k test SEED=11`, 2 s for
  `make elab` and 409 s for `make mutants-ci` (24 rows killed, 5 counted
  from recorded proofs, 1 waived), at load averages of 1 to 8. The same
  steps took 1,133 s before the test flow was run under one parallel make.
  No check was trimmed. That run predates the formal proofs, which `.ci/run` now
  runs last. Their proofs took 730 s in all in the last `make formal` run,
  two at a time. `.ci/run` with them was not run.
- The clock gate enables of the FTQ's resync flop and of the power part's
  legacy enable come from flops on the same edge, which `make elab` reports
  as two warnings.
- The harness cannot see which blocks read a snooped line before the
  invalidation, and lets off every block of a line that L2 is asked for
  again after the snoop (see doc/test_plan.rst).
- A miss that L2 takes while a snoop of the same line is still open is
  poisoned by that snoop and fetched again. The specification allows it, and
  it costs one refetch. Random runs with a snoop every 50 cycles and L2
  latencies of 150 or 400 cycles livelock the stimulus this way (every
  refetch is snooped again), so the `mix-*` runs leave those settings out.
- `make sim4` (the four-state simulator) ran with seed 11 on the tree before
  the last build buffer changes (the tags' two-stage plan included, the
  oldest-block start rule and the registered U1 legacy block not). The
  model check, the micro-op cache testbench (44 of 44 at every size) and
  133 top-level runs passed, and the one run then on `KNOWN_FAILING_RUNS`
  failed as listed. The aligner testbench did not build there because it
  included a header of the two-state simulator only. With that include
  removed it passed 40 of 40 in the four-state simulator. It was not rerun
  on the final tree.
- The pair rule lets a block whose next block was not yet translated, taken
  by U1 from FTQ slot 1, leave the legacy issue queue alone, and a
  fall-through pair forms only when the older block finds two free credits.
  In a decode-bound loop that crosses a line (`pair_straddle`'s plain loop)
  the pair then forms 0 to 3 times per run. The loop's rate does not depend
  on it, and the test reaches the pair through a redirect.
- Two of the formal proofs are bounded. Inclusion holds to depth 19, and
  the first entry on the tracked instruction cache way can be valid at step
  15, so the proof covers only four cycles of entries (its cover task
  reaches an eviction under such an entry at step 15). The fused pair holds
  to depth 10. Deeper runs took too long for the proof budget.
- Eventual delivery of the earlier breakpoint specimen is proved only in
  an environment that answers at once (queue room, I1 and each path's
  groups in every cycle). With waits of one cycle allowed, PDR did not
  finish, and for slower paths delivery rests on two proved properties (no
  deadlock between the paths, and the queue's bound) (doc/test_plan.rst,
  "Formal proofs").
- Inclusion is proved for a block's own line only. The straddler's
  previous-line pointer is left free in that proof and is checked by
  `inclusion_a` in simulation. The concurrent forms of the proofs run in
  every `test-top` run, but how often each one fires was not measured.
- Only units are laid out, never the full front end, so the paths between
  units are timed only by `make synth`. The micro-op queue is laid out at
  24 entries, not 48, the aligner and the micro-op cache data banks are
  past the 40,000-cell guide, and the micro-op cache outside its data banks
  is not laid out (doc/layout.rst, "Units").
- The instruction cache and the micro-op cache data banks get clock trees
  of 12 and 18 levels, and the instruction cache needs about 17,000 hold
  buffers on its input paths (doc/layout.rst, "Units"). The cause has not
  been found.
- The equivalence proofs of `make pnr` compare registers freely from a
  power-up state that suits the RTL (mode replace), so they do not check
  reset values, and the FTQ's proof treats as a don't-care the one
  constant x of its reference, the value of a one-bit select when neither
  of its two conditions holds.
- The fakeram macros have one timing view, which `make pnr` reads at both
  corners.
- Counter wrap-around is not tested.
