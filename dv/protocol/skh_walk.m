-- Skomer-HTM walker pool: allocation, quotas, shootdowns and stale walks

const
  CORES: 3;
  WALKERS: 2;
  -- miss-queue entries a core can hold
  ENTRIES: 1;
  PARTS: 1;
  CONTEXTS: 2;
  -- PTE reads of a walk, root to leaf
  LEVELS: 2;
  -- transactional misses that follow another core's walk, walks that set A
  -- and D by a compare-and-set, and PTE changes ahead of a command
  FOLLOWERS: true;
  AD_UPDATE: true;
  PTE_CHANGES: true;
  -- lowest core quota explored
  CORE_QUOTA_MIN: 0;
  -- every miss can always be answered
  PROGRESS: true;

  -- Rules under check. Setting one to false puts the old rule back, and one
  -- of the runs then finds the counterexample for it.
  -- a walk is never offered for the first time in the walker pool's apply
  -- cycle, the cycle after the L2 applied the command
  NO_FIRST_OFFER_IN_APPLY: true;
  -- a stale walk re-reads its PTEs before its result is filled
  REREAD_BEFORE_FILL: true;
  -- the L2 sends an offered result back to waiting when a command reaches it
  L2_WATCH: true;
  -- a core at CORE_QUOTA 0 that holds no walker takes a free walker when no
  -- other waiting core is below its own quota or at quota 0 with a walker
  ZERO_QUOTA_TAKES_FREE: true;
  -- a partition quota of 0 is stored as 1
  PART_QUOTA_AT_LEAST_ONE: true;
  -- a walk that leads a transactional following entry of another core can be
  -- cancelled like any other
  LEADERS_NOT_EXEMPT: true;
  -- a transactional following entry keeps following a leader whose walk is
  -- cancelled, given up or sent back to waiting
  FOLLOWERS_STAY: true;
  -- a partition waits below its quota only through misses of cores below
  -- their own CORE_QUOTA
  WAIT_BELOW_BY_CORE_QUOTA: true;

type
  Core: scalarset(CORES);
  Walker: scalarset(WALKERS);
  Part: scalarset(PARTS);
  Context: scalarset(CONTEXTS);
  Slot: 0..ENTRIES-1;
  Depth: 0..LEVELS;
  Count: 0..WALKERS;

  EntryState: enum {EFree, EWait, EWalk, EFollow};
  WalkPhase: enum {WkRead, WkCas, WkOffer};
  OsPhase: enum {OsIdle, OsIssued, OsL2Applied, OsPoolApplied};

  Entry: record
    state: EntryState;
    ctx: Context;
    -- Leader of a transactional miss that followed another core's entry.
    -- The link stays until that leader is answered, whatever the entry does
    -- meanwhile, so the check on lone walks can see it.
    lead_core: Core;
    lead_slot: Slot;
  end;

  Flags: array[Walker] of record
    rule1: boolean;
  end;

  Walk: record
    busy: boolean;
    core: Core;
    slot: Slot;
    -- charges taken at the start
    charge_core: Core;
    charge_part: Part;
    phase: WalkPhase;
    depth: Depth;
    -- every PTE read still holds the value the walk read, and a command
    -- that the L2 has applied covers a value that changed
    current: boolean;
    covered: boolean;
    stale: boolean;
    updated: boolean;
    -- the L2 watch of an offered result, and its fill flag
    watched: boolean;
    fill: boolean;
    -- release flag, registered by the allocator's first cycle
    flag1: boolean;
  end;

var
  -- configuration, set once before the first miss
  configured: boolean;
  core_quota: array[Core] of Count;
  core_part: array[Core] of Part;
  part_quota: array[Part] of Count;
  part_max: array[Part] of Count;

  entry: array[Core] of array[Slot] of Entry;
  walker: array[Walker] of Walk;
  core_count: array[Core] of Count;
  part_count: array[Part] of Count;

  -- allocator's first cycle, registered for the second
  alloc_valid: boolean;
  alloc_core: Core;
  alloc_slot: Slot;
  alloc_walker: Walker;
  alloc_victim: boolean;

  -- one shootdown command at a time, issued after a PTE change or alone
  os: OsPhase;
  os_ctx: Context;

-- Counts and waiting entries

function walker_free(): boolean;
begin
  return exists w: Walker do !walker[w].busy end;
end;

