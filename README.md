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
  with a pair flag computed as each is loaded, retention until a younger
  block's micro-op is taken, redirect, and resync from the oldest
  instruction not yet delivered.
- Instruction cache of 64 KiB, 4 ways and 64-byte lines, with the tags of
  each way in two banks by set parity and the data in two banks by half
  line, so that two blocks are read per cycle when their reads do not
  collide, a redo queue behind a block that replays or misses, way
  prediction and replay, tag and data parity with invalidate and refetch,
  one L2 miss with fill forwarding, fill errors, snoops (including ways
  whose tag fails parity), poison of a snooped miss, fence.i and eviction
  notices.
- Aligner with an 8-window fetch buffer on credit, two windows per cycle,
  a parallel-prefix boundary search with the second window's carry chosen
  from both values, a stage register between the search and the
  instruction queue write, straddling instructions across windows and
  pages, the dangling halfword handed over from the micro-op cache, and a
  16-entry instruction queue from which groups of up to five instructions
  are taken across any number of blocks of consecutive sequence numbers.
- Decoder for RV64GC with Zicsr and Zifencei, illegal-instruction detection,
  lui/addi, auipc/addi, auipc/jalr and slli/srli fusion, nop elimination, and
  fault, breakpoint and partial-instruction micro-ops.
