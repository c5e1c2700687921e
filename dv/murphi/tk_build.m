-- SIZE AND VARIANTS

const
  NUM_LINES:   2;  -- PA lines, both in the one modelled icache set
  NUM_WAYS:    2;  -- icache ways
  NUM_UWAYS:   2;  -- micro-op cache ways of the one modelled set
  NUM_ASIDS:   2;
  MAX_VERSION: 1;  -- memory data and translation versions

  -- Coherence and translation events start from separate start states, so
  -- they never meet in one trace.
  WRITE_BUDGET:    1;  -- L2 writes, each seen by the front end as its snoop
  UPSET_BUDGET:    1;  -- parity invalidations plus fills with the error flag
  FENCE_BUDGET:    1;
  REMAP_BUDGET:    1;  -- page table changes, each seen as its sfence.vma
  REDIRECT_BUDGET: 1;  -- translation start state, besides the one after sfence.vma
  OTHER_BUILD_BUDGET: 1;  -- ownership start state, builds of another block of the tracked key

  -- The short block's end is not a cut of the long block. With a cut the
  -- short block is served and kept out of the build in the same places.
  SHORT_IS_CUT: false;

  -- planted faults, 0 is the design
  FAULT_NONE:            0;
  FAULT_R6_NO_MARK:      1;  -- notices mark only the build buffer, not I2 to D2
  FAULT_R6_SFENCE_MARK:  2;  -- sfence.vma does not mark in-flight blocks
  FAULT_R6_SFENCE_STOP:  3;  -- sfence.vma does not stop builds until the redirect
  FAULT_MARK_SKIPS_I2:   4;  -- the mark misses the block reading at I2 that cycle
  FAULT_CARRY_POINTER:   5;  -- the straddler's previous-line pointer is not compared
  FAULT_COMMIT_RACE:     6;  -- an invalidation in the commit cycle does not abort
  FAULT_TAG_FIRST:       7;  -- tag valid in the write cycle, data a cycle later
  FAULT_VICTIM_LOOKUP:   8;  -- the victim may be a way a lookup in flight reads
  FAULT_R1_NO_DEDUP:     9;  -- no key compare before allocation
  FAULT_SFENCE_HOLD:    10;  -- stopped builds are held for the redirect, not dropped
  FAULT_OLD_TAGS_KEPT:  11;  -- a replacing build leaves the shorter entry valid
  FAULT_REPLACE_PINNED: 12;  -- the replaced entry's way is free even while a read pins it
  FAULT_BUFFER_KEPT:    13;  -- a row write leaves the line buffer's copy of the row
  FAULT_SERVED_ONLY:    14;  -- the write slot drops only a served block
  FAULT_ROW_IN_SLOT:    15;  -- the data row is written in the slot, with the tags
  FAULT: 0;

