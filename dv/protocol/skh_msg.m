-- Skomer-HTM cluster channels: home, per-core transaction sets, data caches and token

const
  CORES: 3;
  LINES: 1;
  VALUES: 2;
  QDEPTH: 2;
  THRESHOLD: 1;
  DELAY_LIMIT: 1;
  GRANT_TIMEOUT: 1;
  -- The token unit's retry table has eight entries, which one line and two
  -- queued requests never fill, so the model keeps one to reach a full table.
  RETRY_ENTRIES: 1;
  -- The walker's ReadOnce and CAS and the progress checks multiply the
  -- states by about five and nine, so the full run leaves them out and a
  -- second run turns them on with two cores.
  WALKER: false;
  PROGRESS: false;
  -- A transactional walk's A/D update, logged and applied at END. It needs
  -- the walker, so only the walker run has it.
  AD_UPDATE: true;
  -- Which holder retried each request, for the one-retrier check. It adds
  -- to the states of the three-core run, so the walker run turns it on.
  RETRIER_CHECK: false;
  -- Data caches fetch the line at any time. Both runs turn this off, so a
  -- cache fetches only for a transactional load that waits for it, which
  -- keeps each run within five minutes.
  PLAIN_READS: false;
  -- A grant that no BEGIN takes is withdrawn after the timeout, which a core
  -- that never begins needs for progress. Only the run with the progress
  -- checks has the withdrawal.
  GRANT_WITHDRAW: PROGRESS;
  -- SUSPEND and RESUME of one core's transaction across a hypervisor trap,
  -- with the hypervisor's plain reads through that core's data cache. Only
  -- the suspend run turns it on, at two cores.
  SUSPEND: false;

  -- Protocol rules under check. Setting one to false replays the plan as
  -- first written, and the checker then finds the counterexample for it.
  COMMIT_WAITS_FOR_VERDICT: true;
  CACHES_BEFORE_BLOCK: true;
  COMMITTED_ANSWERS_OWN: true;
  MERGE_BEFORE_ACT: true;
  RETRY_TO_BACK: true;
  OWN_IS_TXSET: true;
  RETRY_TABLE: true;

type
  Core: scalarset(CORES);
  Line: 0..LINES-1;
  Value: 0..VALUES-1;
  Slot: 0..QDEPTH-1;
  Count: 0..QDEPTH;
  Entry: 0..RETRY_ENTRIES-1;

  ReqOp: enum {ReadOnce, ReadShared, ReadUnique, WriteBack, CAS};
  SnpOp: enum {SnpOnce, SnpShared, SnpUnique};
  SrspOp: enum {ACK, ACK_DATA, RETRY};
  Verdict: enum {VrdNone, VrdConflict, VrdRetry, VrdData};
  HomePhase: enum {HomeIdle, HomeInval, HomeSnoop, HomeRespond};
  TxState: enum {TxIdle, TxRun, TxApply, TxEnd, TxSusp};
  WsState: enum {WsFree, WsPend, WsSpec, WsCommit, WsDrain, WsOrphan};
  CacheState: enum {CacheI, CacheS};

  -- requests carry their id class, so the snoop tells the write set's own
  -- ReadUnique apart from the same core's walker
  AgentKind: enum {FromTxset, FromWalker, FromCache};
  Agent: record
    core: Core;
    kind: AgentKind;
  end;

  Request: record
    agent: Agent;
    op: ReqOp;
    value: Value;
    holder_behind: boolean;
    -- the core whose holder transaction retried it, and whether that
    -- transaction has released the token since
    retrier: Core;
    retrier_gone: boolean;
  end;

  HomeLine: record
    mem: Value;
    owner: Core;
    sharer: array[Core] of boolean;
    queue: array[Slot] of Request;
    count: Count;
    phase: HomePhase;
    cur: Request;
    data: Value;
    snap: Value;
  end;

  -- one snoop slot per core and line, in the core's order
  BlockSnoop: record
    op: SnpOp;
    requester: Agent;
    verdict: Verdict;
    data: Value;
    result: boolean;
    retry: boolean;
    -- a RETRY judged and not yet reported to the token unit, and whether
    -- the check found an entry of its own for the request
    report: boolean;
    report_hit: boolean;
  end;

  WsEntry: record
    state: WsState;
    data: Value;
    wb_busy: boolean;
  end;

  CoreState: record
    tx: TxState;
    rs: array[Line] of boolean;
    rv: array[Line] of Value;
    ws: array[Line] of WsEntry;
    cache_read: Line;
    walk: ReqOp;
    aborts: 0..THRESHOLD;
    holder: boolean;
    timer: 0..DELAY_LIMIT;
    -- deferred A/D update: the value the walk read, and whether its
    -- ReadUnique at END is out
    ad_read: Value;
    ad_pend: boolean;
    -- suspended-abort flag
    susp_abort: boolean;
  end;

  RetryEntry: record
    line: Line;
    agent: Agent;
    old: boolean;
  end;

  CacheLine: record
    state: CacheState;
    data: Value;
    fill: boolean;
    inval: boolean;
  end;

