-- SIZE AND VARIANTS

const
  NUM_LINES:   2;  -- PA lines, both in the one modelled icache set
  NUM_WAYS:    2;
  NUM_BLOCKS:  2;  -- retained FTQ blocks
  MAX_VERSION: 1;  -- memory data versions 0 to MAX_VERSION per line

  WRITE_BUDGET: 2;  -- L2 writes (snooped) plus own stores (covered by fence.i)
  UPSET_BUDGET: 1;  -- parity upsets plus fill beats with the error flag
  RESET_BUDGET: 1;
  FENCE_BUDGET: 1;

  -- planted faults, 0 is the design
  FAULT_NONE:            0;
  FAULT_R7_GATE_FILL:    1;  -- data RAMs gate with a fill outstanding and drop its beats
  FAULT_R8_KEEP_FILL:    2;  -- L2 keeps sending a fill across a front-end reset
  FAULT_R8_KEEP_SNOOP:   3;  -- L2 keeps waiting for the ack of a snoop across a reset
  FAULT_R12_BAD_TAG:     4;  -- a snoop skips ways whose tag fails parity
  FAULT_NOTICE_LATE:     5;  -- victim eviction notice a cycle after its valid clear
  FAULT_EARLY_REISSUE:   6;  -- a poisoned miss is re-issued before its beats drain
  FAULT_POISON_FORWARD:  7;  -- a poisoned fill is still forwarded to the fetch
  FAULT_EARLY_COMPARE:   8;  -- FTQ compare runs before the icache invalidation
  FAULT_FENCE_NO_POISON: 9;  -- fence.i leaves an outstanding miss unpoisoned
  FAULT: 0;

type
  Line:     scalarset(NUM_LINES);
  Way:      scalarset(NUM_WAYS);
  Version:  0..MAX_VERSION;
  BlockIdx: 0..NUM_BLOCKS - 1;
  Beat:     1..2;

  -- bytes held somewhere, junk for bytes of no line
  Data: record
    junk:    boolean;
    line:    Line;
    version: Version;
  end;

  -- L2 side
  L2Fill: record
    busy: boolean;
    line: Line;
    beat: Beat;
  end;

  L2Snoop: record
    busy:    boolean;
    line:    Line;
    version: Version;  -- version that the write produced
  end;

  -- channels
  ReqChannel: record
    valid: boolean;
    line:  Line;
  end;

  BeatChannel: record
    valid:   boolean;
    line:    Line;  -- ghost, for the order check only
    beat:    Beat;
    version: Version;
    failed:  boolean;  -- error flag
  end;

  SnoopChannel: record
    valid: boolean;
    line:  Line;
  end;

  -- front end
  IcacheWay: record
    valid:    boolean;
    tag:      Line;
    tag_bad:  boolean;
    data_bad: boolean;
    data:     Data;
  end;

  MissState: enum { MISS_IDLE, MISS_WAIT_BEAT1, MISS_WAIT_BEAT2 };

  Miss: record
    state:    MissState;
    line:     Line;
    poisoned: boolean;
    victim:   Way;
    written:  boolean;  -- beat 1 reached the data RAM
    version:  Version;  -- beat 1 version
    failed:   boolean;
  end;

  SnoopState: enum { SNOOP_IDLE, SNOOP_LOOKUP, SNOOP_COMPARE };

  FrontSnoop: record
    state:    SnoopState;
    line:     Line;
    compared: boolean;  -- FAULT_EARLY_COMPARE only
  end;

  BlockState: enum { BLOCK_EMPTY, BLOCK_WAIT, BLOCK_READY };

  Block: record
    state:     BlockState;
    line:      Line;
    straddle:  boolean;  -- holds a straddler that began in the previous line
    has_line:  boolean;
    has_prev:  boolean;
    data:      Data;
    prev_data: Data;
    fault:     boolean;  -- access-fault micro-op
  end;

  Entry: record
    valid:        boolean;
    line:         Line;
    straddle:     boolean;
    pointer:      Way;
    prev_pointer: Way;
    data:         Data;
    prev_data:    Data;
  end;