type
  Line:    scalarset(NUM_LINES);
  Way:     scalarset(NUM_WAYS);
  UopWay:  scalarset(NUM_UWAYS);
  Asid:    scalarset(NUM_ASIDS);
  Version: 0..MAX_VERSION;

  IcacheWay: record
    valid:   boolean;
    tag:     Line;
    version: Version;
  end;

  -- tag plus the state of its data row, keyed without its end
  UopEntry: record
    valid:         boolean;
    asid:          Asid;
    line:          Line;
    straddle:      boolean;
    long:          boolean;  -- ends at the later of the two block ends
    pointer:       Way;
    prev_pointer:  Way;
    version:       Version;
    prev_version:  Version;
    translation:   Version;
    written:       boolean;  -- data row holds this entry
  end;

  -- tracked legacy block
  Stage: enum {
    ST_NONE,
    ST_FTQ,      -- translated, not yet issued
    ST_I1,
    ST_I2,       -- reads valid bits, tags and data
    ST_FILL,     -- missed, waits for the forwarded fill
    ST_P,
    ST_X,
    ST_D1,
    ST_D2,
    ST_COLLECT,  -- build buffer holds the first decode group
    ST_READY,    -- build buffer complete, waits for its write slot
    ST_TAGS,     -- tags written and the old ones gone, data row not yet written
    ST_WRITE     -- data row written, tag not yet valid
  };

  Block: record
    stage:        Stage;
    asid:         Asid;
    line:         Line;
    straddle:     boolean;
    long:         boolean;
    translation:  Version;
    pointer:      Way;
    version:      Version;
    prev_pointer: Way;      -- carry from the previous line
    prev_version: Version;
    uop_way:      UopWay;
  end;

  FillState: enum { FILL_IDLE, FILL_REQUEST, FILL_DATA };

  Fill: record
    state:        FillState;
    line:         Line;
    victim:       Way;
    version:      Version;
    for_block:    boolean;
    poisoned:     boolean;
  end;

  -- A queued read pins its way until the line is read. A bank read fills the
  -- line buffer one cycle later.
  LookupPhase: enum { LOOKUP_IDLE, LOOKUP_QUEUED, LOOKUP_LANDING };

  Lookup: record
    phase:       LookupPhase;
    way:         UopWay;
    row_written: boolean;  -- a build wrote the row since the read was queued
  end;

  -- line buffer copy of each row
  BufferCopy: enum { BUFFER_EMPTY, BUFFER_CURRENT, BUFFER_STALE };

  -- fixed by the start state
  TraceKind: enum { TRACE_COHERENCE, TRACE_TRANSLATION, TRACE_OWNERSHIP };

var
  trace_kind:    TraceKind;
  memory:        array [Line] of Version;
  translation:   array [Asid] of Version;

  icache:        array [Way] of IcacheWay;
  uoc:           array [UopWay] of UopEntry;
  block:         Block;
  fill:          Fill;
  lookup:        Lookup;
  line_buffer:   array [UopWay] of BufferCopy;
  build_stopped: boolean;

  writes_left:    0..WRITE_BUDGET;
  upsets_left:    0..UPSET_BUDGET;
  fences_left:    0..FENCE_BUDGET;
  remaps_left:    0..REMAP_BUDGET;
  redirects_left: 0..REDIRECT_BUDGET;
  other_builds_left: 0..OTHER_BUILD_BUDGET;

-- HELPERS

function previous_line(line: Line): Line;
begin
  for l: Line do
    if l != line then
      return l;
    end;
  end;
  return line;
end;

function line_present(line: Line): boolean;
begin
  return exists w: Way do icache[w].valid & icache[w].tag = line endexists;
end;

function way_of(line: Line): Way;
var result: Way;
begin
  undefine result;
  for w: Way do
    if icache[w].valid & icache[w].tag = line then
      result := w;
    end;
  end;
  return result;
end;

-- stage order
function depth(s: Stage): 0..12;
begin
  switch s
  case ST_NONE:    return 0;
  case ST_FTQ:     return 1;
  case ST_I1:      return 2;
  case ST_I2:      return 3;
  case ST_FILL:    return 4;
  case ST_P:       return 5;
  case ST_X:       return 6;
  case ST_D1:      return 7;
  case ST_D2:      return 8;
  case ST_COLLECT: return 9;
  case ST_READY:   return 10;
  case ST_TAGS:    return 11;
  case ST_WRITE:   return 12;
  end;
  return 0;
end;

-- stall and replay points
function go_matters(): boolean;
begin
  switch block.stage
  case ST_FTQ, ST_I2, ST_P, ST_X, ST_D1, ST_D2, ST_COLLECT:
    return true;
  else
    return false;
  end;
end;

function in_build_buffer(): boolean;
begin
  return depth(block.stage) >= depth(ST_COLLECT);
end;

function carries_pointer(): boolean;
begin
  return depth(block.stage) >= depth(ST_I2) & !isundefined(block.pointer);
end;

function carries_prev(): boolean;
begin
  return depth(block.stage) >= depth(ST_I1) & block.straddle;
end;

function carries_asid(): boolean;
begin
  return depth(block.stage) >= depth(ST_I2);
end;