var
  home: array[Line] of HomeLine;
  snoop: array[Core] of array[Line] of BlockSnoop;
  core: array[Core] of CoreState;
  cache: array[Core] of array[Line] of CacheLine;
  latest: array[Line] of Value;
  token_req: array[Core] of boolean;
  grant: Core;
  grant_wait: 0..GRANT_TIMEOUT;
  walker_used: boolean;
  retry_table: array[Entry] of RetryEntry;
  -- the one core that suspends, fixed at its first SUSPEND
  suspender: Core;

-- Helpers

function block_agent(c: Core): Agent;
var a: Agent;
begin
  a.core := c;
  a.kind := FromTxset;
  return a;
end;

function walker_agent(c: Core): Agent;
var a: Agent;
begin
  a.core := c;
  a.kind := FromWalker;
  return a;
end;

function cache_agent(c: Core): Agent;
var a: Agent;
begin
  a.core := c;
  a.kind := FromCache;
  return a;
end;

procedure enqueue(l: Line; a: Agent; op: ReqOp; v: Value);
begin
  assert home[l].count < QDEPTH "home queue overflow";
  alias r: home[l].queue[home[l].count] do
    r.agent := a;
    r.op := op;
    r.value := v;
    r.holder_behind := false;
    undefine r.retrier;
    undefine r.retrier_gone;
  end;
  home[l].count := home[l].count + 1;
end;

-- REQ credits: a request holds its slot until it completes, so a retried
-- request always has room to go back in
function room(l: Line): boolean;
begin
  if isundefined(home[l].cur.op) then
    return home[l].count < QDEPTH;
  end;
  return home[l].count + 1 < QDEPTH;
end;

procedure pop_head(l: Line);
begin
  for i: Slot do
    if i + 1 < home[l].count then
      home[l].queue[i] := home[l].queue[i + 1];
    end;
  end;
  home[l].count := home[l].count - 1;
  undefine home[l].queue[home[l].count];
end;

procedure push_back(l: Line; r: Request);
begin
  assert home[l].count < QDEPTH "home queue overflow";
  home[l].queue[home[l].count] := r;
  home[l].count := home[l].count + 1;
end;

procedure push_front(l: Line; r: Request);
begin
  assert home[l].count < QDEPTH "home queue overflow";
  for i: Slot do
    if i < home[l].count then
      home[l].queue[home[l].count - i] := home[l].queue[home[l].count - i - 1];
    end;
  end;
  home[l].queue[0] := r;
  home[l].count := home[l].count + 1;
end;

function holder_queued_behind(l: Line): boolean;
begin
  for c: Core do
    if core[c].holder then
      for i: Slot do
        if i < home[l].count then
          if home[l].queue[i].agent = block_agent(c) then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

function verdict_pending(c: Core): boolean;
begin
  return exists l: Line do
    !isundefined(snoop[c][l].verdict) & snoop[c][l].verdict = VrdConflict
  end;
end;

function in_tx(c: Core): boolean;
begin
  return core[c].tx != TxIdle;
end;

-- Transaction end