var
  -- L2 and memory
  memory:   array [Line] of Version;
  acked:    array [Line] of Version;  -- oldest version that may still be delivered
  l2_fill:  L2Fill;
  l2_snoop: L2Snoop;

  -- channels
  req_ch:   ReqChannel;
  beat_ch:  BeatChannel;
  snoop_ch: SnoopChannel;
  ack_ch:   boolean;

  -- front end
  icache: array [Way] of IcacheWay;
  notice: array [Way] of boolean;  -- FAULT_NOTICE_LATE only
  miss:   Miss;
  snoop:  FrontSnoop;
  ftq:    array [BlockIdx] of Block;
  uoc:    Entry;
  gated:  boolean;

  -- environment budgets
  writes_left: 0..WRITE_BUDGET;
  upsets_left: 0..UPSET_BUDGET;
  resets_left: 0..RESET_BUDGET;
  fences_left: 0..FENCE_BUDGET;

-- HELPERS

-- With two lines the previous line is the other one, which keeps the lines
-- a scalarset.
function previous_line(line: Line): Line;
begin
  for l: Line do
    if l != line then
      return l;
    end;
  end;
  return line;
end;

function data_of(line: Line; version: Version): Data;
var d: Data;
begin
  d.junk := false;
  d.line := line;
  d.version := version;
  return d;
end;

function junk_data(): Data;
var d: Data;
begin
  d.junk := true;
  undefine d.line;
  undefine d.version;
  return d;
end;

function data_equal(a: Data; b: Data): boolean;
begin
  if a.junk | b.junk then
    return a.junk & b.junk;
  end;
  return a.line = b.line & a.version = b.version;
end;

function data_current(d: Data; line: Line): boolean;
begin
  return !d.junk & d.line = line & d.version >= acked[line];
end;

procedure clear_way(w: Way);
begin
  icache[w].valid := false;
  undefine icache[w].tag;
  undefine icache[w].tag_bad;
  undefine icache[w].data_bad;
  undefine icache[w].data;
end;

procedure clear_entry();
begin
  uoc.valid := false;
  undefine uoc.line;
  undefine uoc.straddle;
  undefine uoc.pointer;
  undefine uoc.prev_pointer;
  undefine uoc.data;
  undefine uoc.prev_data;
end;

procedure clear_block(b: BlockIdx);
begin
  ftq[b].state := BLOCK_EMPTY;
  undefine ftq[b].line;
  undefine ftq[b].straddle;
  undefine ftq[b].has_line;
  undefine ftq[b].has_prev;
  undefine ftq[b].data;
  undefine ftq[b].prev_data;
  undefine ftq[b].fault;
end;

procedure clear_miss();
begin
  miss.state := MISS_IDLE;
  undefine miss.line;
  undefine miss.poisoned;
  undefine miss.victim;
  undefine miss.written;
  undefine miss.version;
  undefine miss.failed;
end;

procedure clear_snoop();
begin
  snoop.state := SNOOP_IDLE;
  undefine snoop.line;
  undefine snoop.compared;
end;

procedure clear_beat_channel();
begin
  beat_ch.valid := false;
  undefine beat_ch.line;
  undefine beat_ch.beat;
  undefine beat_ch.version;
  undefine beat_ch.failed;
end;

procedure flush_ftq();
begin
  for b: BlockIdx do
    clear_block(b);
  end;
end;

-- eviction notice
procedure evict_notice(w: Way);
begin
  if uoc.valid then
    if uoc.pointer = w | (uoc.straddle & uoc.prev_pointer = w) then
      clear_entry();
    end;
  end;
end;

procedure invalidate_way(w: Way);
begin
  clear_way(w);
  evict_notice(w);
end;

procedure send_request(line: Line);
begin
  assert !req_ch.valid "request channel busy";
  req_ch.valid := true;
  req_ch.line := line;
  miss.state := MISS_WAIT_BEAT1;
  miss.line := line;
  miss.poisoned := false;
  undefine miss.victim;
  undefine miss.written;
  undefine miss.version;
  undefine miss.failed;
end;

-- poison
procedure poison_miss();
var line: Line;
begin
  if FAULT = FAULT_EARLY_REISSUE & !req_ch.valid then
    line := miss.line;
    send_request(line);
  else
    miss.poisoned := true;
  end;
end;

function block_uses(b: BlockIdx; line: Line): boolean;
begin
  return ftq[b].state != BLOCK_EMPTY
       & (ftq[b].line = line | (ftq[b].straddle & previous_line(ftq[b].line) = line));
end;

