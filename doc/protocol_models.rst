Protocol models
===============

The instruction cache, the L2 and the micro-op cache share one piece of
state, the set of lines whose bytes a micro-op may still be built from. We
check the protocol around it with two Murphi models before the inclusion RTL
is written. ``dv/murphi/tk_messages.m`` models the messages between the three
(miss, fill, snoop, ack, eviction notice, fence.i, reset).
``dv/murphi/tk_build.m`` models the legacy build pipeline cycle by cycle,
from the FTQ through I2, where a block reads the icache state, to the cycle
in which the build buffer sets a micro-op cache tag valid. It also holds the
micro-op cache's own rules for blocks of one start that end at different
halfwords (the serves check, replacement of a shorter entry) and the line
buffer behind the data banks.

Both models are as small as they can be while requests still collide on one
line and one way. The rules below that the models forced on us belong in
doc/interface.rst, and each counterexample names the directed test that
should cover it, or says that one is still needed.

Running
-------

``make model`` generates each checker with rumur, compiles it with
``gcc -O2 -mcx16`` into ``$(BUILD)/murphi/`` and runs it under a 300 s
timeout. rumur uses every core unless ``MURPHI_RUMUR_FLAGS`` sets
``--threads``. The target fails if a checker finds an error, leaves a cover
point unhit or runs out of time. ``make model-faults`` builds one variant per planted fault
(the ``FAULT`` constant in each model), runs it on one thread so that the trace
is a shortest one, and fails if any variant passes. Traces are left in
``$(BUILD)/murphi/faults/*.log``. Neither target runs in CI.

Results
-------

Measured with ``make model MURPHI_RUMUR_FLAGS="--colour off --threads 2"``
on a shared 8-core x86-64 host, two threads per checker. Times vary with
the host's load.

+-------------+-------------------------------+-----------+-------------+--------+
| model       | size                          | states    | rules fired | time   |
+=============+===============================+===========+=============+========+
| tk_messages | 2 lines, 2 ways, 1 entry,     | 1,677,030 | 9,589,873   | 57 s   |
|             | 2 FTQ blocks, versions 0 to 1 |           |             |        |
+-------------+-------------------------------+-----------+-------------+--------+
| tk_build    | 2 lines, 2 icache ways,       | 1,233,615 | 10,332,406  | 96 s   |
|             | 2 micro-op ways with a        |           |             |        |
|             | buffered copy each, 2 ASIDs,  |           |             |        |
|             | 2 block ends, 1 tracked block |           |             |        |
|             | and 1 other build             |           |             |        |
+-------------+-------------------------------+-----------+-------------+--------+

Before we kept translation traces to one block end and ownership traces
free of straddlers, and dropped idle buffered copies (see "Build pipeline
model"), ``tk_build`` reached 2,747,154 states and took 283 s under
``make model`` with two threads, too close to the timeout.

``make model-faults`` finds all 24 planted faults, none taking more than 3 s
of checking.

Properties
----------

Both models check the same four kinds of property.

- Ownership. One fill transaction is open at a time and only for the open
  miss. A snoop is held by exactly one side until its ack reaches the L2. A
  micro-op way allocated to a build is owned by the build alone, and no
  lookup in flight reads a row a build rewrites. No two valid entries share
  a key, which leaves out the end halfword.
- Data. After a snoop ack, a fence.i or an sfence.vma, no structure that can
  deliver holds bytes or a translation older than it. The message model also
  asserts this at delivery to rename. A line held in the line buffer is never
  older than the row it copies.
- Inclusion. A valid entry points at icache ways that hold its line, and for
  a straddler its previous line, with the data version it was built from.
- Order and progress. Fill beats arrive in order for the open request, a
  message that the receiving state does not expect is an assertion failure,
  and a tag becomes valid only after its data row is written. A liveness
  property (from every reachable state a quiet state is reachable) covers
  deadlock. Every environment budget can be spent in the start state, so a
  reset, fence.i or redirect never masks a hang.

Idle fields are undefined, lines, ways and ASIDs are scalarsets, and cover
points show that the cases the properties are about are reached.

Message model
-------------

``tk_messages.m`` has two PA lines in one icache set of two ways, one L2 with a
data version per line, one micro-op cache entry with its inclusion pointers
(two for a straddler), and two retained FTQ blocks. The L2 serves one miss
request with two beats, each with a version and an error flag, and can write a
line with a back-invalidation snoop. A store of the hart's own, covered by
fence.i, writes memory without a snoop. Parity upsets set a tag or data
parity flag on a valid way. The data RAMs can be gated at any time that the
gate condition allows.

Keying entries without their end changed no message, so this model was
left as it was.

The model leaves out:

- the build pipeline, since a build here copies a present line in one step
  (``tk_build.m`` covers it),
- more than one set, so the straddler's previous line competes for the same
  two ways (a superset of the real behaviour),
- redirects from rename and sfence.vma (the resync and fence.i flush the FTQ
  the same way),
- way prediction, the wake timing and the priority of I1 over a snoop tag
  read, since the snoop lookup can already be delayed any number of steps,
- the cycles spent in reset, since reset is one step,
- more than two writes, one upset or fill error, one reset and one fence.i
  in a trace.

Build pipeline model
--------------------

``tk_build.m`` tracks one legacy block at a time, from the FTQ through I1, I2,
P, X, D1 and D2 into the build buffer, then through its write slot, the
cycle in which its row is written and the cycle that sets the tag valid.
Each rule is one clock cycle with at most one event. The I2 read sees the
state at the start of the cycle, marks and invalidations take effect at its
end, and the block advances last. Stalls are modelled only where the plan
has them: I1 credit, the write turn and queue space after the fetch buffer,
the build write slot and the way-prediction replay at I2. The fill forward
is the one bypass.

A block has one of two ends in its window, a short and a long one, and an
entry stores the end it was built with beside its key (ASID, line and
carry-in). The short end is not a cut of the long block. The aligner checks
the block as it leaves P, and the build buffer checks it again in the write
slot. Either check keeps the block out when a valid entry with its key ends
at or after its end. An entry with its key that ends earlier is replaced.
The write slot and the tag write are one step, in which the old entry's tag
leaves and the victim is cleared, and the row is written in the next cycle.
Any way that no queued read pins can be the victim, the replaced entry's way
included.

A lookup hits any valid entry while the build waits for its slot, and pins
that entry's way while its read is queued. In a later cycle the read takes
the line buffer's copy of the row if there is one, and otherwise reads the
bank and fills the buffer in the cycle after. A row write clears the
buffer's copy in its own cycle, and fence.i clears the whole buffer. The
model drops a copy at once when its row has no valid entry, no build that
writes it and no read in flight, because nothing reads such a row before a
build writes it and clears the copy.

The events are fills of any line into any way, data parity invalidation by
another fetch, a fill with the error flag, a snoop with its ack, fence.i,
sfence.vma by ASID or for all, redirect, a micro-op lookup and the build of
another block with the tracked block's key. The icache has two ways and two
lines, the micro-op cache set has two ways with one buffered copy each, and
there are two ASIDs. Coherence events, translation events and the other
build start from separate start states.

The model leaves out:

- other blocks in flight, which appear only through their fills, parity
  finds and earlier builds, and through one build of another block with the
  tracked key, which takes a single cycle and whose victim no lookup reads,
- the time between an L2 write and its snoop, and between a page table
  change and its sfence.vma (``tk_messages.m`` covers the ack timing),
- traces that mix a snoop or sfence.vma with the other build, or a snoop
  with sfence.vma, long blocks in traces with sfence.vma and straddlers in
  traces with the other build,
- multi-line entries, so an entry's lines are valid exactly when its tag is,
  and the reuse filter, breakpoints and tag parity on snoops
  (``tk_messages.m`` covers the last),
- the taken flag and carry-out, so neither the third clause of the serves
  rule nor the taken block that ends inside an instruction is modelled,
- a short end that is a cut of the long block, since such a block is served
  and kept out by the same checks (only the drop in the write slot as the
  specification words it tells the two apart, see fault 14),
- the two plan stages before the write slot and their stale-plan holds
  (design review C10 and C11), so the slot sees the set as it stands in
  the slot cycle,
- the line buffer's replacement, since its four lines hold both rows,
- lookups that do not overlap a build waiting for its write slot,
- more than one write, one upset or fill error, one fence.i, one page table
  change, one other build and one redirect besides the redirect that follows
  sfence.vma.

A marked block is removed from the model at once, because it can no longer
reach the micro-op cache. So is a block that the aligner's check keeps out.

Rules
-----

Each rule below was needed to make the models pass. The planted fault that
breaks it is given in parentheses.

Fill and miss
~~~~~~~~~~~~~

- The first fill beat clears the victim's valid bit, and the eviction notice
  invalidates every micro-op entry that points at that way in the same cycle,
  before any data is written. The new tag becomes valid with the last beat, in
  a later cycle. The micro-op cache takes a notice every cycle, with no ready
  (tk_messages fault 5).
- A snoop or fence.i that finds the miss open poisons it. A poisoned fill is
  received to its last beat and dropped. It takes no victim if poisoned before
  beat 1, is not written, is not forwarded and its error flag is ignored.
  The request is re-issued in the cycle after the last beat and never
  earlier, because beats carry no transaction tag (faults 6, 7 and 9).
- A fill with the error flag installs nothing. A victim already cleared stays
  invalid, and the waiting block gets an access-fault micro-op and is never
  built.
- The front end does not detect a fill torn by an L2 write between its beats.
  The L2 must snoop every write to a line it has accepted a miss for, whether
  or not the fill is complete, and the snoop then poisons or invalidates.
- The icache data RAMs gate only with no miss open, a poisoned one included,
  and every fill write raises their enables (R7, fault 1). In the model either
  half of this rule alone closes the hole.

Snoop and ack
~~~~~~~~~~~~~

- A snoop invalidates its line and every way of the set whose tag fails parity,
  with an eviction notice for each (R12, fault 4).
- The FTQ compare covers each retained block's line and the previous line of a
  straddler. It is evaluated on the state after the icache invalidation, so
  that it sees every block that read the line up to the invalidation cycle
  (fault 8).
- The ack is raised at the earliest in the cycle after the tag invalidation,
  its notices and the poison, and never before the resync that the compare
  caused has flushed the FTQ and both paths.

Reset
~~~~~

- When the front end enters reset, the L2 drops the accepted request, the
  undelivered beats and the unacked snoop, and expects no ack. The front end
  drops a pending ack with its reset. A beat with no miss open or an ack with
  no snoop open is a protocol error and is asserted on both sides (R8, faults
  2 and 3).

Build
~~~~~

- An eviction notice or snoop invalidation marks the block at I2 in that cycle
  (using the way it read that cycle), the blocks in P, X, D1 and D2 and the
  build buffer (R6, faults 1 and 4).
- The aligner's carry keeps the previous line's set and way from the cycle it
  is captured, and notices compare it like a block pointer (fault 5).
- A block that missed takes the forwarded fill data and the fill's victim way
  as its pointer.
- An invalidation that hits the build's pointers or ASID in the cycle the tag
  would become valid cancels the tag write (fault 6).
- The build compares its key with the set's valid tags in its write slot,
  then allocates and invalidates the victim. The data row is written in the
  next cycle and the tag becomes valid in the one after (R1, faults 7 and
  9).
- The victim is never a way that a lookup in flight references, until that
  lookup's data read has completed (fault 8).
- In its write slot the build drops a block when a valid entry with its key
  ends at or after the block's end, whether that entry serves the block or
  has no cut at its end. Dropping only a served block, as the specification
  words the slot, lets a block captured before a longer entry's tag became
  valid allocate beside it (fault 14). The same test at the aligner only
  saves a build, and no property depends on it.
- A longer build replaces a shorter entry of its key. The old tag leaves in
  the cycle the new tags are written (fault 11). The old way is free for the
  build unless a queued read pins it, and then the build takes another way
  (fault 12). The read delivers the old entry's micro-ops from a row that is
  not rewritten. A reused old way is a victim, hidden from lookups in the
  tag write cycle (design review C10), and the model starts no lookup in
  the slot or the tag write cycle.
- A row write clears the line buffer's copy of the row in its own cycle
  (fault 13). A bank read fills the buffer in the cycle after the read, when
  its pin has already dropped, so a build granted in that cycle must write
  the row no earlier than the next one. The tag write cycle lies between
  (fault 15).
- A redirect or resync aborts the build only when the block is not yet
  complete in the build buffer. A complete build survives and stays subject to
  every compare.
- sfence.vma invalidates the entries of its ASID or all entries, marks the
  blocks from I2 to the commit cycle that carry a matching ASID, and stops
  builds until the next redirect. While stopped, the build buffer drops the
  block waiting for its write slot and every block it completes, rather than
  holding them (R6, faults 2, 3 and 10).

Counterexamples and directed tests
----------------------------------

Each counterexample below is the shortest trace for one planted fault. The
plan as first written failed only the last build case (fault 10), which we
found before planting anything. The specification's rewrite for entries
keyed without their end failed the same way, on what became fault 14. The
tests use the harness L2 (beat hold, error flag, snoop injection, reset
abandon), parity injection through the RAM models, the maintenance port and
the registers. An inclusion assertion (a valid micro-op entry implies its
pointed ways valid with the same tag) runs in every test.

tk_messages fault 1, gate with a fill open (R7)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A legacy fetch misses on line L and requests it. The data RAMs gate while the
miss is open. Both beats arrive while gated, so nothing is written, but the
tag is written valid with good parity. The waiting block gets the forwarded
bytes, and the array holds bytes of no line under L's tag.

Test: GATE_EN set, SLEEP_AFTER at its minimum, a hot loop cached except one
block on line L that misses the icache, L2 latency 200 cycles so the hit
streak passes SLEEP_AFTER with the fill open. Then clear UOC_EN for one
iteration. Expected: STATUS never shows gated with a fill open, and the
legacy pass delivers the model's stream for L.

tk_messages fault 2, L2 keeps a fill across reset (R8)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A fetch misses on L and the L2 accepts the request. The front end resets and
the L2 still owes both beats. Beat 1 then reaches a front end with no miss
open, or is taken as the first beat of the next miss to another line, which
installs L's bytes under that line's tag.

Test: miss on L, the L2 returns beat 1 and holds beat 2, reset is asserted,
and in the first cycle after reset a fetch misses on line M. Expected: the
request for M is accepted, M's fill installs M, the stream matches the model,
and the harness L2 reports no beat of the old transaction.

tk_messages fault 3, L2 keeps waiting for an ack across reset (R8)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The L2 writes L and snoops, the front end accepts the snoop and resets before
the ack. The L2 waits for an ack that nobody holds, and with the ownership
check removed the liveness property fails.

Test: snoop L, assert reset in the cycle after the snoop is accepted, then send
a second snoop in the first cycle after reset. Expected: no ack for the first
snoop, the second is accepted and acked within the snoop latency bound.

tk_messages fault 4, snoop skips a bad tag (R12)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A miss on L receives beat 1 with the old bytes, the L2 writes L and snoops,
and beat 2 completes the fill, so way 0 holds L with old bytes. An entry is
built from way 0. The snoop is accepted, a tag parity upset hits way 0, the
tag compare skips the way and the ack is sent. The entry still holds the old
bytes after the ack.

Test: a hot loop on L with its entry built, a tag parity error injected on L's
way, then an L2 write of L with a snoop. Expected: the way and the entry are
invalid before the ack, ERRINFO records the tag error, and the next iteration
delivers the new bytes.

tk_messages fault 5, eviction notice after the valid clear
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A straddling block fetches lines P and L in turn, P into way 1, and an entry
for P points at way 1. The fill for L takes way 1 as its victim. Its valid bit
clears but the notice lands a cycle later, so for that cycle a valid entry
points at an invalid way.

Test: fill a set with four hot lines whose entries are built, then miss on a
fifth line of the same set. Expected: in the cycle a victim's valid bit clears,
no entry points at it (an assertion), and the victim's new tag is valid only
in a later cycle.

tk_messages fault 6, poisoned miss re-issued early
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A miss on L is accepted by the L2 and fence.i poisons it. The request goes out
again at once while the first transaction still owes its beats, so two fill
transactions are open and the old beats would be taken for the new request.

Test: miss on L, the L2 holds both beats, a snoop of L, then the beats with the
old bytes. Expected: no second request for L before the old beat 2 is
accepted (the harness L2 asserts one open request), then one request for L
whose fill installs the new bytes.

tk_messages fault 7, poisoned fill forwarded
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A miss on L gets beat 1 with the old bytes, the L2 writes L and snoops, and
fence.i poisons the miss and resyncs. A new block for L waits for data, and
beat 2 completes the poisoned fill and forwards it. The block delivers the old
bytes after fence.i is done.

Test: miss on L with beat 1 returned and beat 2 held, a store to L by the
harness, fence.i, then beat 2. Expected: no micro-op of L from the old bytes
after the fence.i done pulse, and a second request for L.

tk_messages fault 8, FTQ compare before the invalidation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A miss on L gets beat 1 with the old bytes and the L2 writes L and snoops. The
front end compares the snoop with the FTQ when it accepts it, before the tag
lookup. A new block for L then waits for the fill, beat 2 completes it and
forwards the old bytes, the tag lookup invalidates the line, and the ack
leaves without a second compare. The block delivers the old bytes after the
ack.

Test: miss on L, beat 1 returned, snoop of L, beat 2 released in each of the
cycles between the snoop's acceptance and its ack (one run per offset).
Expected: every micro-op of L delivered after the ack carries the new bytes.

tk_messages fault 9, fence.i leaves the miss open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A miss on L gets beat 1 with the old bytes, memory changes, fence.i completes
without poisoning the miss, and beat 2 installs a line with old bytes after
fence.i is done.

Test: the stimulus of fault 7. Expected: the icache line of L after fence.i
holds the new bytes (a legacy pass with UOC_EN clear delivers them).

tk_build fault 1, no mark in the pipeline (R6)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Block W reads line L from way 1 at I2 and moves on. While W is at D2, a data
parity error found by another fetch invalidates way 1 and its notice is sent,
but only the build buffer compares it. W reaches the build buffer, wins a
write slot and commits an entry pointing at the invalid way 1. A refill of L
into way 0 and a snoop of L would then leave W's entry delivering old bytes.

Test: W eligible for a build (filter bit set), rename stalled so that W sits
between P and D2, a data parity error injected on W's way and found by a
younger fetch of L, the refill landing in another way, then rename released,
then an L2 write of L with a snoop. Expected: W is not built (the abort counter
counts it), and after the ack W's window delivers the new bytes.

tk_build fault 2, sfence.vma does not mark
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A block of ASID A has been granted its write slot when sfence.vma for A
arrives. The entries of A are cleared, but the pending commit is not marked
and sets its tag valid with the old translation.

Test: a block of ASID A that is built, with sfence.vma for A and a new mapping
in the ITLB issued at each cycle offset from the block's D2 exit to three
cycles after its commit (one run per offset). Expected: no valid entry of A
after the done pulse, and the windows of A deliver the new mapping's bytes
after the redirect.

tk_build fault 3, sfence.vma does not stop builds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A block of ASID A is translated and waits in the FTQ, where it has no ASID
compare. sfence.vma for A arrives in the cycle the block is issued to I1, and
the block is built with the old translation.

Test: several blocks of ASID A in the FTQ, sfence.vma for A with a new
mapping, and the core's redirect delayed until those blocks have passed D2.
Expected: the build counter does not move until the redirect, and the stream
after it uses the new mapping.

tk_build fault 4, mark misses the block at I2
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

W is at I2 reading L from way 1 in the cycle a parity invalidation of way 1
sends its notice. The mark skips I2, and W is built pointing at the invalid way.

Test: the injected parity find of fault 1 swept across the cycles around W's
I2 (one run per offset). Expected: the inclusion assertion holds and W is
either not built or built from the refilled way.

tk_build fault 5, straddler's previous line not compared
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A straddling block of line L takes its first halfword from line P in way 1. In
its commit cycle a parity invalidation of way 1 is compared with the block's
own pointer only, and the entry commits with its second pointer at an invalid
way.

Test: a loop whose hot window starts with a 32-bit straddler from line P, a
parity error on P's way injected at each cycle offset between the previous
block's I2 and the straddler's commit. Expected: the inclusion assertion holds
on the second pointer and the entry is rebuilt after the refill.

tk_build fault 6, invalidation in the commit cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The build has written its data row. In the next cycle, the one that sets the
tag valid, a parity invalidation hits the block's way and the abort compare
is not active, so the entry becomes valid pointing at an invalid way.

Test: the sweep of fault 5 on a block without a straddler, with the offset
around the commit cycle. Expected: as for fault 5.

tk_build fault 7, tag valid before data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The build sets the tag valid in its write slot and writes the data a cycle
later, so for one cycle a lookup can hit a row that holds another entry.

Test (micro-op cache testbench): a build commit with a lookup of the same key
in every cycle from the write slot on. Expected: the first hit returns the new
micro-ops, and no hit returns the previous contents of the row.

tk_build fault 8, victim read by a lookup in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An entry of ASID 1 on line L is built in way 0. A block of ASID 0 on L waits
for its write slot while a lookup hits way 0, and the build takes way 0 as its
victim before the lookup has read its data.

Test (micro-op cache testbench): two entries in opposite banks delayed by a
bank conflict so that a hit's U2/U3 read lags, and a build granted its write
slot in that window. Expected: the build's victim is never the way being
read, and the lookup delivers its own entry's micro-ops.

tk_build fault 9, no key compare (R1)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Block W passes the aligner's check with no entry of its key. While W is at
D2, another block with W's key and end commits its entry in way 0. W then
allocates way 1 without comparing its key, so two entries share one key.

Test: the loop H, M, T of design review case R1, with M missing in stream mode.
Expected: at most one entry per key (an assertion), and T hits after its
first build.

tk_build fault 10, stopped builds held for the redirect
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This is the plan as first written, which found it. A block of ASID 1 leaves
the FTQ for I1 in the cycle sfence.vma for ASID 1 arrives, so it carries no
ASID to compare. It reaches the build buffer while builds are stopped and
waits there. The redirect does not cut it short, because it is complete, and
it clears the stop. The block then commits with the old translation.

Test: a block of ASID A issued in the cycle of sfence.vma for A, with a new
mapping, and the core's redirect delayed until the block is complete in the
build buffer. Expected: the block is not built (the abort counter counts it),
and after the redirect the windows of A deliver the new mapping's bytes.

tk_build fault 11, old tag kept beside the new
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An entry of the short block of key K is valid in way 0. The long block of K
is built into way 1 and leaves the short entry valid, so two entries share
K when the new tag becomes valid.

Test: ``replace_in_flight`` (on another branch), whose loop takes the short
block for a phase and then the long one, with the one-entry-per-key
assertion. Expected: the short entry's tag is invalid from the cycle the
long entry's tag is written.

tk_build fault 12, replaced way taken while a read pins it
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The short entry of K is valid in way 0 and the long block of K waits for its
write slot. A lookup hits way 0 and queues its read. The slot takes way 0
because the replaced entry's way counts as free, and the row is written
before the read, which returns the long entry's micro-ops for the short
block.

Test (micro-op cache testbench): ``replace_read_in_flight`` (on another
branch). Expected: the build does not take a way that the queued read pins,
and the read delivers the short entry's micro-ops.

tk_build fault 13, line buffer copy kept by a row write
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The short entry of K in way 0 is read from its bank and the line lands in
the line buffer. The long block of K replaces it into way 0 and writes the
row without clearing the buffered copy. A later hit on the long entry would
take the short entry's line from the buffer.

Test: ``buffer_rewrite`` (on another branch), which rebuilds entries into
rows whose old copies were buffered. Expected: no micro-op of an old entry
is delivered after the row is rewritten.

tk_build fault 14, write slot drops only a served block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This is the specification as first written, which the model found. The
short block W of K passes the aligner's check while no entry has K. While W
is at D2, the build of the long block of K commits its entry in way 0, and
W's end is no cut of it. In W's write slot the long entry neither serves W
nor ends earlier, so W allocates way 1 and two entries share K.

Test: a micro-op cache unit test is needed, with a long entry of K that has
no cut at W's end becoming valid between W's check at the aligner and its
write slot. Expected: W is dropped in its slot (the abort counter counts
it) and one entry has K. The top-level test ``prefix_pair_first`` (on
another branch) meets this order only by chance.

tk_build fault 15, data row written in the slot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The short entry of K in way 0 is looked up, and its read takes the bank in
the cycle before the long block of K gets its write slot. The pin drops with
the read, and the slot takes way 0, writes the row and clears the buffer.
The fill from the read lands after the clear, so the buffer holds the short
entry's line for the long entry's row.

Test: a micro-op cache unit test is needed, with a build granted in each
cycle from its victim row's bank read to two cycles after it (one run per
offset). Expected: the line buffer holds no copy of the row after the
write, and a hit on the new entry returns its own micro-ops.

Reference
---------

The coherence property follows the checker in "Formal Verification of
Macro-op Cache for Arm Cortex-A77, and its Successor CPU", section "Coherence
Checking Between Instr Cache and Macro-op cache", which reports its corner
cases (victimizations followed by fills with parity errors and L2 snoops) in
section "Bugs Found by Coherence Checker".