- Micro-op cache of 32 sets by 8 ways of six-micro-op lines with tags in
  flops. Entries are keyed without their end and keep a mask of cuts, so
  one entry serves every block from its start that ends at one of its cuts,
  and a served block reads only the lines it needs. Two lookups per cycle
  (the second keyed on the first's carry-out), two data banks behind a
  buffer of the last four lines read, so that two lines per cycle come from
  any mix of buffer and banks, and a 6-wide packer. Entries of one to three
  lines and zero-micro-op entries, at most three ways per window, inclusion
  pointers with invalidation by eviction notice, ASID, sfence.vma and
  fence.i. Every block that the aligner writes is checked against the tags,
  so a served block never holds the build buffer, and a longer block
  replaces a shorter entry of its key in one tag write. Pinned ways, used
  marks that keep entries that hit from being evicted by their own window's
  builds, and a 512-entry reuse filter. Sets 8 to 64 and ways 4 to 8 are
  parameters.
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
[doc/interface.rst](doc/interface.rst), the units in
[doc/microarchitecture.rst](doc/microarchitecture.rst), the tests in
[doc/test_plan.rst](doc/test_plan.rst) and the layout in
[doc/layout.rst](doc/layout.rst).

## Running

```sh
make test SEED=11     # reference model, aligner and micro-op cache testbenches, top-level harness
make lint             # Verilator -Wall and slang
make elab             # synthesis lint: no latches, loops, undriven or multiply driven nets
make coverage         # line, branch and cover point coverage over the runs of make test
make formal           # SymbiYosys proofs on the queue, write order, decoder and micro-op cache
make mutants          # the 30 planted faults of dv/mutants, each against its own test
make model            # protocol models (outside CI)
make synth            # synthesis at the slow corner, with a timing and area summary
make pnr              # layout of the units at both corners, with equivalence (outside CI)
make gate             # the synthesized netlist from unknown state, in the four-state simulator
make sim4             # make test in the four-state simulator
build/tk_harness --elf sw/loops/crc32.elf --commits build/sw/crc32.commits --uoc on \
  --mispredict 0.05 --l2-latency 24 --rename-stall 0.3 --seed 11
```

`.ci/run` installs what it needs and runs lint, test, elab, coverage,
formal and mutants, and prints the time of each step with the load
average. `make test` builds and runs its four parts under one make with
`JOBS` slots, and Verilator's own make joins that job server. The parameter
builds link the top-level harness objects instead of compiling them again.
Every Verilator build compiles through ccache when it is installed, with the
cache in `build/ccache`, so a mutant rebuilds only the C++ files that its
line changes. The tools that run each step are listed in
[tools/README.rst](tools/README.rst).

The architectural instruction order comes from QEMU user mode, not Spike,
which no package registry here serves (see [sw/README.rst](sw/README.rst)).
QEMU logs every executed PC and the bytes of every rewritten instruction,
which gives the self-modifying program its patched bytes.

## Measured results

Every figure in this section was measured by `make test SEED=11`, which
prints it, unless another target is named. Legacy instructions per cycle are
measured with rename always ready and no planted mispredictions, over the
whole program, against the 3.6 target.

| kernel | instructions | legacy IPC | target 3.6 |
|---|---|---|---|
| collatz | 41,181 | 3.97 | met |
| compressed | 48,653 | 3.87 | met |
| crc32 | 57,703 | 3.97 | met |
| fusion | 56,740 | 4.00 | met |
| matmul | 33,904 | 3.94 | met |
| memcpy | 64,329 | 3.97 | met |
| nops | 55,823 | 3.91 | met |
| saxpy | 62,189 | 3.97 | met |
| sort | 48,415 | 3.96 | met |
| strings | 54,704 | 3.96 | met |

### Micro-op cache

The share of micro-ops from the cache and the instruction cache data reads
per 1,000 instructions come from the kernel runs with the cache on and off at
the same seed (5% of blocks mispredicted, rename stalled 30% of cycles, L2
latency 24). The share counts every micro-op delivered, wrong path included.
The target runs (`kernel-NAME-target`, `kernel-NAME-target-uoc`) plant their
mispredictions as a branch predictor makes them: a conditional branch goes
its other way, an indirect jump or a return goes to another target it had
earlier in the trace, and the wrong path follows the program's own code until
rename redirects. The stress runs (`kernel-NAME`, `kernel-NAME-uoc`) send a
block to a random halfword or end it at one, and are kept as a harder
stimulus. The targets are measured on the target runs. Micro-ops per cycle
from the cache (`upc-NAME`) are measured with rename always ready and no
planted misprediction, over the hit runs of 32 cycles or more in which every
micro-op taken came from the cache (doc/test_plan.rst, "Target
measurement").

| kernel | share, target runs (85%) | fewer data reads, target runs (80%) | share, stress runs | fewer data reads, stress runs | micro-ops per cycle (5.5) |
|---|---|---|---|---|---|
| collatz | 86.5% met | 92.2% met | 75.1% | 55.3% | 5.52 met |
| compressed | 94.9% met | 94.1% met | 85.0% | 56.1% | 5.99 met |
| crc32 | 86.5% met | 92.3% met | 66.2% | 41.7% | 6.00 met |
| fusion | 91.3% met | 74.1% missed | 85.2% | 57.8% | 5.76 met |
| matmul | 93.3% met | 96.4% met | 77.6% | 52.4% | 5.99 met |
| memcpy | 97.6% met | 91.4% met | 86.4% | 48.7% | 6.00 met |
| nops | 91.9% met | 76.5% missed | 82.1% | 50.1% | 5.76 met |
| saxpy | 97.9% met | 98.0% met | 81.8% | 49.9% | 6.00 met |
| sort | 92.8% met | 94.8% met | 83.1% | 50.2% | 5.98 met |
| strings | 68.9% missed | 82.1% met | 65.1% | 39.8% | 5.84 met |

Under the target runs the share reaches 85% on nine of the ten kernels and
the data reads fall by 80% or more on eight, but both hold together on
seven kernels (collatz, compressed, crc32, matmul, memcpy, saxpy and sort),
one short of the eight the requirements ask for (see the known issues). Every kernel's `upc-` run passes 5.5 micro-ops per cycle.
The directed tests `uoc_ten_uops` (a window of ten micro-ops in two lines)
and `buffer_one_bank` (a loop whose lines all sit in one bank, read
through the line buffer) stream at 6.00.

The same runs on the tree before entries were keyed without their end
(commit bfc1f2f) gave the figures below, measured with the same runs once
the target runs were in the harness. doc/design_review.rst ("Micro-op cache
figures") breaks both trees down per loss class (wrong path, unprobed
cached, missed cached, cold).

| kernel | share, target runs | fewer data reads, target runs | share, stress runs | fewer data reads, stress runs | micro-ops per cycle |
|---|---|---|---|---|---|
| collatz | 69.5% | 76.5% | 50.8% | 42.2% | 5.10 |
| compressed | 94.6% | 93.7% | 77.2% | 52.2% | 5.99 |
| crc32 | 74.0% | 79.5% | 54.2% | 26.8% | 5.12 |
| fusion | 90.8% | 73.9% | 79.8% | 55.7% | 5.63 |
| matmul | 88.4% | 94.3% | 65.4% | 46.6% | 5.99 |
| memcpy | 90.8% | 88.5% | 81.7% | 47.7% | 5.55 |
| nops | 88.7% | 72.4% | 73.6% | 48.2% | none |
| saxpy | 91.7% | 95.3% | 76.7% | 47.0% | 5.99 |
| sort | 89.4% | 92.3% | 78.6% | 48.9% | 5.97 |
| strings | 53.2% | 73.4% | 49.4% | 32.8% | 5.81 |

The miss bound is measured by the test `power_miss_bound`, from the cycle U1
sends a block to the legacy path in stream mode to the cycle the instruction
cache takes it into I1, over hit runs of 1 to 600 iterations (the idle
timer saturated in the longest).

| WAKE_CYCLES | 0 | 1 | 2 | 3 |
|---|---|---|---|---|
| worst U1 to I1, cycles (bound 4) | 1 | 2 | 3 | 4 |

### Tests

`make test SEED=11` runs the reference model's self-check, the aligner
testbench (40 tests), the micro-op cache testbench (58 tests at 32x8 and
64x8 sets by ways and 56 at 8x4 and 4x2, where two tests that need six sets
of one bank parity are skipped and say so, and nine pinned runs at seeds
that once failed) and 191 top-level runs. These are 44 kernel runs (every
kernel with the cache off and on, under the stress and the target
mispredictions, and sort and fusion with snoops and upsets), 10 `ipc-` and
10 `upc-` runs, 12 `mix-` runs with other L2 latencies, misprediction
rates, rename stalls, snoop rates and random fill errors, the
self-modifying program with the cache on and off, 97 directed tests, nine
of them again on the 8x4 micro-op cache (the five fault tests and the four
bank tests after UOC_EN is cleared), and seven parameter builds (micro-op
cache 8x4, 16x8, 32x4, 64x8, FTQ 8 and 16, queue 24). On this tree every
test and run passes, and `KNOWN_FAILING_RUNS` and `UOP_CACHE_KNOWN_FAILING`
are empty. `make lint` and `make elab` pass.

After a page or access fault, rename fails the run on any micro-op it is
offered or takes before the next redirect or resync. The `fault_silence_`
tests send a block on a line whose fill returns an error with cached blocks
behind it, and the `power_uoc_bank_off` tests clear UOC_EN after a run of
hits and require the data banks gated and STATUS [0] clear from 4 cycles
after the later of the CTRL write's response and the last micro-op taken
from the cache (doc/test_plan.rst).

Every top-level run checks the delivered stream against the reference model
and QEMU's order, and a monitor gives each instruction cache line a
generation that L2 advances at every snoop, so a micro-op built from bytes
of an older generation that is delivered after the snoop's ack fails the
run (doc/test_plan.rst, "Stale delivery"). The test `uoc_snoop_rewrite`
rewrites every snooped line into another of three equivalent encodings, and
`uoc_evict_fused` evicts a line under its cached fused pair with a snoop in
flight and a refill parity error, at four seeds. Both checks caught each of
two faults planted in copies of the RTL (an ignored eviction notice and a
lost second inclusion pointer), which are deliberate test bugs listed in
doc/test_plan.rst ("Planted faults").

`make sim4` runs the same test flow in the four-state simulator. On the
final RTL it passed the model check, the aligner testbench (40 of 40), the
micro-op cache testbench at every size and its pinned runs, and all 191
top-level runs, in 246 s with the compiler cache warm.

`make mutants` applies each of the 30 one-line faults of
dv/mutants/mutants.tsv (deliberate test bugs, drawn once across the units,
half in control logic) to a copy of the tree and runs its named test. In the
final `.ci/run` it took 544 s: 24 rows were killed, four (M05, M20, M31,
M35) are proved equal to the design from reset, and two (M09, M27) are
waived with their reasons (dv/mutants/README.rst).

The final `.ci/run` on a clean clone with an empty HOME (`env -i
HOME=$(mktemp -d) PATH=$PATH FLOW_HOME=$FLOW_HOME PDK_ROOT=$PDK_ROOT
TMPDIR=/tmp CI=true .ci/run`, 8 cores, with nothing else running) passed
every step in 1,703 s, under the half-hour aim:

| step | time |
|---|---|
| `make -k -j8 -O lint` | 22 s |
| `make -k test SEED=11` | 436 s |
| `make elab` | 1 s |
| `make coverage SEED=11` | 229 s |
| `make formal FORMAL_JOBS=8` | 466 s |
| `make mutants SEED=11` | 544 s |
| all, with the package installs | 1,703 s |

### Coverage

`make coverage` builds the top-level harness, the aligner testbench and the
micro-op cache testbench at 32x8 once each with Verilator's line, branch and
user coverage, runs on them the runs of `make test` (the parameter builds
apart), merges the counts and reports them by unit (doc/test_plan.rst,
"Coverage"). It fails below 90% of lines or branches, on a cover point that
was missed and is not excluded, and on an exclusion that matches nothing.
The figures below are those the final `.ci/run` printed.

| unit | lines | branches |
|---|---|---|
| FTQ | 272 of 272 | 68 of 68 |
| instruction cache | 475 of 477 | 184 of 184 |
| aligner | 216 of 216 | 90 of 90 |
| decoder | 525 of 526 | 159 of 160 |
| micro-op cache | 1,121 of 1,126 | 345 of 349 |
| path controller | 216 of 218 | 76 of 76 |
| micro-op queue | 120 of 120 | 42 of 42 |
| registers | 135 of 135 | 22 of 22 |
| top level | 83 of 87 | 22 of 24 |
| RAM and clock gate wrappers | 3 of 3 | 2 of 2 |
| `rtl/` | 3,166 of 3,180 (99.6%) | 1,010 of 1,017 (99.3%) |

114 of the 118 cover points were hit, and four are excluded in
dv/coverage/exclusions.tsv, each with its reason (see the known issues). No
covergroup is defined in the design or the testbenches.

### Formal proofs

`make formal` runs SymbiYosys proofs, built from the shipped RTL with
smaller parameters (a micro-op cache of 4 sets by 2 ways, a queue of 12
entries, an FTQ of 4 blocks, 2 for inclusion), over colored specimen
instructions, with the initial-value and counter abstractions of the two
reference documents. The properties, what each proof covers, its
assumptions and abstractions are in doc/test_plan.rst ("Formal proofs").
Every property also runs as a concurrent assertion bound into the front end
in every top-level run. The times are those the final `.ci/run` printed
for `make formal`, eight proofs at a time.

| property | proof | engine | result | time |
|---|---|---|---|---|
| ordering of two addresses | `write_order-safe`, `queue-safe` | smtbmc yices | unbounded (k-induction, depth 3) | 53 s, 28 s |
| fused pair behind an eliminated nop | `fusion-safe` | abc bmc3 | bounded, depth 10 | 130 s |
| breakpoint pair: the armed instruction never from the micro-op cache | `write_order-safe` | smtbmc yices | unbounded | (above) |
| breakpoint pair: the earlier instruction delivered | `write_order-fair`, `queue-fair` | abc pdr, smtbmc yices | unbounded, when the paths and the queue answer at once | 19 s, 17 s |
| inclusion | `inclusion-safe` | smtbmc bitwuzla | bounded, depth 19 | 466 s |
| nothing lost or duplicated | `write_order-safe`, `queue-safe` | smtbmc yices | unbounded | (above) |
| nothing written after a fetch fault until a flush | `write_order-safe` | smtbmc yices | unbounded | (above) |
| delivery within a bound | `queue-fair` | smtbmc yices | unbounded (k-induction, depth 3) | (above) |

The cover tasks `fusion-cover` and `inclusion-cover` show that each checked
case is reached within the proof's depth (an eviction under a valid entry at
step 15 of 17, in 299 s), and that the pair and the instruction before it
reach the decoder in the orders checked (within depth 10, in 20 s).

### Protocol models

`make model` (outside CI) checks two Murphi models with rumur
(doc/protocol_models.rst). The build model now keys entries without their
end and covers replacement and the line buffer. `make model-faults` finds
all 24 planted faults of the two models.

The times are those of `make model` with two threads on a shared machine.

| model | states | rules fired | time |
|---|---|---|---|
| tk_messages | 1,677,030 | 9,589,873 | 57 s |
| tk_build | 1,233,615 | 10,332,406 | 96 s |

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
| full front end | +48.1 ps | 503,373 | 106,798 um2 |

| slack | start | end |
|---|---|---|
| +48.1 ps | instruction cache window register | micro-op cache build, in-flight row |
| +50.8 ps (26 paths) | micro-op cache packer head | enables of the 26 micro-op cache data macros |
| +60.4 ps | micro-op cache allocation plan, first stage | allocation plan, second stage |

The area includes the macros: eight 128x64 tag macros, eight 256x256 and
eight 256x32 data macros for the instruction cache, and twenty-six 128x64
for the micro-op cache data. The clock is met with +48.1 ps, short of the
+100 ps we aim for so that layout does not reopen it (see the known
issues). The worst endpoint of each unit in the same run:

| unit | worst slack |
|---|---|
| micro-op cache build | +48.1 ps |
| micro-op cache data banks and packer | +50.8 ps |
| micro-op cache tags and plan | +60.4 ps |
| path controller | +117.9 ps |
| micro-op cache reuse filter | +167.8 ps |
| FTQ | +212.1 ps |
| aligner | +224.8 ps |
| decoder | +272.3 ps |
| instruction cache | +287.8 ps |
| registers, micro-op queue | above +338.1 ps (not among the 2,000 worst endpoints reported) |

### Layout

The full front end is past the requirements' limit of 40,000 cells for a
block laid out whole, so `make pnr` lays out units one after another, each
synthesized alone, taken from floorplan to GDS by OpenROAD-flow-scripts at
the WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C) corners with one
425 MHz clock, and proved equal to its RTL by the equivalence tool. The
flow, its constraints and the units left out are described in
[doc/layout.rst](doc/layout.rst). Each port's delays count from the
clock's arrival at one register of its unit, so a port path is neither
credited nor charged with the unit's own clock tree, and the router bounds
each tree's skew at 60 ps. The figures below were printed by one `make pnr
PNR_CORES=6` on the final RTL and config, on 8 cores shared with a CI run
(slack in ps, area and die in um2, minutes of wall time, 34 minutes in
all).

| unit | size | cells synthesized | cells routed | area | die | macros | setup WC | hold WC | setup BC | hold BC | DRC | unrouted | equivalence | minutes |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| tk_path_ctrl | shipped | 4,550 | 8,134 | 854 | 2,369 | 0 | 833.5 | 32.1 | 1130.1 | 24.7 | 0 | 0 | equal | 1 |
| tk_decoder | shipped | 8,038 | 9,883 | 1,109 | 3,777 | 0 | 688.7 | 24.1 | 1299.2 | 24.2 | 0 | 0 | equal | 2 |
| tk_uop_queue | ENTRIES=24 | 31,659 | 38,763 | 5,099 | 16,270 | 0 | 767.4 | 35.7 | 1123.3 | 30.4 | 0 | 0 | equal | 3 |
| tk_ftq | shipped | 23,772 | 28,026 | 3,667 | 12,093 | 0 | 529.2 | 34.0 | 1212.3 | 28.3 | 0 | 0 | equal | 5 |
| tk_aligner | shipped | 53,372 | 61,505 | 7,268 | 23,658 | 0 | 480.7 | 44.1 | 1093.4 | 27.1 | 0 | 0 | equal | 11 |
| tk_icache | shipped | 36,705 | 50,713 | 33,652 | 111,993 | 24 | 502.8 | 28.6 | 998.9 | 23.1 | 0 | 0 | equal | 5 |
| tk_uop_cache_data | shipped | 72,371 | 91,347 | 20,670 | 66,985 | 26 | 606.3 | 39.5 | 1094.8 | 18.4 | 0 | 0 | equal | 7 |

Every unit meets setup and hold at both corners with no timing exception,
and every net is routed with no DRC violation. Hold is repaired to 10 ps
beyond zero in every unit (pnr/config.mk). The micro-op cache outside its
data banks is not laid out, because it synthesized to 103,326 cells even at
8 sets by 4 ways before the prefix change (`make pnr-synth-tk_uop_cache
PNR_PARAMETERS_tk_uop_cache='SETS=8 WAYS=4'`).

### Gate-level tests

`make gate` runs the netlist of `make synth` in the four-state simulator
with the kit's cell models, from unknown state. `make gate-reset` holds
reset for 8 cycles with idle inputs and passes when every control output is
known for the 64 cycles after it. `make gate-kernel` runs the crc32 kernel
with the micro-op cache on through the top-level harness, built on the
netlist.

| target | result |
|---|---|
| `make gate-reset` | passed: every control output known in each of the 64 cycles after reset |
| `make gate-kernel` | passed: crc32, 57,703 instructions in 23,230 cycles, 66.2% of micro-ops from the micro-op cache, as in the RTL run `kernel-crc32-uoc` |

The monitor ports exist in simulation only, so the gate-level kernel runs
with `--no-monitors`, without the generation monitor, and the tests that
time the wake or count pairs do not run on the netlist (doc/layout.rst).

## Known issues

- The share and data-read targets hold together on seven kernels, not
  eight. Under the target runs the share reaches 85% on nine kernels
  (strings gives 68.9%) and the data reads fall by 80% on eight (fusion
  74.1%, nops 76.5%). The breakdown (doc/design_review.rst, "Micro-op cache
  figures") puts most of strings' loss on cached code that missed or was not
  probed, which an earlier breakdown traced to the window budget of three
  ways (C5), and most of the loss of fusion and nops on wrong paths, which
  read the instruction cache in both runs. The stress runs, whose wrong
  paths start at random halfwords, reach the share on three kernels and the
  read target on none. Keying entries without their end, keeping served
  blocks out of the build buffer and the line buffer are this round's
  attempt, after three earlier ones (the bank and window budget, the used
  marks and the loss breakdown). A fourth way per window, which trials
  showed would help, is beyond the requirements' three.
- collatz's hot loop of 1 + 4 micro-ops in two blocks cannot pass 5.0
  micro-ops per cycle at two blocks per cycle (R21), and no third lookup is
  added for it. Its `upc-collatz` figure of 5.52 averages every hit run of
  32 cycles or more, so it is not a figure of that loop.
- `make synth` meets the 425 MHz clock with +48.1 ps, short of the +100 ps
  margin we aim for so that placement and routing do not reopen it (the
  requirement is no negative slack). The paths left run from the
  instruction cache's window register into the micro-op cache build's
  in-flight row, from the packer's head into the data banks' macro enables,
  and through the allocation plan's two stages. Synthesis trades spare time
  for area against its own layout estimate, so untouched paths move by tens
  of picoseconds between runs.
- The RTL is 13,629 lines (`wc -l` of rtl/*.sv and rtl/*.svh), above the
  7,000 to 9,000 the requirements expect. The FTQ, the instruction cache
  and the micro-op cache tags and build are split into modules, but five
  files still pass 600 lines with their declarations and assertions:
  tk_frontend.sv (782, mostly wiring between the units), tk_uop_cache_tags.sv
  (633), tk_decode_slot.sv (630), tk_path_ctrl.sv (623) and tk_pkg.sv (605).
  Their lines of logic were not counted.
- Two mutants are waived (dv/mutants/README.rst). M09 and M27 change only
  what reaches a RAM macro's pins, so no proof on their own module can show
  them equal, and no test sees them. M09's reason rests on reading the RTL.
- The micro-op cache data banks carry no parity, so an upset there is
  delivered on every hit and not recorded (doc/design_review.rst, C3). The
  harness injects upsets only into the instruction cache.
- A build already in progress when UOC_EN is cleared still completes and
  is counted in CNT_UOC_BUILDS, and its write clocks the data banks. The
  specification says that with UOC_EN clear nothing is built, and also that
  a CTRL write takes effect from the next block looked up, which may cover a
  build already started. This was found by reading the RTL and was not run.
- A watchdog resync after a fetch fault restarts at the fault's PC + 2,
  because the fault micro-op has length 2 and the resync PC is the PC after
  the last micro-op taken. For a 32-bit instruction that is its second
  halfword, which is fetched as an instruction. The specification's rules
  give this PC, and the fault tests redirect before the watchdog's LIMIT, so
  no test depends on it. Found by reading the RTL and in one run of a trial
  harness that held rename ready for over 1,024 cycles.
- Random fill errors (`--fill-error-rate`) are drawn only for lines that
  the harness knows are absent from the instruction cache, and random snoops
  leave a line with a pending error alone, because a snoop that poisons the
  fill voids the error. A fill error meeting a snoop of its line is
  therefore not drawn at random (doc/test_plan.rst, "Random fill errors").
- The counters are 64 bits, read-only and cleared only by reset, so their
  wrap needs 2^64 cycles and is not tested. `counter_wrap` checks the
  carries of CNT_CYCLES out of its low 16 bits and the saturation of the
  idle timer.
- `make coverage` excludes four cover points and one branch side, each
  with its reason in dv/coverage/exclusions.tsv. `CoverCommitCancelled`
  may be reachable but no test reached it, and `first_fetch_beats_snoop`
  is excluded as unreachable on a reading of the RTL, not a proof.
  `CoverEndInside` marks a check of the build (a taken block that ends
  inside an instruction is dropped at the plan) that the partial
  micro-op's abort at capture always comes before, so the check guards a
  case no test can reach.
- Two of the formal proofs are bounded: inclusion to depth 19, in which
  the first entry on the tracked instruction cache way can be valid from
  step 15, and the fused pair to depth 10. Eventual delivery of the earlier
  breakpoint instruction is proved only when the paths and the queue answer
  at once. With waits allowed the proof did not finish, and delivery then
  rests on two proved properties (no deadlock between the paths, and the
  queue's bound). Inclusion is proved for a block's own line only, and the
  straddler's previous-line pointer rests on `inclusion_a` in simulation.
  The instruction cache is in no proof.
- The build model of `make model` leaves out multi-line entries, the taken
  flag and carry-out, the two stages of the allocation plan and the line
  buffer's replacement order (doc/protocol_models.rst). Two of its
  counterexamples (a build allocated beside a longer entry of its key, and a
  buffer fill landing after a build write) have no unit test of their own
  yet.
- The check at stage P does not hide an allocation's victims in the cycle
  of the tag write, so a block checked in that cycle can be judged served
  by the entry being replaced and go unbuilt. This was found by reading the
  RTL, never seen in a run, and costs a build, never a wrong micro-op.
- Only units are laid out, never the full front end, so the paths between
  units are timed only by `make synth`. The micro-op queue is laid out at 24
  entries, not 48, the aligner and the micro-op cache data banks are past
  the 40,000-cell guide, and the micro-op cache outside its data banks is
  not laid out (doc/layout.rst). Each unit's port delays count from the
  clock's arrival at one of its own registers, so a port path may be off by
  the skew between two registers of a tree, which is bounded at 60 ps.
- The equivalence proofs of `make pnr` start registers in any state, so they
  do not check reset values, and the FTQ's proof treats as a don't-care the
  one constant x of its reference. The fakeram macros have one timing view,
  which `make pnr` reads at both corners.
- The gate-level kernel run holds the simulation-only monitor ports low, so
  the tests that time the wake or count pairs do not run on the netlist.
- The clock gate enables of the FTQ's resync flop and of the power part's
  legacy enable come from flops on the same edge, which `make elab` reports
  as two warnings. doc/microarchitecture.rst ("Gating, wake and watchdog")
  explains why the gate's latch makes both safe. The simulator's event order
  there was not inspected.
- A miss that L2 takes while a snoop of the same line is still open is
  poisoned by that snoop and fetched again. The specification allows it, and
  it costs one refetch. Random runs with a snoop every 50 cycles and L2
  latencies of 150 or 400 cycles livelock the stimulus this way (every
  refetch is snooped again), so the `mix-*` runs leave those settings out.
- The pair rule lets a block whose next block was not yet translated, taken
  by U1 from FTQ slot 1, leave the legacy issue queue alone, and a
  fall-through pair forms only when the older block finds two free credits.
  In a decode-bound loop that crosses a line (`pair_straddle`'s plain loop)
  the pair then forms 0 to 3 times per run. The loop's rate does not depend
  on it, and the test reaches the pair through a redirect.
- `test-decode_sweep` takes about 13 seconds alone, but it once exceeded the
  120-second run timeout while seven parameter builds and other jobs loaded
  the machine.