-- FTQ compare and resync
procedure snoop_compare(line: Line);
var hit: boolean;
begin
  hit := false;
  for b: BlockIdx do
    if block_uses(b, line) then
      hit := true;
    end;
  end;
  if hit then
    flush_ftq();
  end;
end;

-- A way whose tag fails parity counts as a hit, because its line is unknown.
procedure snoop_lookup(line: Line);
begin
  for w: Way do
    if icache[w].valid then
      if (icache[w].tag_bad & FAULT != FAULT_R12_BAD_TAG)
         | (icache[w].tag = line & !icache[w].tag_bad) then
        invalidate_way(w);
      end;
    end;
  end;
  if miss.state != MISS_IDLE then
    if miss.line = line then
      poison_miss();
    end;
  end;
end;

-- oldest waiting block
function oldest_wait(): 0..NUM_BLOCKS;
begin
  for b: BlockIdx do
    if ftq[b].state = BLOCK_WAIT then
      return b;
    end;
    if ftq[b].state = BLOCK_EMPTY then
      return NUM_BLOCKS;
    end;
  end;
  return NUM_BLOCKS;
end;

function entry_hit(line: Line; straddle: boolean): boolean;
begin
  return uoc.valid & uoc.line = line & uoc.straddle = straddle;
end;

function clean_hit(w: Way; line: Line): boolean;
begin
  return icache[w].valid & icache[w].tag = line & !icache[w].tag_bad & !icache[w].data_bad;
end;

function line_present(line: Line): boolean;
begin
  return exists w: Way do clean_hit(w, line) endexists;
end;

function parity_error(): boolean;
begin
  return exists w: Way do
    icache[w].valid & (icache[w].tag_bad | icache[w].data_bad)
  endexists;
end;

-- fill forward
procedure forward_fill(line: Line; d: Data; failed: boolean);
var b: 0..NUM_BLOCKS;
begin
  b := oldest_wait();
  if b != NUM_BLOCKS then
    if block_uses(b, line) then
      if failed then
        ftq[b].state := BLOCK_READY;
        ftq[b].fault := true;
      else
        if ftq[b].line = line & !ftq[b].has_line then
          ftq[b].has_line := true;
          ftq[b].data := d;
        end;
        if ftq[b].straddle & previous_line(ftq[b].line) = line & !ftq[b].has_prev then
          ftq[b].has_prev := true;
          ftq[b].prev_data := d;
        end;
        if ftq[b].has_line & ftq[b].has_prev then
          ftq[b].state := BLOCK_READY;
        end;
      end;
    end;
  end;
end;

procedure reset_front_end();
begin
  for w: Way do
    clear_way(w);
    notice[w] := false;
  end;
  clear_entry();
  flush_ftq();
  clear_miss();
  clear_snoop();
  gated := false;
end;

-- START STATE

startstate "reset"
begin
  for l: Line do
    memory[l] := 0;
    acked[l] := 0;
  end;
  l2_fill.busy := false;
  undefine l2_fill.line;
  undefine l2_fill.beat;
  l2_snoop.busy := false;
  undefine l2_snoop.line;
  undefine l2_snoop.version;
  req_ch.valid := false;
  undefine req_ch.line;
  clear_beat_channel();
  snoop_ch.valid := false;
  undefine snoop_ch.line;
  ack_ch := false;
  reset_front_end();
  writes_left := WRITE_BUDGET;
  upsets_left := UPSET_BUDGET;
  resets_left := RESET_BUDGET;
  fences_left := FENCE_BUDGET;
end;

-- PREDICTOR AND RENAME

ruleset line: Line; straddle: boolean do
  rule "predict block"
    ftq[NUM_BLOCKS - 1].state = BLOCK_EMPTY
  ==>
  var slot: BlockIdx;
  begin
    slot := NUM_BLOCKS - 1;
    for b: BlockIdx do
      if ftq[NUM_BLOCKS - 1 - b].state = BLOCK_EMPTY then
        slot := NUM_BLOCKS - 1 - b;
      end;
    end;
    ftq[slot].state := BLOCK_WAIT;
    ftq[slot].line := line;
    ftq[slot].straddle := straddle;
    ftq[slot].has_line := false;
    ftq[slot].has_prev := !straddle;
    undefine ftq[slot].data;
    undefine ftq[slot].prev_data;
    ftq[slot].fault := false;
  end;
end;