function core_waits(c: Core): boolean;
begin
  return exists e: Slot do entry[c][e].state = EWait end;
end;

function part_has_wait(p: Part): boolean;
begin
  return exists c: Core do core_part[c] = p & core_waits(c) end;
end;

-- a partition waits when it has a waiting entry and room below its maximum
function part_waits(p: Part): boolean;
begin
  return part_has_wait(p) & part_count[p] < part_max[p];
end;

function part_waits_below(p: Part): boolean;
begin
  return part_waits(p) & part_count[p] < part_quota[p]
    & (!WAIT_BELOW_BY_CORE_QUOTA
       | exists c: Core do
           core_part[c] = p & core_waits(c) & core_count[c] < core_quota[c]
         end);
end;

function part_can_grow(p: Part): boolean;
begin
  return part_count[p] < part_max[p]
    & (part_count[p] < part_quota[p]
       | !exists q: Part do q != p & part_waits_below(q) end);
end;

-- a waiting core, one with a waiting entry in a partition that waits
function core_waits_in_part(c: Core): boolean;
begin
  return core_waits(c) & part_waits(core_part[c]);
end;

function other_core_waits(c: Core): boolean;
begin
  return exists d: Core do d != c & core_waits_in_part(d) end;
end;

-- Cores at quota 0 take turns, so a core at quota 0 that holds a walker
-- and still waits holds the others off.
function zero_quota_holder_waits(c: Core): boolean;
begin
  return exists d: Core do
    d != c & core_waits_in_part(d) & core_quota[d] = 0 & core_count[d] > 0
  end;
end;

-- a core at quota 0 with no walker may take a free walker
function zero_quota_turn(c: Core): boolean;
begin
  if core_quota[c] != 0 | core_count[c] != 0 then
    return false;
  end;
  if ZERO_QUOTA_TAKES_FREE then
    return !zero_quota_holder_waits(c)
      & !exists d: Core do
          d != c & core_waits_in_part(d) & core_count[d] < core_quota[d]
        end;
  end;
  -- old rule: only while every waiting core is at quota 0 and holds nothing
  return forall d: Core do
    !core_waits_in_part(d) | (core_quota[d] = 0 & core_count[d] = 0)
  end;
end;

-- a walk that leads a transactional following entry of another core
function leads_tx(w: Walker): boolean;
begin
  return exists c: Core do exists e: Slot do
    c != walker[w].core
    & entry[c][e].state = EFollow
    & entry[c][e].lead_core = walker[w].core
    & entry[c][e].lead_slot = walker[w].slot
  end end;
end;

-- a walk the allocator can cancel: still reading and not stale
function cancellable(w: Walker): boolean;
begin
  return walker[w].busy & walker[w].phase = WkRead & !walker[w].stale;
end;

function victim_ok(w: Walker): boolean;
begin
  return cancellable(w) & (LEADERS_NOT_EXEMPT | !leads_tx(w));
end;

-- walk w can be taken as a victim for a miss of core c
function victim_for(c: Core; w: Walker): boolean;
var p: Part;
var d: Core;
var q: Part;
begin
  if !victim_ok(w) then
    return false;
  end;
  p := core_part[c];
  d := walker[w].charge_core;
  q := walker[w].charge_part;
  if part_can_grow(p) then
    if d != c & core_count[d] > core_quota[d] then
      return true;
    end;
    if part_waits_below(p) & q != p & part_count[q] > part_quota[q] then
      return true;
    end;
    return false;
  end;
  -- swap inside a partition that cannot grow
  return q = p & d != c & core_count[d] > core_quota[d] & core_count[c] < core_quota[c];
end;

function eligible(c: Core; e: Slot; w: Walker): boolean;
var p: Part;
begin
  if entry[c][e].state != EWait then
    return false;
  end;
  p := core_part[c];
  if part_can_grow(p) then
    if core_count[c] < core_quota[c] | !other_core_waits(c) then
      if !walker[w].busy then
        return true;
      end;
      -- a victim only when no walker is free
      return !walker_free() & victim_for(c, w);
    end;
    return !walker[w].busy & zero_quota_turn(c);
  end;
  return core_count[c] < core_quota[c] & victim_for(c, w);
end;

-- Release flag of stale walks beyond a quota