procedure release_token(c: Core);
begin
  if core[c].holder then
    core[c].holder := false;
    undefine core[c].timer;
    token_req[c] := false;
    undefine grant;
    for e: Entry do
      if !isundefined(retry_table[e].line) then
        retry_table[e].old := true;
      end;
    end;
    for l: Line do
      for i: Slot do
        if i < home[l].count then
          if !isundefined(home[l].queue[i].retrier) then
            if home[l].queue[i].retrier = c then
              home[l].queue[i].retrier_gone := true;
            end;
          end;
        end;
      end;
      if !isundefined(home[l].cur.op) then
        if !isundefined(home[l].cur.retrier) then
          if home[l].cur.retrier = c then
            home[l].cur.retrier_gone := true;
          end;
        end;
      end;
    end;
  end;
end;

-- Retry table of the token unit

function table_old_hit(l: Line): boolean;
begin
  return exists e: Entry do
    !isundefined(retry_table[e].line) & retry_table[e].line = l & retry_table[e].old
  end;
end;

function table_cur_hit(l: Line; a: Agent): boolean;
begin
  return exists e: Entry do
    !isundefined(retry_table[e].line) & retry_table[e].line = l
    & retry_table[e].agent = a & !retry_table[e].old
  end;
end;

function table_room(): boolean;
begin
  return exists e: Entry do isundefined(retry_table[e].line) end;
end;

procedure table_take(l: Line; a: Agent; hit: boolean; old: boolean);
var done: boolean;
begin
  done := hit;
  for e: Entry do
    if !done & isundefined(retry_table[e].line) then
      retry_table[e].line := l;
      retry_table[e].agent := a;
      retry_table[e].old := old;
      done := true;
    end;
  end;
  assert done "retry table overflow";
end;

procedure table_free(l: Line; a: Agent);
begin
  for e: Entry do
    if !isundefined(retry_table[e].line) then
      if retry_table[e].line = l & retry_table[e].agent = a then
        undefine retry_table[e];
      end;
    end;
  end;
end;

procedure abort_tx(c: Core; conflict: boolean);
begin
  for l: Line do
    core[c].rs[l] := false;
    undefine core[c].rv[l];
    switch core[c].ws[l].state
    case WsSpec:
      core[c].ws[l].state := WsFree;
      undefine core[c].ws[l].data;
    case WsPend:
      -- keep the entry until its ReadUnique answers
      core[c].ws[l].state := WsOrphan;
      undefine core[c].ws[l].data;
    else
    end;
  end;
  undefine core[c].cache_read;
  undefine core[c].ad_read;
  core[c].ad_pend := false;
  if core[c].tx = TxSusp then
    core[c].susp_abort := true;
  end;
  core[c].tx := TxIdle;
  if core[c].holder then
    release_token(c);
  elsif conflict then
    if core[c].aborts < THRESHOLD then
      core[c].aborts := core[c].aborts + 1;
    end;
    if core[c].aborts = THRESHOLD then
      token_req[c] := true;
    end;
  end;
end;

procedure commit_tx(c: Core);
begin
  for l: Line do
    if core[c].rs[l] & !isundefined(core[c].rv[l]) then
      assert core[c].rv[l] = latest[l] "committed transaction read a stale value";
    end;
  end;
  for l: Line do
    if !isundefined(core[c].ad_read) then
      assert core[c].ad_read = latest[l] "A/D update committed over a changed PTE";
    end;
  end;
  for l: Line do
    if core[c].ws[l].state = WsSpec then
      core[c].ws[l].state := WsCommit;
      latest[l] := core[c].ws[l].data;
    end;
    core[c].rs[l] := false;
    undefine core[c].rv[l];
  end;
  core[c].tx := TxIdle;
  core[c].aborts := 0;
  undefine core[c].ad_read;
  release_token(c);
end;

-- Snoop check of one core