procedure clear_uop(u: UopWay);
begin
  uoc[u].valid := false;
  undefine uoc[u].asid;
  undefine uoc[u].line;
  undefine uoc[u].straddle;
  undefine uoc[u].long;
  undefine uoc[u].pointer;
  undefine uoc[u].prev_pointer;
  undefine uoc[u].version;
  undefine uoc[u].prev_version;
  undefine uoc[u].translation;
  undefine uoc[u].written;
end;

procedure clear_way(w: Way);
begin
  icache[w].valid := false;
  undefine icache[w].tag;
  undefine icache[w].version;
end;

procedure drop_block();
begin
  if block.stage = ST_FILL then
    fill.for_block := false;
  end;
  if block.stage = ST_TAGS | block.stage = ST_WRITE then
    if !uoc[block.uop_way].valid then
      clear_uop(block.uop_way);
    end;
  end;
  block.stage := ST_NONE;
  undefine block.asid;
  undefine block.line;
  undefine block.straddle;
  undefine block.long;
  undefine block.translation;
  undefine block.pointer;
  undefine block.version;
  undefine block.prev_pointer;
  undefine block.prev_version;
  undefine block.uop_way;
end;

-- KEYS AND SERVED BLOCKS

function same_key(u: UopWay): boolean;
begin
  return uoc[u].valid & uoc[u].asid = block.asid & uoc[u].line = block.line
         & uoc[u].straddle = block.straddle;
end;

function serves(u: UopWay): boolean;
begin
  return same_key(u) & (uoc[u].long = block.long | (uoc[u].long & SHORT_IS_CUT));
end;

-- Entries with the block's key that do not end earlier keep it out of the
-- build, served or not.
function kept_out(u: UopWay): boolean;
begin
  return same_key(u) & (uoc[u].long | !block.long);
end;

function replaced(u: UopWay): boolean;
begin
  return same_key(u) & !uoc[u].long & block.long;
end;

function pinned(u: UopWay): boolean;
begin
  return lookup.phase = LOOKUP_QUEUED & lookup.way = u;
end;

function read_by_lookup(u: UopWay): boolean;
begin
  return lookup.phase != LOOKUP_IDLE & lookup.way = u;
end;

-- A row write clears the buffered copy of the row in its own cycle.
procedure write_row(u: UopWay);
begin
  uoc[u].written := true;
  if line_buffer[u] != BUFFER_EMPTY then
    if FAULT = FAULT_BUFFER_KEPT then
      line_buffer[u] := BUFFER_STALE;
    else
      line_buffer[u] := BUFFER_EMPTY;
    end;
  end;
  if read_by_lookup(u) then
    lookup.row_written := true;
  end;
end;

-- A marked block can no longer reach the micro-op cache, so the model drops it.
procedure evict_notice(w: Way);
var hit: boolean;
begin
  for u: UopWay do
    if uoc[u].valid then
      if uoc[u].pointer = w | (uoc[u].straddle & uoc[u].prev_pointer = w) then
        clear_uop(u);
      end;
    end;
  end;

  hit := false;
  if carries_pointer() then
    if (block.stage != ST_I2 | FAULT != FAULT_MARK_SKIPS_I2) & block.pointer = w then
      hit := true;
    end;
  end;
  if carries_prev() & FAULT != FAULT_CARRY_POINTER then
    if block.prev_pointer = w then
      hit := true;
    end;
  end;
  if block.stage = ST_WRITE & FAULT = FAULT_COMMIT_RACE then
    hit := false;
  end;
  if FAULT = FAULT_R6_NO_MARK & !in_build_buffer() then
    hit := false;
  end;
  if hit then
    drop_block();
  end;
end;

procedure invalidate_way(w: Way);
begin
  clear_way(w);
  evict_notice(w);
end;

-- A block complete in the build buffer is not cut short and survives.
procedure flush_block();
begin
  if block.stage != ST_NONE & depth(block.stage) < depth(ST_READY) then
    drop_block();
  end;
end;

-- I2 read, state at the start of the cycle
procedure read_at_i2();
begin
  if block.stage = ST_I2 then
    if line_present(block.line) then
      block.pointer := way_of(block.line);
      block.version := icache[block.pointer].version;
    end;
  end;
end;

