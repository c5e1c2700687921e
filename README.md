# Tinker-UOC

Tinker-UOC is the instruction-delivery front end of an RV64GC application
core. It takes predicted fetch blocks from a branch predictor and delivers
micro-ops to rename, up to six per cycle. It is written in SystemVerilog for
one 425 MHz clock on ASAP7.

The legacy path is complete: fetch target queue, 64 KiB instruction cache,
aligner, 4-wide fusing decoder and micro-op queue. The micro-op cache and the
path controller are not built yet, so every block is delivered by the legacy
path, whatever `UOC_EN` says.

```text
                 ┌──────────────────────────── resync_pc ◄──────────────────────────┐
predictor ══2══► │ FTQ (32) │ ═► I1 I2 icache ═► fetch buffer ═► P X aligner ═► D1 D2 decoder ═► queue (48) ═6═► rename
                 │ ITLB port│      │  64 KiB, 4-way                  5 slots          4 micro-ops       │
                 │ 4 bkpts  │      ├─ L2 miss, fill, snoop                                               │
                 └────▲─────┘      └─ eviction notices (micro-op cache, not built yet)                   │
                      └──────────── release and delivered PC ◄────────────────────────────────────────────┘
```

## Features

- Fetch target queue of 32 blocks, two enqueued per cycle, page-run
  translation through the ITLB port with up to four lookups outstanding,
  four breakpoint comparators, in-order issue from registers, retention until
  a younger block's micro-op is taken, redirect, and resync from the oldest
  instruction not yet delivered.
- Instruction cache of 64 KiB, 4 ways and 64-byte lines, with way prediction
  and replay, tag and data parity with invalidate and refetch, one L2 miss
  with fill forwarding, fill errors, snoops (including ways whose tag fails
  parity), poison of a snooped miss, fence.i and eviction notices.
- Aligner with a 4-window fetch buffer on credit, a parallel-prefix boundary
  search, straddling instructions across windows and pages, and groups of up
  to five instructions across two blocks.
- Decoder for RV64GC with Zicsr and Zifencei, illegal-instruction detection,
  lui/addi, auipc/addi, auipc/jalr and slli/srli fusion, nop elimination, and
  fault, breakpoint and partial-instruction micro-ops.
- Micro-op queue of 48 entries, six written and six delivered per cycle.
- Register block with the full map (the micro-op cache and path controller
  fields are held but have no effect yet) and a C header in `include/`.

The ports, micro-op format, stream rules and registers are specified in
[doc/interface.rst](doc/interface.rst).

## Running

```sh
make test SEED=11     # reference model, aligner testbench, top-level harness
make lint             # Verilator -Wall and slang
make elab             # synthesis lint: no latches, loops, undriven or multiply driven nets
make model            # protocol models (outside CI)
make synth            # synthesis at the slow corner, with a timing and area summary
build/tk_harness --elf sw/loops/crc32.elf --commits build/sw/crc32.commits --uoc off \
  --mispredict 0.05 --l2-latency 24 --rename-stall 0.3 --seed 11
```

`.ci/run` installs what it needs and runs lint, test, elab and the mutants of
the units whose tests pass (`make mutants-ci`), each mutant against its own
named test. The times it took on a clean checkout with an empty HOME, on 8
cores shared with other jobs (load average about 40), are under known issues.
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
| collatz | 41,181 | 3.29 | missed |
| compressed | 48,653 | 3.79 | met |
| crc32 | 57,703 | 3.88 | met |
| fusion | 56,740 | 3.99 | met |
| matmul | 33,904 | 3.58 | missed |
| memcpy | 64,329 | 3.93 | met |
| nops | 55,823 | 3.91 | met |
| saxpy | 62,189 | 3.84 | met |
| sort | 48,415 | 3.82 | met |
| strings | 54,704 | 3.86 | met |

`make test` passes its 49 top-level runs, the aligner testbench and the
reference model's self-check at SEED=11, in Verilator and in the four-state
simulator (`make sim4`), and the top-level runs pass at SEED=1 to 4 as well.
`make mutants`, with each row run against its own named test, kills 18 of
the 21 mutants of the legacy units and proves three equal to the design
(M06 and M07 in a later run than the others, and the rows of the fetch
target queue before its latest change). The eight rows of the micro-op
cache and the path controller have not run yet (see
[dv/mutants/README.rst](dv/mutants/README.rst)).
`make lint` and `make elab` pass. `make model` checks the two protocol
models (1,677,030 and 811,861 states, both under a minute).