rule "deliver oldest block to rename"
  ftq[0].state = BLOCK_READY
==>
begin
  if !ftq[0].fault then
    assert data_current(ftq[0].data, ftq[0].line)
      "micro-op from stale or foreign bytes delivered";
    if ftq[0].straddle then
      assert data_current(ftq[0].prev_data, previous_line(ftq[0].line))
        "straddler from stale or foreign bytes delivered";
    end;
  end;
  for b: BlockIdx do
    if b < NUM_BLOCKS - 1 then
      ftq[b] := ftq[b + 1];
    end;
  end;
  clear_block(NUM_BLOCKS - 1);
end;

-- FETCH PATHS

rule "micro-op cache hit"
  oldest_wait() != NUM_BLOCKS
& !ftq[oldest_wait()].has_line
& entry_hit(ftq[oldest_wait()].line, ftq[oldest_wait()].straddle)
==>
var b: BlockIdx;
begin
  b := oldest_wait();
  ftq[b].state := BLOCK_READY;
  ftq[b].has_line := true;
  ftq[b].has_prev := true;
  ftq[b].data := uoc.data;
  if ftq[b].straddle then
    ftq[b].prev_data := uoc.prev_data;
  end;
end;

-- A parity error on a fetch is a miss that invalidates the failing way.
rule "legacy fetch"
  oldest_wait() != NUM_BLOCKS
& (parity_error()
   | miss.state = MISS_IDLE
   | (!ftq[oldest_wait()].has_line & line_present(ftq[oldest_wait()].line))
   | (!ftq[oldest_wait()].has_prev & line_present(previous_line(ftq[oldest_wait()].line))))
==>
var b: BlockIdx;
var need: Line;
var missing: boolean;
begin
  b := oldest_wait();
  gated := false;

  for w: Way do
    if icache[w].valid then
      if icache[w].tag_bad | icache[w].data_bad then
        invalidate_way(w);
      end;
    end;
  end;

  for w: Way do
    if clean_hit(w, ftq[b].line) & !ftq[b].has_line then
      ftq[b].has_line := true;
      ftq[b].data := icache[w].data;
    end;
    if clean_hit(w, previous_line(ftq[b].line)) & !ftq[b].has_prev then
      ftq[b].has_prev := true;
      ftq[b].prev_data := icache[w].data;
    end;
  end;

  missing := false;
  if !ftq[b].has_prev then
    need := previous_line(ftq[b].line);
    missing := true;
  elsif !ftq[b].has_line then
    need := ftq[b].line;
    missing := true;
  end;

  if !missing then
    ftq[b].state := BLOCK_READY;
  elsif miss.state = MISS_IDLE then
    send_request(need);
  end;
end;

-- The build is atomic here. The pipeline has a model of its own.
ruleset line: Line; straddle: boolean do
  rule "build micro-op cache entry"
    line_present(line)
  & (!straddle | line_present(previous_line(line)))
  & !entry_hit(line, straddle)
  ==>
  begin
    uoc.valid := true;
    uoc.line := line;
    uoc.straddle := straddle;
    undefine uoc.prev_pointer;
    undefine uoc.prev_data;
    for w: Way do
      if clean_hit(w, line) then
        uoc.pointer := w;
        uoc.data := icache[w].data;
      end;
      if straddle & clean_hit(w, previous_line(line)) then
        uoc.prev_pointer := w;
        uoc.prev_data := icache[w].data;
      end;
    end;
  end;
end;

-- POWER GATING

rule "gate icache data RAMs"
  !gated
& (miss.state = MISS_IDLE | FAULT = FAULT_R7_GATE_FILL)
==>
begin
  gated := true;
end;

-- L2

ruleset line: Line do
  rule "L2 write with back-invalidation"
    writes_left > 0 & !l2_snoop.busy & memory[line] < MAX_VERSION
  ==>
  begin
    writes_left := writes_left - 1;
    memory[line] := memory[line] + 1;
    l2_snoop.busy := true;
    l2_snoop.line := line;
    l2_snoop.version := memory[line];
    snoop_ch.valid := true;
    snoop_ch.line := line;
  end;

  rule "own store, covered by fence.i"
    writes_left > 0 & memory[line] < MAX_VERSION & fences_left > 0
  ==>
  begin
    writes_left := writes_left - 1;
    memory[line] := memory[line] + 1;
  end;