function flag_rule1(w: Walker): boolean;
var c: Core;
var p: Part;
begin
  c := walker[w].charge_core;
  p := walker[w].charge_part;
  return (core_count[c] > core_quota[c] & exists d: Core do d != c & core_waits_in_part(d) end)
    | (part_count[p] > part_quota[p] & exists q: Part do q != p & part_waits_below(q) end);
end;

-- The flags are registers, so every step acts on the flags of the state
-- before the last step. Each rule takes the flags of its own start state and
-- stores them when it is done.
function flags_now(): Flags;
var f: Flags;
begin
  for w: Walker do
    f[w].rule1 := walker[w].busy & flag_rule1(w);
  end;
  return f;
end;

procedure store_flags(f: Flags);
begin
  for w: Walker do
    walker[w].flag1 := walker[w].busy & f[w].rule1;
  end;
end;

function charged_core(c: Core): Count;
var n: Count;
begin
  n := 0;
  for w: Walker do
    if walker[w].busy then
      if walker[w].charge_core = c then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function charged_part(p: Part): Count;
var n: Count;
begin
  n := 0;
  for w: Walker do
    if walker[w].busy then
      if walker[w].charge_part = p then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function offering(c: Core; e: Slot): boolean;
begin
  return exists w: Walker do
    walker[w].busy & walker[w].core = c & walker[w].slot = e & walker[w].phase = WkOffer
  end;
end;

-- Entries and walkers

procedure answer(c: Core; e: Slot; covered: boolean);
begin
  assert !covered "answered a translation that an applied shootdown covers";
  undefine entry[c][e];
  entry[c][e].state := EFree;
end;

-- A leader that was answered lets its followers go: they hit the L2 after a
-- fill and wait for a walker otherwise. A leader sent back to waiting keeps
-- them.
procedure release_followers(c: Core; e: Slot; filled: boolean; covered: boolean);
begin
  for d: Core do
    for f: Slot do
      if entry[d][f].state != EFree & !isundefined(entry[d][f].lead_core) then
        if entry[d][f].lead_core = c & entry[d][f].lead_slot = e then
          undefine entry[d][f].lead_core;
          undefine entry[d][f].lead_slot;
          if entry[d][f].state = EFollow then
            if filled then
              answer(d, f, covered);
            else
              entry[d][f].state := EWait;
            end;
          end;
        end;
      end;
    end;
  end;
end;

procedure requeue_followers(c: Core; e: Slot);
begin
  if !FOLLOWERS_STAY then
    for d: Core do
      for f: Slot do
        if entry[d][f].state = EFollow then
          if entry[d][f].lead_core = c & entry[d][f].lead_slot = e then
            entry[d][f].state := EWait;
          end;
        end;
      end;
    end;
  end;
end;

procedure free_walker(w: Walker);
var c: Core;
var p: Part;
begin
  c := walker[w].charge_core;
  p := walker[w].charge_part;
  assert core_count[c] > 0 & part_count[p] > 0 "walker released twice";
  core_count[c] := core_count[c] - 1;
  part_count[p] := part_count[p] - 1;
  walker[w].busy := false;
  undefine walker[w].core;
  undefine walker[w].slot;
  undefine walker[w].charge_core;
  undefine walker[w].charge_part;
  undefine walker[w].phase;
  undefine walker[w].depth;
  undefine walker[w].current;
  undefine walker[w].covered;
  undefine walker[w].stale;
  undefine walker[w].updated;
  undefine walker[w].watched;
  undefine walker[w].fill;
  walker[w].flag1 := false;
end;

-- a cancelled or released walk sends its entry back to waiting
procedure requeue(w: Walker);
var c: Core;
var e: Slot;
begin
  c := walker[w].core;
  e := walker[w].slot;
  assert entry[c][e].state = EWalk "walk of an entry that is not walking";
  entry[c][e].state := EWait;
  requeue_followers(c, e);
  free_walker(w);
end;

procedure start_walk(w: Walker; c: Core; e: Slot);
begin
  assert !walker[w].busy "start on a busy walker";
  walker[w].busy := true;
  walker[w].core := c;
  walker[w].slot := e;
  walker[w].charge_core := c;
  walker[w].charge_part := core_part[c];
  walker[w].phase := WkRead;
  walker[w].depth := 0;
  undefine walker[w].current;
  walker[w].covered := false;
  walker[w].stale := false;
  walker[w].updated := false;
  walker[w].watched := false;
  walker[w].fill := true;
  walker[w].flag1 := false;
  core_count[c] := core_count[c] + 1;
  part_count[core_part[c]] := part_count[core_part[c]] + 1;
  assert part_count[core_part[c]] <= part_max[core_part[c]] "partition beyond its maximum";
  entry[c][e].state := EWalk;