function judge(c: Core; l: Line): Verdict;
var own: boolean;
var conflict: boolean;
begin
  alias s: snoop[c][l]; e: core[c].ws[l] do
    own := s.requester = block_agent(c);
    if !OWN_IS_TXSET then
      own := s.requester.core = c & s.requester.kind != FromCache;
    end;
    if !COMMITTED_ANSWERS_OWN then
      own := s.requester.core = c;
      if own then
        return VrdNone;
      end;
    end;

    if e.state = WsCommit | e.state = WsDrain then
      return VrdData;
    end;

    conflict := false;
    if !own & in_tx(c) then
      if e.state = WsSpec & s.op != SnpOnce then
        conflict := true;
      end;
      if core[c].rs[l] & s.op = SnpUnique then
        conflict := true;
      end;
    end;

    if !conflict then
      return VrdNone;
    end;
    if core[c].holder & core[c].tx != TxIdle then
      if RETRY_TABLE then
        if table_old_hit(l) | !(table_cur_hit(l, s.requester) | table_room()) then
          return VrdConflict;
        end;
      end;
      if isundefined(core[c].timer) then
        return VrdRetry;
      elsif core[c].timer < DELAY_LIMIT then
        return VrdRetry;
      end;
    end;
    return VrdConflict;
  end;
end;

procedure act(c: Core; l: Line; retry: boolean);
begin
  alias s: snoop[c][l] do
    switch s.verdict
    case VrdConflict:
      if in_tx(c) then
        if core[c].holder & !isundefined(core[c].timer) then
          -- the holder aborted by its delay limit
          if core[c].timer = DELAY_LIMIT & home[l].cur.holder_behind & holder_queued_behind(l) then
            error "token holder starved behind the request it delayed";
          end;
        end;
        abort_tx(c, true);
      end;
    case VrdData:
      if !retry & s.op != SnpOnce then
        undefine core[c].ws[l].data;
        core[c].ws[l].state := WsFree;
      end;
    else
    end;
    undefine s;
    s.result := false;
    s.retry := false;
    s.report := false;
  end;
end;

-- Snoop check of one core and its act on the merged result

procedure check_snoop(c: Core; l: Line);
var vrd: Verdict;
var saved: BlockSnoop;
begin
  vrd := judge(c, l);
  snoop[c][l].verdict := vrd;
  if vrd = VrdData then
    snoop[c][l].data := core[c].ws[l].data;
  end;
  if vrd = VrdRetry & isundefined(core[c].timer) then
    core[c].timer := 0;
  end;
  if vrd = VrdRetry then
    snoop[c][l].report := true;
    snoop[c][l].report_hit := table_cur_hit(l, snoop[c][l].requester);
    -- one holder transaction only retries a request
    if RETRIER_CHECK then
      if !isundefined(home[l].cur.retrier) then
        if home[l].cur.retrier != c | home[l].cur.retrier_gone then
          error "request retried by a second holder";
        end;
      end;
      home[l].cur.retrier := c;
      home[l].cur.retrier_gone := false;
    end;
  end;
  if !MERGE_BEFORE_ACT then
    saved := snoop[c][l];
    act(c, l, false);
    snoop[c][l] := saved;
  end;
end;

procedure take_result(c: Core; l: Line);
begin
  if MERGE_BEFORE_ACT then
    act(c, l, snoop[c][l].retry);
  else
    undefine snoop[c][l];
    snoop[c][l].result := false;
    snoop[c][l].retry := false;
    snoop[c][l].report := false;
  end;
end;

-- Home

procedure snoop_blocks(l: Line);
var op: SnpOp;
begin
  switch home[l].cur.op
  case ReadOnce: op := SnpOnce;
  case ReadShared: op := SnpShared;
  else op := SnpUnique;
  end;
  for c: Core do
    assert isundefined(snoop[c][l].op) "snoop slot busy";
    snoop[c][l].op := op;
    snoop[c][l].requester := home[l].cur.agent;
  end;
  home[l].snap := latest[l];
end;

procedure invalidate_caches(l: Line);
begin
  for c: Core do
    if home[l].sharer[c] then
      cache[c][l].inval := true;
      home[l].sharer[c] := false;
    end;
  end;
end;

function caches_done(l: Line): boolean;
begin
  return forall c: Core do !cache[c][l].inval end;
end;