end;

rule "L2 accepts miss request"
  req_ch.valid & !l2_fill.busy
==>
begin
  l2_fill.busy := true;
  l2_fill.line := req_ch.line;
  l2_fill.beat := 1;
  req_ch.valid := false;
  undefine req_ch.line;
end;

ruleset failed: boolean do
  rule "L2 sends fill beat"
    l2_fill.busy & !beat_ch.valid & (!failed | upsets_left > 0)
  ==>
  begin
    if failed then
      upsets_left := upsets_left - 1;
    end;
    beat_ch.valid := true;
    beat_ch.line := l2_fill.line;
    beat_ch.beat := l2_fill.beat;
    beat_ch.version := memory[l2_fill.line];
    beat_ch.failed := failed;
    if l2_fill.beat = 2 then
      l2_fill.busy := false;
      undefine l2_fill.line;
      undefine l2_fill.beat;
    else
      l2_fill.beat := 2;
    end;
  end;
end;

rule "L2 receives snoop ack"
  ack_ch
==>
begin
  assert l2_snoop.busy "ack with no snoop open";
  ack_ch := false;
  if acked[l2_snoop.line] < l2_snoop.version then
    acked[l2_snoop.line] := l2_snoop.version;
  end;
  l2_snoop.busy := false;
  undefine l2_snoop.line;
  undefine l2_snoop.version;
end;

-- FILL

-- Beat 1 clears the victim and applies its notice before any data is written.
ruleset victim: Way do
  rule "fill beat 1"
    beat_ch.valid & beat_ch.beat = 1
  ==>
  begin
    assert miss.state = MISS_WAIT_BEAT1 "unexpected fill beat 1";
    assert beat_ch.line = miss.line "fill beat 1 for another request";
    miss.failed := beat_ch.failed;
    miss.version := beat_ch.version;
    if !miss.poisoned then
      miss.victim := victim;
      if FAULT = FAULT_NOTICE_LATE then
        clear_way(victim);
        notice[victim] := true;
      else
        invalidate_way(victim);
      end;
      miss.written := !gated | FAULT != FAULT_R7_GATE_FILL;
    end;
    miss.state := MISS_WAIT_BEAT2;
    clear_beat_channel();
  end;
end;

rule "fill beat 2"
  beat_ch.valid & beat_ch.beat = 2
==>
var d: Data;
var failed: boolean;
var line: Line;
begin
  assert miss.state = MISS_WAIT_BEAT2 "unexpected fill beat 2";
  assert beat_ch.line = miss.line "fill beat 2 for another request";
  line := miss.line;
  failed := miss.failed | beat_ch.failed;
  d := data_of(line, miss.version);
  if beat_ch.version < d.version then
    d.version := beat_ch.version;
  end;
  clear_beat_channel();

  if miss.poisoned then
    -- drain, then re-issue
    if FAULT = FAULT_POISON_FORWARD then
      forward_fill(line, d, failed);
    end;
    clear_miss();
    send_request(line);
  else
    if !failed then
      icache[miss.victim].valid := true;
      icache[miss.victim].tag := line;
      icache[miss.victim].tag_bad := false;
      icache[miss.victim].data_bad := false;
      if miss.written & (!gated | FAULT != FAULT_R7_GATE_FILL) then
        icache[miss.victim].data := d;
      else
        icache[miss.victim].data := junk_data();
      end;
    end;
    forward_fill(line, d, failed);
    clear_miss();
  end;
end;

rule "late eviction notice"
  exists w: Way do notice[w] endexists
==>
begin
  for w: Way do
    if notice[w] then
      evict_notice(w);
      notice[w] := false;
    end;
  end;
end;

-- SNOOP

rule "snoop accepted"
  snoop_ch.valid & snoop.state = SNOOP_IDLE
==>
begin
  snoop.state := SNOOP_LOOKUP;
  snoop.line := snoop_ch.line;
  snoop.compared := false;
  if FAULT = FAULT_EARLY_COMPARE then
    snoop_compare(snoop.line);
    snoop.compared := true;
  end;
  snoop_ch.valid := false;
  undefine snoop_ch.line;
end;

rule "snoop tag lookup"
  snoop.state = SNOOP_LOOKUP
==>
begin
  snoop_lookup(snoop.line);
  snoop.state := SNOOP_COMPARE;
end;