-- A clear go is a stall where the plan allows one (I1 credit, write turn and
-- queue space after the fetch buffer, build write slot) or a replay at I2.
procedure advance(go: boolean; i1_free: boolean);
begin
  switch block.stage
  case ST_FTQ:
    if go & i1_free then
      if block.straddle then
        -- carry from the previous block's I2
        if line_present(previous_line(block.line)) then
          block.prev_pointer := way_of(previous_line(block.line));
          block.prev_version := icache[block.prev_pointer].version;
          block.stage := ST_I1;
        end;
      else
        block.stage := ST_I1;
      end;
    end;
  case ST_I1:
    block.stage := ST_I2;
  case ST_I2:
    if isundefined(block.pointer) then
      block.stage := ST_FILL;
    elsif go then
      block.stage := ST_P;
    else
      undefine block.pointer;
      undefine block.version;
      block.stage := ST_I1;
    end;
  case ST_FILL:
    if line_present(block.line) then
      block.stage := ST_I1;
    elsif fill.state = FILL_IDLE then
      fill.state := FILL_REQUEST;
      fill.line := block.line;
      fill.for_block := true;
      fill.poisoned := false;
    end;
  case ST_P:
    -- check at the aligner
    if go then
      if exists u: UopWay do kept_out(u) endexists then
        drop_block();
      else
        block.stage := ST_X;
      end;
    end;
  case ST_X:
    if go then block.stage := ST_D1; end;
  case ST_D1:
    if go then block.stage := ST_D2; end;
  case ST_D2:
    if go then block.stage := ST_COLLECT; end;
  case ST_COLLECT:
    if go then
      if build_stopped & FAULT != FAULT_SFENCE_HOLD then
        drop_block();
      else
        block.stage := ST_READY;
      end;
    end;
  case ST_TAGS:
    write_row(block.uop_way);
    block.stage := ST_WRITE;
  case ST_WRITE:
    uoc[block.uop_way].valid := true;
    drop_block();
  else
  end;
end;

function owned_by_build(u: UopWay): boolean;
begin
  return (block.stage = ST_TAGS | block.stage = ST_WRITE) & block.uop_way = u;
end;

procedure end_lookup();
begin
  lookup.phase := LOOKUP_IDLE;
  undefine lookup.way;
  undefine lookup.row_written;
end;

-- A fill read last cycle lands in the line buffer. A queued read takes the
-- buffered copy of its row or reads the bank when read is set.
procedure step_lookup(read: boolean);
begin
  if lookup.phase = LOOKUP_LANDING then
    if lookup.row_written then
      line_buffer[lookup.way] := BUFFER_STALE;
    else
      line_buffer[lookup.way] := BUFFER_CURRENT;
    end;
    end_lookup();
  elsif lookup.phase = LOOKUP_QUEUED & read then
    assert !lookup.row_written "lookup in flight read a row rewritten by a build";
    if line_buffer[lookup.way] = BUFFER_EMPTY then
      lookup.phase := LOOKUP_LANDING;
    else
      end_lookup();
    end;
  end;

  -- Nothing reads a row with no valid entry before a build writes it, and the
  -- write clears the copy, so the model forgets such a copy at once.
  for u: UopWay do
    if line_buffer[u] = BUFFER_CURRENT & !uoc[u].valid & !owned_by_build(u)
       & !read_by_lookup(u) then
      line_buffer[u] := BUFFER_EMPTY;
    end;
  end;
end;

-- START STATE

procedure reset_all();
begin
  for l: Line do
    memory[l] := 0;
  end;
  for a: Asid do
    translation[a] := 0;
  end;
  for w: Way do
    clear_way(w);
  end;
  for u: UopWay do
    clear_uop(u);
  end;
  block.stage := ST_FTQ;
  drop_block();
  fill.state := FILL_IDLE;
  undefine fill.line;
  undefine fill.victim;
  undefine fill.version;
  undefine fill.for_block;
  undefine fill.poisoned;
  end_lookup();
  for u: UopWay do
    line_buffer[u] := BUFFER_EMPTY;
  end;
  build_stopped := false;
  writes_left := 0;
  upsets_left := 0;
  fences_left := 0;
  remaps_left := 0;
  redirects_left := 0;
  other_builds_left := 0;