end;

startstate
begin
  configured := false;
  undefine core_quota;
  undefine core_part;
  undefine part_quota;
  undefine part_max;
  for c: Core do
    for e: Slot do
      undefine entry[c][e];
      entry[c][e].state := EFree;
    end;
    core_count[c] := 0;
  end;
  for w: Walker do
    undefine walker[w];
    walker[w].busy := false;
    walker[w].flag1 := false;
  end;
  for p: Part do
    part_count[p] := 0;
  end;
  alloc_valid := false;
  undefine alloc_core;
  undefine alloc_slot;
  undefine alloc_walker;
  undefine alloc_victim;
  os := OsIdle;
  undefine os_ctx;
end;

-- Configuration

-- A core never holds more walkers than entries and a partition never more
-- than its maximum, so larger quotas act as these. One partition has no
-- other to lend to, so its quota is the lowest it can store.
ruleset c: Core; q: Count; p: Part do
  rule "configure core"
    !configured & isundefined(core_quota[c]) & q >= CORE_QUOTA_MIN & q <= ENTRIES
  ==>
  begin
    core_quota[c] := q;
    core_part[c] := p;
  end;
end;

ruleset p: Part; q: Count; m: Count do
  rule "configure partition"
    !configured & isundefined(part_quota[p]) & m > 0 & q <= m
    & (q > 0 | !PART_QUOTA_AT_LEAST_ONE)
    & (PARTS > 1 | q = 0 | (q = 1 & PART_QUOTA_AT_LEAST_ONE))
  ==>
  begin
    part_quota[p] := q;
    part_max[p] := m;
  end;
end;

rule "configured"
  !configured
  & (forall c: Core do !isundefined(core_quota[c]) end)
  & (forall p: Part do !isundefined(part_quota[p]) end)
==>
begin
  configured := true;
end;

-- Misses

ruleset c: Core; e: Slot; x: Context do
  rule "miss"
    configured & entry[c][e].state = EFree
  ==>
  var flags: Flags;
  begin
    flags := flags_now();
    entry[c][e].state := EWait;
    entry[c][e].ctx := x;
    store_flags(flags);
  end;
end;

-- a transactional miss of another core on the page of a waiting or walking
-- entry follows it
ruleset c: Core; e: Slot; d: Core; f: Slot do
  rule "transactional miss follows"
    FOLLOWERS & configured & entry[c][e].state = EFree & d != c
    & (entry[d][f].state = EWait | (entry[d][f].state = EWalk & !offering(d, f)))
  ==>
  var flags: Flags;
  begin
    flags := flags_now();
    entry[c][e].state := EFollow;
    entry[c][e].ctx := entry[d][f].ctx;
    entry[c][e].lead_core := d;
    entry[c][e].lead_slot := f;
    store_flags(flags);
  end;
end;

-- Allocator

-- first cycle: the chosen entry and its walker, from the state as it stands
ruleset c: Core; e: Slot; w: Walker do
  rule "allocate"
    configured & !alloc_valid & eligible(c, e, w)
  ==>
  var flags: Flags;
  begin
    flags := flags_now();
    alloc_valid := true;
    alloc_core := c;
    alloc_slot := e;
    alloc_walker := w;
    alloc_victim := walker[w].busy;
    store_flags(flags);
  end;
end;

-- second cycle: a victim is cancelled only if it still runs the same walk.
-- No walk starts between the two cycles, so a busy victim runs the walk it
-- ran in the first.
rule "start"
  alloc_valid
==>
var flags: Flags;
var w: Walker;
var started: boolean;
begin
  flags := flags_now();
  w := alloc_walker;
  started := false;
  if entry[alloc_core][alloc_slot].state = EWait then
    if !walker[w].busy then
      start_walk(w, alloc_core, alloc_slot);
      started := true;
    elsif alloc_victim & cancellable(w) & (LEADERS_NOT_EXEMPT | !leads_tx(w)) then
      requeue(w);
      start_walk(w, alloc_core, alloc_slot);
      started := true;
    end;
  end;
  alloc_valid := false;
  undefine alloc_core;
  undefine alloc_slot;
  undefine alloc_walker;
  undefine alloc_victim;
  store_flags(flags);
  if started then
    walker[w].flag1 := false;
  end;