-- compare and ack
rule "snoop compare and ack"
  snoop.state = SNOOP_COMPARE & !ack_ch
==>
begin
  if !snoop.compared then
    snoop_compare(snoop.line);
  end;
  ack_ch := true;
  clear_snoop();
end;

-- MAINTENANCE, PARITY AND RESET

rule "fence.i"
  fences_left > 0
==>
begin
  fences_left := fences_left - 1;
  for w: Way do
    clear_way(w);
  end;
  clear_entry();
  if miss.state != MISS_IDLE & FAULT != FAULT_FENCE_NO_POISON then
    poison_miss();
  end;
  flush_ftq();
  for l: Line do
    acked[l] := memory[l];
  end;
end;

ruleset w: Way; tag_upset: boolean do
  rule "parity upset"
    upsets_left > 0 & icache[w].valid
  ==>
  begin
    upsets_left := upsets_left - 1;
    if tag_upset then
      icache[w].tag_bad := true;
    else
      icache[w].data_bad := true;
    end;
  end;
end;

-- reset, L2 abandons open transactions
rule "front-end reset"
  resets_left > 0
==>
begin
  resets_left := resets_left - 1;
  reset_front_end();
  req_ch.valid := false;
  undefine req_ch.line;
  ack_ch := false;
  for l: Line do
    acked[l] := memory[l];
  end;

  if FAULT != FAULT_R8_KEEP_FILL then
    l2_fill.busy := false;
    undefine l2_fill.line;
    undefine l2_fill.beat;
    clear_beat_channel();
  end;

  if FAULT != FAULT_R8_KEEP_SNOOP then
    l2_snoop.busy := false;
    undefine l2_snoop.line;
    undefine l2_snoop.version;
    snoop_ch.valid := false;
    undefine snoop_ch.line;
  end;
end;

-- PROPERTIES

-- ownership
invariant "one fill transaction open"
  (req_ch.valid -> !l2_fill.busy & !beat_ch.valid)
& ((req_ch.valid | l2_fill.busy | beat_ch.valid) -> miss.state != MISS_IDLE);

invariant "snoop held by exactly one side"
  l2_snoop.busy
    = (snoop_ch.valid | snoop.state != SNOOP_IDLE | ack_ch);

-- data
invariant "icache lines hold their own bytes, none older than the last ack"
  forall w: Way do
    (icache[w].valid & !icache[w].tag_bad & !icache[w].data_bad)
      -> data_current(icache[w].data, icache[w].tag)
  endforall;

invariant "entry holds no bytes older than the last ack"
  uoc.valid ->
    (data_current(uoc.data, uoc.line)
     & (uoc.straddle -> data_current(uoc.prev_data, previous_line(uoc.line))));

-- inclusion
invariant "inclusion"
  uoc.valid ->
    (icache[uoc.pointer].valid
     & icache[uoc.pointer].tag = uoc.line
     & data_equal(icache[uoc.pointer].data, uoc.data)
     & (uoc.straddle ->
          (icache[uoc.prev_pointer].valid
           & icache[uoc.prev_pointer].tag = previous_line(uoc.line)
           & data_equal(icache[uoc.prev_pointer].data, uoc.prev_data))));

invariant "no line in two ways"
  forall x: Way do forall y: Way do
    (x != y & icache[x].valid & icache[y].valid) -> icache[x].tag != icache[y].tag
  endforall endforall;

-- reachability
cover "straddler entry valid"
  uoc.valid & uoc.straddle;

cover "poisoned fill draining"
  miss.state = MISS_WAIT_BEAT2 & miss.poisoned;

cover "snoop in flight for the line being filled"
  snoop.state != SNOOP_IDLE & miss.state != MISS_IDLE & snoop.line = miss.line;

cover "tag parity error under a valid entry"
  uoc.valid & icache[uoc.pointer].tag_bad;

cover "access fault waits for delivery"
  ftq[0].state = BLOCK_READY & ftq[0].fault;

cover "icache data RAMs gated with a valid line"
  gated & exists w: Way do icache[w].valid endexists;

cover "own store not yet covered by fence.i"
  exists l: Line do memory[l] > acked[l] & !l2_snoop.busy endexists;

-- progress
liveness "open transactions drain"
  !l2_snoop.busy & miss.state = MISS_IDLE & ftq[0].state = BLOCK_EMPTY;