end;

startstate "coherence: snoop, parity, refill, fence.i"
begin
  reset_all();
  trace_kind := TRACE_COHERENCE;
  writes_left := WRITE_BUDGET;
  upsets_left := UPSET_BUDGET;
  fences_left := FENCE_BUDGET;
end;

startstate "translation: page table change, sfence.vma, redirect"
begin
  reset_all();
  trace_kind := TRACE_TRANSLATION;
  remaps_left := REMAP_BUDGET;
  redirects_left := REDIRECT_BUDGET;
end;

startstate "ownership: another build of the tracked key"
begin
  reset_all();
  trace_kind := TRACE_OWNERSHIP;
  other_builds_left := OTHER_BUILD_BUDGET;
end;

-- CYCLES
-- Each rule is one clock cycle with at most one event. The I2 read comes first
-- and the advance last.

ruleset go: boolean; lookup_step: boolean do

  rule "cycle"
    (go | go_matters()) & (!lookup_step | lookup.phase = LOOKUP_QUEUED)
  ==>
  begin
    read_at_i2();
    advance(go, true);
    step_lookup(lookup_step);
  end;

  -- PREDICTOR AND TRANSLATION

  ruleset asid: Asid; line: Line; straddle: boolean; long: boolean do
    -- Translation traces keep one end and ownership traces no straddler.
    rule "cycle, block enters FTQ"
      block.stage = ST_NONE
    & (!long | trace_kind != TRACE_TRANSLATION)
    & (!straddle | trace_kind != TRACE_OWNERSHIP)
    & (go | go_matters()) & (!lookup_step | lookup.phase = LOOKUP_QUEUED)
    ==>
    begin
      step_lookup(lookup_step);
      block.stage := ST_FTQ;
      block.asid := asid;
      block.line := line;
      block.straddle := straddle;
      block.long := long;
      block.translation := translation[asid];
    end;
  end;

  -- MICRO-OP CACHE LOOKUP

  ruleset u: UopWay do
    -- Only a lookup in flight at a write slot can meet the build.
    rule "cycle, U1 hit starts a lookup"
      uoc[u].valid & lookup.phase = LOOKUP_IDLE & block.stage = ST_READY
    & (go | go_matters()) & !lookup_step
    ==>
    begin
      read_at_i2();
      advance(go, true);
      lookup.phase := LOOKUP_QUEUED;
      lookup.way := u;
      lookup.row_written := false;
    end;
  end;

  -- FILL

  ruleset line: Line do
    rule "cycle, another block misses"
      fill.state = FILL_IDLE & !line_present(line)
    & (go | go_matters()) & (!lookup_step | lookup.phase = LOOKUP_QUEUED)
    ==>
    begin
      read_at_i2();
      fill.state := FILL_REQUEST;
      fill.line := line;
      fill.for_block := false;
      fill.poisoned := false;
      advance(go, true);
      step_lookup(lookup_step);
    end;
  end;

  -- Fill writes steal I1. The victim clears with its notice in one cycle.
  ruleset victim: Way do
    rule "cycle, fill data written"
      fill.state = FILL_REQUEST
    & (fill.poisoned | !line_present(fill.line))
    & (go | go_matters()) & (!lookup_step | lookup.phase = LOOKUP_QUEUED)
    ==>
    begin
      read_at_i2();
      fill.version := memory[fill.line];
      if !fill.poisoned then
        fill.victim := victim;
        invalidate_way(victim);
      end;
      fill.state := FILL_DATA;
      advance(go, false);
      step_lookup(lookup_step);
    end;
  end;

  ruleset failed: boolean do
    rule "cycle, fill tag written"
      fill.state = FILL_DATA & (!failed | upsets_left > 0)
    & (go | go_matters()) & (!lookup_step | lookup.phase = LOOKUP_QUEUED)
    ==>
    begin
      read_at_i2();
      if failed then
        upsets_left := upsets_left - 1;
      end;
      if fill.poisoned then
        fill.state := FILL_REQUEST;
        fill.poisoned := false;
        undefine fill.victim;
        undefine fill.version;
        advance(go, false);
      else
        if !failed then
          icache[fill.victim].valid := true;
          icache[fill.victim].tag := fill.line;
          icache[fill.victim].version := fill.version;
        end;
        -- forward, pointer is the victim
        if fill.for_block & block.stage = ST_FILL then
          if failed then
            drop_block();
          else
            block.pointer := fill.victim;
            block.version := fill.version;
            block.stage := ST_P;
          end;
        else
          advance(go, false);
        end;
        fill.state := FILL_IDLE;
        undefine fill.line;
        undefine fill.victim;
        undefine fill.version;
        undefine fill.for_block;
        undefine fill.poisoned;
      end;
      step_lookup(lookup_step);
    end;
  end;

  -- PARITY

  ruleset w: Way do
    rule "cycle, data parity error invalidates a way"
      upsets_left > 0 & icache[w].valid
    & (go | go_matters()) & (!lookup_step | lookup.phase = LOOKUP_QUEUED)
    ==>
    begin
      read_at_i2();
      upsets_left := upsets_left - 1;
      invalidate_way(w);
      advance(go, true);
      step_lookup(lookup_step);
    end;
  end;

  -- SNOOP
  -- The L2 write is folded into the snoop's cycle, which the front end cannot
  -- tell apart. The ack leaves in this cycle.

  ruleset line: Line do
    rule "cycle, snoop with ack"
      writes_left > 0 & memory[line] < MAX_VERSION
    & (go | go_matters()) & (!lookup_step | lookup.phase = LOOKUP_QUEUED)
    ==>
    begin
      read_at_i2();
      writes_left := writes_left - 1;
      memory[line] := memory[line] + 1;
      for w: Way do
        if icache[w].valid & icache[w].tag = line then
          invalidate_way(w);
        end;
      end;
      if fill.state != FILL_IDLE then
        if fill.line = line then
          fill.poisoned := true;
        end;
      end;
      if block.stage != ST_NONE then
        if block.line = line | (block.straddle & previous_line(block.line) = line) then
          flush_block();
        end;
      end;
      advance(go, true);
      step_lookup(lookup_step);
    end;
  end;

  -- TRANSLATION MAINTENANCE
  -- A page table change is folded into the sfence.vma that follows it.

  ruleset asid: Asid; all: boolean do
    rule "cycle, sfence.vma with ack"
      remaps_left > 0 & translation[asid] < MAX_VERSION
    & (go | go_matters()) & (!lookup_step | lookup.phase = LOOKUP_QUEUED)
    ==>
    begin
      read_at_i2();
      remaps_left := remaps_left - 1;
      translation[asid] := translation[asid] + 1;
      for u: UopWay do
        if uoc[u].valid then
          if all | uoc[u].asid = asid then
            clear_uop(u);
          end;
        end;
      end;
      if FAULT != FAULT_R6_SFENCE_MARK & carries_asid() then
        if all | block.asid = asid then
          drop_block();
        end;
      end;
      -- Stopped builds are dropped, not held. A held block would survive the
      -- redirect and build with the old translation.
      if FAULT != FAULT_R6_SFENCE_STOP then
        build_stopped := true;
        if block.stage = ST_READY & FAULT != FAULT_SFENCE_HOLD then
          drop_block();
        end;
      end;
      advance(go, true);
      step_lookup(lookup_step);
    end;
  end;

  -- FENCE.I AND REDIRECT

  rule "cycle, fence.i"
    fences_left > 0
  & (go | go_matters()) & (!lookup_step | lookup.phase = LOOKUP_QUEUED)
  ==>
  begin
    read_at_i2();
    fences_left := fences_left - 1;
    for w: Way do
      clear_way(w);
    end;
    for u: UopWay do
      clear_uop(u);
      line_buffer[u] := BUFFER_EMPTY;
    end;
    if fill.state != FILL_IDLE then
      fill.poisoned := true;
    end;
    drop_block();
    step_lookup(lookup_step);
  end;

  -- redirect, always available after sfence.vma
  rule "cycle, redirect"
    (redirects_left > 0 | build_stopped)
  & (go | go_matters()) & (!lookup_step | lookup.phase = LOOKUP_QUEUED)
  ==>
  begin
    read_at_i2();
    if !build_stopped then
      redirects_left := redirects_left - 1;
    end;
    flush_block();
    build_stopped := false;
    advance(go, true);
    step_lookup(lookup_step);
  end;