procedure deliver(l: Line; v: Value);
var r: Agent;
begin
  r := home[l].cur.agent;
  switch home[l].cur.op
  case ReadOnce:
    -- a speculative line answers SnpOnce without data and may commit before
    -- the merge, so the read may also return the value current at the snoop
    assert v = latest[l] | v = home[l].snap "ReadOnce returned a stale value";
  case ReadShared:
    assert v = latest[l] "ReadShared returned a stale value";
    home[l].sharer[r.core] := true;
  case ReadUnique:
    assert v = latest[l] "ReadUnique returned a stale value";
    home[l].owner := r.core;
  case CAS:
    assert v = latest[l] "CAS compared a stale value";
    home[l].mem := home[l].cur.value;
    latest[l] := home[l].cur.value;
    undefine home[l].owner;
  else
  end;
  home[l].data := v;
  home[l].phase := HomeRespond;
end;

startstate
begin
  for l: Line do
    home[l].mem := 0;
    undefine home[l].owner;
    for c: Core do
      home[l].sharer[c] := false;
    end;
    undefine home[l].queue;
    home[l].count := 0;
    home[l].phase := HomeIdle;
    undefine home[l].cur;
    undefine home[l].data;
    undefine home[l].snap;
    latest[l] := 0;
  end;
  for c: Core do
    core[c].tx := TxIdle;
    for l: Line do
      core[c].rs[l] := false;
      undefine core[c].rv[l];
      core[c].ws[l].state := WsFree;
      undefine core[c].ws[l].data;
      core[c].ws[l].wb_busy := false;
      undefine snoop[c][l];
      snoop[c][l].result := false;
      snoop[c][l].retry := false;
      snoop[c][l].report := false;
      cache[c][l].state := CacheI;
      undefine cache[c][l].data;
      cache[c][l].fill := false;
      cache[c][l].inval := false;
    end;
    undefine core[c].cache_read;
    undefine core[c].walk;
    core[c].aborts := 0;
    core[c].holder := false;
    undefine core[c].timer;
    undefine core[c].ad_read;
    core[c].ad_pend := false;
    core[c].susp_abort := false;
    token_req[c] := false;
  end;
  undefine retry_table;
  undefine suspender;
  undefine grant;
  undefine grant_wait;
  walker_used := false;
end;

-- Core operations