end;

-- Walks

ruleset w: Walker do

  -- a PTE read, or a stale walk's batch of every kept PTE and the next read
  rule "read"
    walker[w].busy & walker[w].phase = WkRead & walker[w].depth < LEVELS
    & (!walker[w].stale | !REREAD_BEFORE_FILL)
  ==>
  var flags: Flags;
  begin
    flags := flags_now();
    if walker[w].depth = 0 then
      walker[w].current := true;
    end;
    walker[w].depth := walker[w].depth + 1;
    store_flags(flags);
  end;

  rule "re-read"
    walker[w].busy & walker[w].phase = WkRead & walker[w].stale & REREAD_BEFORE_FILL
  ==>
  var flags: Flags;
  begin
    flags := flags_now();
    walker[w].stale := false;
    if walker[w].current then
      if walker[w].depth < LEVELS then
        walker[w].depth := walker[w].depth + 1;
      end;
    else
      -- a changed PTE restarts the walk from its root
      walker[w].depth := 0;
      undefine walker[w].current;
      walker[w].covered := false;
      walker[w].updated := false;
    end;
    store_flags(flags);
  end;

  -- the leaf is read: offer the result, or set A and D first
  ruleset cas: boolean do
    rule "end of walk"
      walker[w].busy & walker[w].phase = WkRead & walker[w].depth = LEVELS
      & (!walker[w].stale | !REREAD_BEFORE_FILL)
      & (!cas | (AD_UPDATE & !walker[w].updated))
      & !(NO_FIRST_OFFER_IN_APPLY & os = OsL2Applied
          & os_ctx = entry[walker[w].core][walker[w].slot].ctx)
    ==>
    var flags: Flags;
    begin
      flags := flags_now();
      if cas then
        walker[w].phase := WkCas;
      else
        walker[w].phase := WkOffer;
        walker[w].watched := false;
        walker[w].fill := true;
      end;
      store_flags(flags);
    end;
  end;

  -- the compare-and-set goes back to the start when the PTE changed; a walk
  -- made stale meanwhile re-reads after it
  rule "A/D update answered"
    walker[w].busy & walker[w].phase = WkCas
  ==>
  var flags: Flags;
  begin
    flags := flags_now();
    walker[w].phase := WkRead;
    if walker[w].current then
      walker[w].updated := true;
    else
      walker[w].depth := 0;
      undefine walker[w].current;
      walker[w].covered := false;
      walker[w].stale := false;
    end;
    store_flags(flags);
  end;

  -- the L2 takes the offered result
  rule "result taken"
    walker[w].busy & walker[w].phase = WkOffer
  ==>
  var flags: Flags;
  var c: Core;
  var e: Slot;
  var covered: boolean;
  begin
    flags := flags_now();
    c := walker[w].core;
    e := walker[w].slot;
    if walker[w].watched then
      requeue(w);
    else
      covered := walker[w].covered;
      release_followers(c, e, walker[w].fill, covered);
      free_walker(w);
      answer(c, e, covered);
    end;
    store_flags(flags);
  end;

end;

-- Shootdowns

ruleset x: Context; change: boolean do
  rule "shootdown issued"
    configured & os = OsIdle & (!change | PTE_CHANGES)
  ==>
  var flags: Flags;
  begin
    flags := flags_now();
    if change then
      for w: Walker do
        if walker[w].busy & walker[w].depth > 0 then
          if entry[walker[w].core][walker[w].slot].ctx = x then
            walker[w].current := false;
          end;
        end;
      end;
    end;
    os := OsIssued;
    os_ctx := x;
    store_flags(flags);
  end;
end;

-- the L2's apply cycle: it retires the context and starts to watch every
-- result already offered. From here on a walk that read a value the change
-- replaced must not be answered.
rule "L2 applies"
  os = OsIssued
==>
var flags: Flags;
begin
  flags := flags_now();
  for w: Walker do
    if walker[w].busy then
      if entry[walker[w].core][walker[w].slot].ctx = os_ctx then
        if walker[w].depth > 0 & !walker[w].current then
          walker[w].covered := true;
        end;
        if walker[w].phase = WkOffer & L2_WATCH then
          walker[w].watched := true;
        end;
      end;
    end;
  end;
  os := OsL2Applied;
  store_flags(flags);