end;

-- BUILD WRITE SLOT
-- U1 is held for this cycle and the victims are hidden in the next, so no
-- lookup starts. The slot and the tag write are one step.

function victim_allowed(victim: UopWay): boolean;
begin
  if !pinned(victim) | FAULT = FAULT_VICTIM_LOOKUP then
    return true;
  end;
  return FAULT = FAULT_REPLACE_PINNED & replaced(victim);
end;

ruleset victim: UopWay; lookup_step: boolean do
  rule "cycle, build buffer write slot"
    block.stage = ST_READY
  & !build_stopped
  & victim_allowed(victim)
  & (!lookup_step | lookup.phase = LOOKUP_QUEUED)
  ==>
  var drop: boolean;
  begin
    -- check before allocation
    drop := false;
    for u: UopWay do
      if FAULT = FAULT_SERVED_ONLY then
        if serves(u) then
          drop := true;
        end;
      elsif kept_out(u) then
        drop := true;
      end;
    end;
    if FAULT = FAULT_R1_NO_DEDUP then
      drop := false;
    end;

    if drop then
      drop_block();
    else
      -- old tags leave with the new tag write
      if FAULT != FAULT_R1_NO_DEDUP & FAULT != FAULT_OLD_TAGS_KEPT then
        for u: UopWay do
          if replaced(u) then
            clear_uop(u);
          end;
        end;
      end;

      clear_uop(victim);
      uoc[victim].asid := block.asid;
      uoc[victim].line := block.line;
      uoc[victim].straddle := block.straddle;
      uoc[victim].long := block.long;
      uoc[victim].pointer := block.pointer;
      uoc[victim].version := block.version;
      if block.straddle then
        uoc[victim].prev_pointer := block.prev_pointer;
        uoc[victim].prev_version := block.prev_version;
      end;
      uoc[victim].translation := block.translation;
      uoc[victim].written := false;
      if FAULT = FAULT_TAG_FIRST then
        uoc[victim].valid := true;
      end;
      block.uop_way := victim;
      block.stage := ST_TAGS;
      if FAULT = FAULT_ROW_IN_SLOT then
        write_row(victim);
        block.stage := ST_WRITE;
      end;
    end;
    step_lookup(lookup_step);
  end;