ruleset c: Core do

  rule "begin"
    core[c].tx = TxIdle & (!token_req[c] | (!isundefined(grant) & grant = c))
  ==>
  begin
    core[c].tx := TxRun;
    if token_req[c] then
      core[c].holder := true;
      undefine grant_wait;
    end;
  end;

  ruleset l: Line do

    -- insert is visible to snoops before the core is sent to its cache
    rule "tx load"
      core[c].tx = TxRun & isundefined(core[c].cache_read) & !core[c].rs[l]
    ==>
    begin
      core[c].rs[l] := true;
      if core[c].ws[l].state != WsPend & core[c].ws[l].state != WsSpec then
        core[c].cache_read := l;
      end;
    end;

    rule "tx load reads cache"
      !isundefined(core[c].cache_read) & core[c].cache_read = l
      & cache[c][l].state = CacheS & !cache[c][l].fill
    ==>
    begin
      if isundefined(core[c].rv[l]) then
        core[c].rv[l] := cache[c][l].data;
      end;
      undefine core[c].cache_read;
    end;

    -- a store writes a value that differs from the committed one, so a
    -- lost or stale value always shows
    rule "tx store"
      core[c].tx = TxRun & core[c].ws[l].state = WsFree & !core[c].ws[l].wb_busy & room(l)
    ==>
    begin
      core[c].ws[l].state := WsPend;
      core[c].ws[l].data := 1 - latest[l];
      enqueue(l, block_agent(c), ReadUnique, 0);
    end;

    rule "walker CAS"
      WALKER & room(l) & isundefined(core[c].walk) & !walker_used
    ==>
    begin
      walker_used := true;
      core[c].walk := CAS;
      enqueue(l, walker_agent(c), CAS, 1 - latest[l]);
    end;

    rule "walker ReadOnce"
      WALKER & room(l) & isundefined(core[c].walk) & !walker_used
    ==>
    begin
      walker_used := true;
      core[c].walk := ReadOnce;
      enqueue(l, walker_agent(c), ReadOnce, 0);
    end;

    -- a transactional walk reads the PTE and logs its update
    rule "tx walk logs"
      WALKER & AD_UPDATE & core[c].tx = TxRun & isundefined(core[c].ad_read) & !walker_used
    ==>
    begin
      walker_used := true;
      core[c].ad_read := latest[l];
    end;

    -- at END the update takes the PTE's line into the write set and is
    -- compared there, through the transaction's own store
    rule "apply A/D update"
      core[c].tx = TxApply & !core[c].ad_pend
      & (core[c].ws[l].state = WsSpec
         | (core[c].ws[l].state = WsFree & !core[c].ws[l].wb_busy & room(l)))
    ==>
    begin
      if core[c].ws[l].state = WsSpec then
        -- the transaction's own store replaced the PTE, so memory's value
        -- no longer matters and the commit check is skipped
        if core[c].ws[l].data = core[c].ad_read then
          core[c].ws[l].data := 1 - core[c].ad_read;
          undefine core[c].ad_read;
          core[c].tx := TxEnd;
        else
          abort_tx(c, false);
        end;
      else
        core[c].ws[l].state := WsPend;
        core[c].ad_pend := true;
        enqueue(l, block_agent(c), ReadUnique, 0);
      end;
    end;

    rule "cache miss"
      room(l) & cache[c][l].state = CacheI & !cache[c][l].fill
      & (PLAIN_READS | (!isundefined(core[c].cache_read) & core[c].cache_read = l)
         | (SUSPEND & core[c].tx = TxSusp))
    ==>
    begin
      cache[c][l].fill := true;
      enqueue(l, cache_agent(c), ReadShared, 0);
    end;

    rule "cache invalidate"
      cache[c][l].inval
    ==>
    begin
      cache[c][l].inval := false;
      cache[c][l].state := CacheI;
      undefine cache[c][l].data;
    end;

    rule "drain"
      room(l) & core[c].ws[l].state = WsCommit & !core[c].ws[l].wb_busy
    ==>
    begin
      core[c].ws[l].state := WsDrain;
      core[c].ws[l].wb_busy := true;
      enqueue(l, block_agent(c), WriteBack, core[c].ws[l].data);
    end;

    -- the set reports its RETRY to the token unit a cycle after the check.
    -- The report uses the check's lookup, and an entry it takes is old if
    -- the holder has released since.
    rule "retry report"
      snoop[c][l].report
    ==>
    begin
      snoop[c][l].report := false;
      if RETRY_TABLE then
        table_take(l, snoop[c][l].requester, snoop[c][l].report_hit, !core[c].holder);
      end;
      undefine snoop[c][l].report_hit;
    end;

  end;

  rule "end"
    core[c].tx = TxRun & isundefined(core[c].cache_read)
  ==>
  begin
    if isundefined(core[c].ad_read) then
      core[c].tx := TxEnd;
    else
      core[c].tx := TxApply;
    end;
  end;

  -- A holder releases the token at SUSPEND. The hypervisor's own
  -- transaction, begun while the flag is set, is never suspended here.
  rule "suspend"
    SUSPEND & core[c].tx = TxRun & !core[c].susp_abort
    & (isundefined(suspender) | suspender = c)
  ==>
  begin
    suspender := c;
    core[c].tx := TxSusp;
    release_token(c);
  end;

  rule "resume"
    core[c].tx = TxSusp
  ==>
  begin
    core[c].tx := TxRun;
  end;

  -- ABORT, or RESUME in another context, leaves the flag clear
  rule "abort while suspended"
    core[c].tx = TxSusp
  ==>
  begin
    abort_tx(c, false);
    core[c].susp_abort := false;
  end;

  -- a transactional lookup or access while suspended
  rule "refused request"
    core[c].tx = TxSusp
  ==>
  begin
    abort_tx(c, false);
  end;

  -- RESUME, or ABORT outside a running transaction
  rule "flag cleared"
    core[c].susp_abort & core[c].tx = TxIdle
  ==>
  begin
    core[c].susp_abort := false;
  end;

  rule "commit"
    core[c].tx = TxEnd
    & (forall l: Line do core[c].ws[l].state != WsPend end)
    & (!COMMIT_WAITS_FOR_VERDICT | !verdict_pending(c))
  ==>
  begin
    commit_tx(c);
  end;

end;

-- Token, granted to any requester (covers round-robin)