end;

-- the walker pool's apply cycle, a cycle later: stale marks and releases
rule "walker pool applies"
  os = OsL2Applied
==>
var flags: Flags;
begin
  flags := flags_now();
  for w: Walker do
    if walker[w].busy then
      if entry[walker[w].core][walker[w].slot].ctx = os_ctx then
        switch walker[w].phase
        case WkOffer:
          walker[w].fill := false;
        case WkCas:
          walker[w].stale := true;
        case WkRead:
          if walker[w].depth > 0 then
            walker[w].stale := true;
            if walker[w].flag1 then
              requeue(w);
            end;
          end;
        end;
      end;
    end;
  end;
  os := OsPoolApplied;
  store_flags(flags);
end;

rule "shootdown acknowledged"
  os = OsPoolApplied
==>
var flags: Flags;
begin
  flags := flags_now();
  os := OsIdle;
  undefine os_ctx;
  store_flags(flags);
end;

-- Invariants

invariant "walker counts"
  (forall c: Core do core_count[c] = charged_core(c) end)
  & (forall p: Part do part_count[p] = charged_part(p) end);

invariant "walking entries have one walker"
  forall c: Core do forall e: Slot do
    (entry[c][e].state = EWalk)
    = (exists w: Walker do walker[w].busy & walker[w].core = c & walker[w].slot = e end)
  end end
  & forall v: Walker do forall w: Walker do
    v = w | !(walker[v].busy & walker[w].busy
              & walker[v].core = walker[w].core & walker[v].slot = walker[w].slot)
  end end;

invariant "partition maximum"
  forall p: Part do !configured | part_count[p] <= part_max[p] end;

invariant "followers have a leader"
  forall c: Core do forall e: Slot do
    entry[c][e].state != EFollow
    | entry[entry[c][e].lead_core][entry[c][e].lead_slot].state = EWait
    | entry[entry[c][e].lead_core][entry[c][e].lead_slot].state = EWalk
  end end;

-- Allocation checks, on the state as the judge cycle sees it

-- A miss that no quota holds back: its partition is below its maximum and
-- its core below its CORE_QUOTA, or at quota 0 with no walker and not
-- waiting for its turn among the cores at quota 0.
function unheld(c: Core): boolean;
begin
  return part_count[core_part[c]] < part_max[core_part[c]]
    & (core_count[c] < core_quota[c]
       | (core_quota[c] = 0 & core_count[c] = 0 & !zero_quota_holder_waits(c)));
end;

function takes_free(c: Core; e: Slot): boolean;
begin
  return exists w: Walker do !walker[w].busy & eligible(c, e, w) end;
end;

function gets_walker(c: Core; e: Slot): boolean;
begin
  return exists w: Walker do eligible(c, e, w) end;
end;

invariant "no walker idle while an unheld miss waits"
  !configured | !walker_free()
  | !(exists c: Core do exists e: Slot do entry[c][e].state = EWait & unheld(c) end end)
  | exists c: Core do exists e: Slot do takes_free(c, e) end end;

invariant "a partition with no walker takes a free one"
  !configured | !walker_free()
  | forall c: Core do forall e: Slot do
      !(entry[c][e].state = EWait & core_count[c] < core_quota[c]
        & part_count[core_part[c]] = 0)
      | takes_free(c, e)
    end end;

invariant "no core keeps every walker from a core below its quota"
  !configured
  | forall d: Core do forall c: Core do
      !(c != d & core_count[d] = WALKERS & core_count[d] > core_quota[d]
        & core_waits(c) & core_count[c] < core_quota[c]
        & exists w: Walker do cancellable(w) end)
      | exists e: Slot do gets_walker(c, e) end
    end end;

invariant "transactional followers never walk while the leader waits"
  forall c: Core do forall e: Slot do
    entry[c][e].state != EWalk | isundefined(entry[c][e].lead_core)
    | (entry[entry[c][e].lead_core][entry[c][e].lead_slot].state != EWait
       & entry[entry[c][e].lead_core][entry[c][e].lead_slot].state != EWalk)
  end end;

liveness "misses answered"
  !PROGRESS | forall c: Core do forall e: Slot do entry[c][e].state = EFree end end;