The micro-op cache targets (85% of micro-ops from the cache, 80% fewer data
reads, 5.5 micro-ops per cycle) are not measured yet, because the micro-op
cache is not built.

The miss bound is measured by the test `power_miss_bound`, from the cycle U1
sends a block to the legacy path in stream mode to the cycle the instruction
cache takes it into I1, over hit runs of 1 to 600 iterations (the idle
timer saturated in the longest).

| WAKE_CYCLES | 0 | 1 | 2 | 3 |
|---|---|---|---|---|
| worst U1 to I1, cycles (bound 4) | 1 | 2 | 3 | 4 |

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
| full front end with the micro-op cache | -1,939.8 ps | 343,862 | 84,790 um2 |
| legacy front end, before the micro-op cache joined the top level | +42.8 ps | 123,534 | 44,086 um2 |

The full design's area includes 35,087 um2 of macros (eight 256x256 and
twelve 256x32 for the instruction cache, twenty-six 128x64 for the micro-op
cache data). Every failing path of the full design ends in the micro-op
cache (see the known issues). In a trial run with the micro-op cache tags
and reuse filter held as black boxes, the rest of the
full design missed by 24.6 ps, in the aligner's group formation, and every
other unit met the clock. On the legacy front end the worst paths are the
64-bit event counters. The decoder's first stage, which was the worst path
at +35.8 ps before legality moved to its second stage, now has 374 ps to
spare.

## Known issues

- CI misses its ten-minute aim. On a clean checkout on 8 cores, with a load
  average near 40 from other jobs, `make lint` took 30 s, `make test SEED=11`
  28.5 minutes and `make elab` a few seconds. The test time goes into
  Verilator builds (the top-level harness, its parameter variants and the
  aligner testbench). On an idle machine the harness build took 3.4 minutes
  of one core and each of the 49 runs then in the suite under 5 s. The
  mutant step builds the harness once per row, and its 18 top-level rows took
  64 minutes under the same load.
- The mutant rows of the micro-op cache and the path controller (M23 to
  M30) have no status yet, and neither unit is in the CI mutant step.
  `make mutants-ci` has not been timed on the current table.
- Clock gates sit in front of the instruction cache data RAMs, the aligner
  and the decoder only. The micro-op cache data banks are not gated in
  legacy mode, although the architecture enables them only for build
  writes.
- The specification cancels a pending resync request on a redirect in the
  same cycle, except for fence.i and breakpoint writes. A watchdog request
  is held until the FTQ's resync pulse instead, so a redirect does not
  cancel it. No test aims at this case.
- Legacy instructions per cycle miss 3.6 on collatz (3.29) and matmul
  (3.58). The instruction cache reads one window per cycle, which caps the
  legacy path at the instructions per block. Collatz runs long phases of
  one-instruction blocks, and the inner loop of matmul is a block of six
  instructions and a block of one (3.5 per window). An aligner that moves two
  windows per cycle, and a deeper stage X queue, were both tried and left
  collatz at 3.32 at best and matmul at 3.58 (`make test` on trial copies), because fetch, not the aligner,
  sets the rate. Meeting the target on these kernels needs two windows per
  cycle from the instruction cache, which the architecture leaves out.
- The harness cannot see which blocks read a snooped line before the
  invalidation, and lets off every block of a line that L2 is asked for
  again after the snoop (see doc/test_plan.rst).
- `make synth` misses the 425 MHz clock by 1,939.8 ps (worst setup slack).
  The build slot grant and the legacy block report now come from flops, and
  no path from the FTQ slots through U1 is among the 2,000 worst endpoints,
  where there were 38 before (the build's candidate flags, the FORCE count).
  The worst paths run from the sfence.vma inputs into the micro-op cache's
  allocation plan (the victim, found and chosen flags of the tags), about 85
  cells deep, and the rest of the 2,000 worst come from the redirect input
  into the tags and the build buffer (about -500 ps). The tree before
  these changes measured -1,735.8 ps at the same endpoints, from
  sfence_valid_i, in logic these changes do not touch. Synthesis relaxes every
  other path while one misses by this much, so the misses elsewhere are only
  known from trial runs.
- `make coverage`, `make formal` and `make pnr` are not built yet and fail
  when run.
- Counter wrap-around is not tested.