ruleset c: Core do
  -- a grant comes two cycles after a release at the earliest, so never
  -- before the report of a RETRY judged by the last holder
  rule "token grant"
    isundefined(grant) & token_req[c]
    & forall d: Core do forall l: Line do !snoop[d][l].report end end
  ==>
  begin
    grant := c;
    if GRANT_WITHDRAW then
      grant_wait := 0;
    end;
  end;
end;

-- Home: one request per line at a time

ruleset l: Line do

  rule "home start"
    home[l].phase = HomeIdle & home[l].count > 0
    & forall c: Core do !snoop[c][l].result end
  ==>
  begin
    home[l].cur := home[l].queue[0];
    pop_head(l);

    if home[l].cur.op = WriteBack then
      if !isundefined(home[l].owner) & block_agent(home[l].owner) = home[l].cur.agent then
        home[l].mem := home[l].cur.value;
        undefine home[l].owner;
      end;
      home[l].phase := HomeRespond;
    elsif home[l].cur.op = ReadUnique | home[l].cur.op = CAS then
      invalidate_caches(l);
      if CACHES_BEFORE_BLOCK then
        home[l].phase := HomeInval;
      else
        snoop_blocks(l);
        home[l].phase := HomeSnoop;
      end;
    else
      snoop_blocks(l);
      home[l].phase := HomeSnoop;
    end;
  end;

  rule "home caches done"
    home[l].phase = HomeInval & caches_done(l)
  ==>
  begin
    snoop_blocks(l);
    home[l].phase := HomeSnoop;
  end;

  -- Every core judges a snoop in the cycle after its broadcast and acts on
  -- the merged result in the cycle it arrives, so each is one step here. A
  -- core that holds its check for its commit judges after the commit step.
  rule "snoop checks"
    exists c: Core do
      !isundefined(snoop[c][l].op) & isundefined(snoop[c][l].verdict) & !snoop[c][l].result
    end
  ==>
  begin
    for c: Core do
      if !isundefined(snoop[c][l].op) & isundefined(snoop[c][l].verdict) & !snoop[c][l].result then
        check_snoop(c, l);
      end;
    end;
  end;

  rule "snoop results"
    exists c: Core do snoop[c][l].result end
  ==>
  begin
    for c: Core do
      if snoop[c][l].result then
        take_result(c, l);
      end;
    end;
  end;

  -- skh_mport waits for every verdict before any core acts
  rule "home merge"
    home[l].phase = HomeSnoop & caches_done(l)
    & forall c: Core do !isundefined(snoop[c][l].verdict) & !snoop[c][l].report end
  ==>
  var retry: boolean;
  var data: boolean;
  var v: Value;
  var r: Request;
  begin
    retry := false;
    data := false;
    undefine v;
    for c: Core do
      if snoop[c][l].verdict = VrdRetry then
        retry := true;
      end;
      if snoop[c][l].verdict = VrdData then
        assert !data "two cores answered with data";
        data := true;
        v := snoop[c][l].data;
      end;
    end;
    for c: Core do
      snoop[c][l].result := true;
      snoop[c][l].retry := retry;
    end;

    if retry then
      r := home[l].cur;
      if RETRY_TO_BACK then
        r.holder_behind := false;
        push_back(l, r);
      else
        r.holder_behind := holder_queued_behind(l);
        push_front(l, r);
      end;
      undefine home[l].cur;
      undefine home[l].data;
      undefine home[l].snap;
      home[l].phase := HomeIdle;
    else
      table_free(l, home[l].cur.agent);
      if data then
        if home[l].cur.op != ReadOnce then
          home[l].mem := v;
          undefine home[l].owner;
        end;
      else
        v := home[l].mem;
        if home[l].cur.op != ReadOnce then
          undefine home[l].owner;
        end;
      end;
      deliver(l, v);
    end;
  end;

  rule "home respond"
    home[l].phase = HomeRespond
    & forall c: Core do !snoop[c][l].result end
  ==>
  var a: Agent;
  var c: Core;
  begin
    a := home[l].cur.agent;
    c := a.core;
    switch home[l].cur.op
    case ReadShared:
      cache[c][l].state := CacheS;
      cache[c][l].data := home[l].data;
      cache[c][l].fill := false;
      if !isundefined(core[c].cache_read) & core[c].cache_read = l then
        if isundefined(core[c].rv[l]) then
          core[c].rv[l] := home[l].data;
        end;
        undefine core[c].cache_read;
      end;
    case ReadUnique:
      if core[c].ws[l].state = WsOrphan then
        core[c].ws[l].state := WsFree;
      else
        assert core[c].ws[l].state = WsPend "ReadUnique answered to no entry";
        core[c].ws[l].state := WsSpec;
        if core[c].ad_pend then
          core[c].ad_pend := false;
          if home[l].data = core[c].ad_read then
            core[c].ws[l].data := 1 - core[c].ad_read;
            core[c].tx := TxEnd;
          else
            abort_tx(c, false);
          end;
        end;
      end;
    case WriteBack:
      core[c].ws[l].wb_busy := false;
      if core[c].ws[l].state = WsDrain then
        core[c].ws[l].state := WsFree;
        undefine core[c].ws[l].data;
      end;
    else
      undefine core[c].walk;
    end;
    undefine home[l].cur;
    undefine home[l].data;
    undefine home[l].snap;
    home[l].phase := HomeIdle;
  end;