end;

-- OTHER BUILD
-- Another block of the tracked key, checked at the aligner before it, builds
-- while the tracked block is between the aligner and the build buffer. Its
-- slot, tag write, row write and commit are folded into one cycle, so its
-- victim is neither pinned nor landing in the line buffer.

ruleset long: boolean; victim: UopWay; go: boolean; lookup_step: boolean do
  rule "cycle, another build commits"
    other_builds_left > 0
  & depth(block.stage) >= depth(ST_P) & depth(block.stage) <= depth(ST_D2)
  & !build_stopped
  & line_present(block.line)
  & (!block.straddle | line_present(previous_line(block.line)))
  & !read_by_lookup(victim)
  & !(exists u: UopWay do same_key(u) & (uoc[u].long | !long) endexists)
  & (go | go_matters()) & (!lookup_step | lookup.phase = LOOKUP_QUEUED)
  ==>
  begin
    other_builds_left := other_builds_left - 1;
    for u: UopWay do
      if same_key(u) & !uoc[u].long & long then
        clear_uop(u);
      end;
    end;

    clear_uop(victim);
    uoc[victim].asid := block.asid;
    uoc[victim].line := block.line;
    uoc[victim].straddle := block.straddle;
    uoc[victim].long := long;
    uoc[victim].pointer := way_of(block.line);
    uoc[victim].version := icache[uoc[victim].pointer].version;
    if block.straddle then
      uoc[victim].prev_pointer := way_of(previous_line(block.line));
      uoc[victim].prev_version := icache[uoc[victim].prev_pointer].version;
    end;
    uoc[victim].translation := translation[block.asid];
    write_row(victim);
    uoc[victim].valid := true;

    advance(go, true);
    step_lookup(lookup_step);
  end;