end;

-- Time: holder delay and grant timeout

rule "tick"
  exists c: Core do core[c].holder & !isundefined(core[c].timer) & core[c].timer < DELAY_LIMIT end
  | !isundefined(grant_wait)
==>
begin
  for c: Core do
    if core[c].holder & !isundefined(core[c].timer) & core[c].timer < DELAY_LIMIT then
      core[c].timer := core[c].timer + 1;
    end;
  end;
  if !isundefined(grant_wait) then
    if grant_wait < GRANT_TIMEOUT then
      grant_wait := grant_wait + 1;
    else
      -- a timed-out grant drops the request too, or the next BEGIN hangs
      token_req[grant] := false;
      undefine grant;
      undefine grant_wait;
    end;
  end;
end;

-- Invariants

invariant "token exclusive"
  forall a: Core do forall b: Core do
    a = b | !(core[a].holder & core[b].holder)
  end end
  & forall c: Core do !core[c].holder | (!isundefined(grant) & grant = c) end;

invariant "one writer"
  forall l: Line do forall a: Core do forall b: Core do
    a = b
    | !((core[a].ws[l].state = WsCommit | core[a].ws[l].state = WsDrain)
        & (core[b].ws[l].state = WsCommit | core[b].ws[l].state = WsDrain | core[b].ws[l].state = WsSpec)
        & !snoop[a][l].result & !snoop[b][l].result)
  end end end;

invariant "cached copies current"
  forall c: Core do forall l: Line do
    cache[c][l].state != CacheS | cache[c][l].inval | cache[c][l].data = latest[l]
  end end;

invariant "committed value kept"
  forall l: Line do
    home[l].phase != HomeIdle
    | (exists c: Core do snoop[c][l].result end)
    | (exists c: Core do
         (core[c].ws[l].state = WsCommit | core[c].ws[l].state = WsDrain)
         & core[c].ws[l].data = latest[l]
       end)
    | (home[l].mem = latest[l]
       & forall c: Core do core[c].ws[l].state != WsCommit & core[c].ws[l].state != WsDrain end)
  end;

invariant "suspended transaction holds no token"
  forall c: Core do
    core[c].tx != TxSusp
    | (!core[c].holder & !token_req[c] & (isundefined(grant) | grant != c))
  end;

invariant "flag only after a suspension"
  forall c: Core do
    !core[c].susp_abort
    | (core[c].tx != TxSusp & !isundefined(suspender) & suspender = c)
  end;

-- a RETRY is only given below the limit, so the request it delays is
-- answered at the holder's first conflicting snoop after the limit
invariant "holder timer bounded"
  forall c: Core do
    isundefined(core[c].timer) | core[c].holder
  end;

liveness "requests complete"
  !PROGRESS | forall l: Line do home[l].count = 0 & home[l].phase = HomeIdle end;

liveness "transactions end"
  !PROGRESS | forall c: Core do core[c].tx = TxIdle end;