end;

-- PROPERTIES

-- inclusion
invariant "inclusion"
  forall u: UopWay do
    uoc[u].valid ->
      (icache[uoc[u].pointer].valid
       & icache[uoc[u].pointer].tag = uoc[u].line
       & icache[uoc[u].pointer].version = uoc[u].version
       & (uoc[u].straddle ->
            (icache[uoc[u].prev_pointer].valid
             & icache[uoc[u].prev_pointer].tag = previous_line(uoc[u].line)
             & icache[uoc[u].prev_pointer].version = uoc[u].prev_version)))
  endforall;

-- data
invariant "no entry built from invalidated bytes"
  forall u: UopWay do
    uoc[u].valid ->
      (uoc[u].version = memory[uoc[u].line]
       & (uoc[u].straddle -> uoc[u].prev_version = memory[previous_line(uoc[u].line)]))
  endforall;

invariant "no entry built from a translation older than sfence.vma"
  forall u: UopWay do
    uoc[u].valid -> uoc[u].translation = translation[uoc[u].asid]
  endforall;

-- order
invariant "data row written before the tag is valid"
  forall u: UopWay do
    uoc[u].valid -> uoc[u].written
  endforall;

-- ownership
invariant "one entry per key"
  forall x: UopWay do forall y: UopWay do
    (x != y & uoc[x].valid & uoc[y].valid)
      -> !(uoc[x].asid = uoc[y].asid & uoc[x].line = uoc[y].line
           & uoc[x].straddle = uoc[y].straddle)
  endforall endforall;

invariant "allocated way is owned by the build alone"
  (block.stage = ST_TAGS | block.stage = ST_WRITE)
    -> (!uoc[block.uop_way].valid | FAULT = FAULT_TAG_FIRST);

-- line buffer
invariant "no buffered line older than its row"
  forall u: UopWay do
    line_buffer[u] != BUFFER_STALE
  endforall;

-- reachability
cover "straddler entry valid"
  exists u: UopWay do uoc[u].valid & uoc[u].straddle endexists;

cover "entries of both ASIDs valid"
  exists x: UopWay do exists y: UopWay do
    uoc[x].valid & uoc[y].valid & uoc[x].asid != uoc[y].asid
  endexists endexists;

cover "lookup in flight while the build waits for its slot"
  block.stage = ST_READY & lookup.phase = LOOKUP_QUEUED;

cover "longer entry valid beside another key"
  exists x: UopWay do exists y: UopWay do
    uoc[x].valid & uoc[y].valid & uoc[x].long & !uoc[y].long
  endexists endexists;

cover "replacing build with a read in flight on the entry it replaced"
  depth(block.stage) >= depth(ST_TAGS) & block.long
  & lookup.phase = LOOKUP_QUEUED & lookup.way != block.uop_way
  & !uoc[lookup.way].valid;

cover "write slot in the cycle a buffer fill lands"
  block.stage = ST_READY & lookup.phase = LOOKUP_LANDING;

cover "buffered copy of the row a build writes"
  block.stage = ST_TAGS & line_buffer[block.uop_way] = BUFFER_CURRENT;

cover "short block past the aligner while a longer entry with no cut is valid"
  in_build_buffer() & !block.long
  & exists u: UopWay do same_key(u) & uoc[u].long endexists;

cover "block in the build buffer while builds are stopped"
  in_build_buffer() & build_stopped;

cover "poisoned fill drains"
  fill.state = FILL_DATA & fill.poisoned;

cover "block with an old translation waits for I1"
  block.stage = ST_FTQ & block.translation < translation[block.asid];

cover "block in the build buffer holds bytes written after a snoop"
  in_build_buffer() & block.version > 0;

-- progress
liveness "block and fill drain"
  block.stage = ST_NONE & fill.state = FILL_IDLE;
