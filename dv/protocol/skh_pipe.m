-- Skomer-HTM snoop check and commit path of one core, cycle by cycle

const
  DELAY_LIMIT: 3;
  RESNOOP: 2;
  -- the merged result comes from a register, two cycles after the verdict
  -- at the earliest and one cycle later while another core holds its check
  MERGE_MIN: 2;
  MERGE_MAX: 3;
  INVAL_MAX: 4;
  QDEPTH: 2;
  AGE_MAX: DELAY_LIMIT + 2 * (2 * RESNOOP + INVAL_MAX + 5 + MERGE_MAX);

  -- Protocol rules under check. Setting one to false replays the plan as
  -- first written, and the checker then finds the counterexample for it.
  HOLD_FROM_DECISION: true;
  NO_DECISION_WHILE_VERDICT: true;
  HOLD_IN_COMMIT: true;
  MASK_READ_SET: true;
  KEEP_ORPHANS: true;
  MERGE_BEFORE_ACT: true;
  RETRY_TO_BACK: true;
  CACHES_BEFORE_BLOCK: true;
  COMMITTED_ANSWERS_OWN: true;
  ENTRY_CHECKED_AT_RESULT: true;
  RETRY_TABLE: true;

type
  Value: 0..1;
  Slot: 0..QDEPTH-1;
  Count: 0..QDEPTH;
  Age: 0..AGE_MAX+1;

  Who: enum {Other, OwnTxset, OwnCache};
  ReqKind: enum {ReqRU, ReqWB, ReqRS, ReqOtherRU, ReqOtherRS};
  SnpOp: enum {SnpShared, SnpUnique};
  Verdict: enum {VrdNone, VrdConflict, VrdRetry, VrdData};
  TxPhase: enum {TxIdle, TxRun, TxEnd, TxCommit, TxClear};
  WsState: enum {WsFree, WsPend, WsSpec, WsCommit, WsDrain, WsOrphan};
  LoadStage: enum {LdInsert, LdAnswer, LdCache, LdFill};
  HomePhase: enum {HomeIdle, HomeInval, HomeSnoop, HomeRespond};
  CoreOp: enum {OpNone, OpBegin, OpLoad, OpStore, OpEnd, OpPlainLoad};

  Request: record
    kind: ReqKind;
    retried: boolean;
    retrier: 0..3;
    age: Age;
    holder_behind: boolean;
  end;

  SnoopIn: record
    op: SnpOp;
    who: Who;
  end;

  VerdictReg: record
    verdict: Verdict;
    data: Value;
    wait: 0..MERGE_MAX;
    op: SnpOp;
  end;

var
  -- core: transaction, read set, write-set entry, load and snoop stages
  tx: TxPhase;
  rs: boolean;
  rv: Value;
  ws: WsState;
  ws_data: Value;
  id_busy: boolean;
  load: LoadStage;
  -- a snoop leaves the home into the broadcast register at a clock, and
  -- reaches S0 at the next
  fan: SnoopIn;
  fan_loaded: boolean;
  s0: SnoopIn;
  s1: VerdictReg;
  -- a RETRY judged in the last cycle, reported to the token unit in this one
  report: boolean;
  holder: boolean;
  timer: 0..DELAY_LIMIT;

  -- inputs registered for the next clock
  res_valid: boolean;
  res_retry: boolean;
  rsp_valid: boolean;
  wb_done: boolean;

  -- data cache, home and the other agents
  cache_valid: boolean;
  cache_data: Value;
  cache_fill: boolean;
  cache_inval: boolean;
  inval_age: 0..INVAL_MAX;
  queue: array[Slot] of Request;
  count: Count;
  cur: Request;
  phase: HomePhase;
  mem: Value;
  owner_core: boolean;
  other_busy: boolean;
  home_wait: 0..RESNOOP;
  latest: Value;

-- Home queue

function room(): boolean;
begin
  if isundefined(cur.kind) then
    return count < QDEPTH;
  end;
  return count + 1 < QDEPTH;
end;

procedure enqueue(k: ReqKind);
begin
  assert count < QDEPTH "home queue overflow";
  queue[count].kind := k;
  queue[count].retried := false;
  undefine queue[count].retrier;
  queue[count].holder_behind := false;
  undefine queue[count].age;
  count := count + 1;
end;

procedure pop_head();
begin
  for i: Slot do
    if i + 1 < count then
      queue[i] := queue[i + 1];
    end;
  end;
  count := count - 1;
  undefine queue[count];
end;

function own_queued(): boolean;
begin
  return exists i: Slot do i < count & queue[i].kind = ReqRU end;
end;

function home_ready(): boolean;
begin
  return (phase = HomeIdle & count > 0 & isundefined(s1.verdict) & !res_valid)
    | (phase = HomeInval & !cache_inval)
    | (phase = HomeRespond & !res_valid & !rsp_valid);
end;

-- who gave the last RETRY: 0 another core's holder transaction, 1 our
-- holder transaction, 2 an earlier one of ours, 3 an earlier one of another
-- core

-- Core helpers

procedure release_token();
begin
  holder := false;
  undefine timer;
end;

procedure abort_tx();
begin
  rs := false;
  undefine rv;
  undefine load;
  switch ws
  case WsSpec:
    ws := WsFree;
    undefine ws_data;
  case WsPend:
    if KEEP_ORPHANS then
      ws := WsOrphan;
    else
      ws := WsFree;
    end;
    undefine ws_data;
  else
  end;
  tx := TxIdle;
  release_token();
end;

function judge(): Verdict;
var own: boolean;
var conflict: boolean;
begin
  own := s0.who = OwnTxset;
  if !COMMITTED_ANSWERS_OWN & s0.who = OwnCache then
    return VrdNone;
  end;

  if ws = WsCommit | ws = WsDrain then
    return VrdData;
  end;

  conflict := false;
  if !own then
    if ws = WsSpec then
      conflict := true;
    end;
    if rs & s0.op = SnpUnique then
      if !MASK_READ_SET | tx = TxRun | tx = TxEnd then
        conflict := true;
      end;
    end;
  end;
  if !conflict then
    return VrdNone;
  end;

  assert tx != TxCommit & tx != TxClear & tx != TxIdle "conflict judged after the commit point";
  -- the token unit's retry table refuses a request that another holder
  -- transaction retried
  if holder & RETRY_TABLE & !isundefined(cur.kind) then
    if cur.retried & cur.retrier != 1 then
      return VrdConflict;
    end;
  end;
  if holder then
    if isundefined(timer) then
      return VrdRetry;
    elsif timer < DELAY_LIMIT then
      return VrdRetry;
    end;
  end;
  return VrdConflict;
end;

-- Merged result, taken by the core at a clock edge
procedure act(retry: boolean);
begin
  switch s1.verdict
  case VrdConflict:
    assert tx = TxRun | tx = TxEnd "abort ordered after the commit point";
    if holder & !isundefined(timer) then
      if timer = DELAY_LIMIT & cur.holder_behind & own_queued() then
        error "token holder starved behind the request it delayed";
      end;
    end;
    abort_tx();
  case VrdData:
    -- the entry may have drained and been taken again since the check
    if !retry & (!ENTRY_CHECKED_AT_RESULT | ws = WsCommit | ws = WsDrain) then
      ws := WsFree;
      undefine ws_data;
    end;
  else
  end;
  undefine s1;
end;

function verdict_waits(): boolean;
begin
  return !isundefined(s1.verdict) & s1.verdict = VrdConflict;
end;

function op_ok(op: CoreOp): boolean;
begin
  switch op
  case OpNone:
    return true;
  case OpBegin:
    return tx = TxIdle;
  case OpLoad:
    return tx = TxRun & isundefined(load);
  case OpStore:
    -- stores wait for a draining or orphaned entry of the line
    return tx = TxRun & (ws = WsPend | ws = WsSpec | (ws = WsFree & room()));
  case OpEnd:
    return tx = TxRun & isundefined(load);
  case OpPlainLoad:
    return !cache_valid & !cache_fill & isundefined(load) & room();
  end;
  return false;
end;

startstate
begin
  tx := TxIdle;
  rs := false;
  undefine rv;
  ws := WsFree;
  undefine ws_data;
  id_busy := false;
  undefine load;
  undefine fan;
  fan_loaded := false;
  undefine s0;
  undefine s1;
  report := false;
  holder := false;
  undefine timer;
  res_valid := false;
  res_retry := false;
  rsp_valid := false;
  wb_done := false;
  cache_valid := false;
  undefine cache_data;
  cache_fill := false;
  cache_inval := false;
  undefine inval_age;
  undefine queue;
  count := 0;
  undefine cur;
  phase := HomeIdle;
  mem := 0;
  owner_core := false;
  other_busy := false;
  home_wait := 0;
  latest := 0;
end;

-- One clock of the core

ruleset op: CoreOp; v: Value; take_token: boolean do
  rule "clock"
    op_ok(op)
    & (op = OpStore | v = 0)
    & (op = OpBegin | !take_token)
    -- the home, the merge and the data caches answer within their bounds
    & (isundefined(s1.wait) | s1.wait < MERGE_MAX | res_valid)
    & (isundefined(inval_age) | inval_age < INVAL_MAX)
    & (home_wait < RESNOOP | !home_ready())
  ==>
  var decide: boolean;
  var hold: boolean;
  var vrd: Verdict;
  var had_res: boolean;
  var retry: boolean;
  begin
    had_res := res_valid;
    retry := res_retry;

    -- the RETRY of the last cycle takes its retry-table entry now, as if
    -- in the judging cycle
    if report then
      report := false;
      if cur.retried then
        if cur.retrier != 1 then
          error "request retried by a second holder";
        end;
      end;
      cur.retried := true;
      cur.retrier := 1;
      if isundefined(cur.age) then
        cur.age := 0;
      end;
    end;

    -- decision and snoop hold from start-of-cycle state
    decide := tx = TxEnd & ws != WsPend & isundefined(load);
    if NO_DECISION_WHILE_VERDICT & verdict_waits() then
      decide := false;
    end;
    hold := (HOLD_IN_COMMIT & tx = TxCommit) | (HOLD_FROM_DECISION & decide);

    -- snoop check
    undefine vrd;
    if !isundefined(s0.op) & !hold then
      assert isundefined(s1.verdict) "verdict register busy";
      vrd := judge();
    end;

    -- commit sequence
    if tx = TxClear then
      rs := false;
      undefine rv;
      tx := TxIdle;
    elsif tx = TxCommit then
      if rs & !isundefined(rv) then
        assert rv = latest "committed transaction read a stale value";
      end;
      if ws = WsSpec then
        ws := WsCommit;
        latest := ws_data;
      end;
      tx := TxClear;
      release_token();
    elsif decide then
      tx := TxCommit;
    end;

    -- register the verdict
    if !isundefined(vrd) then
      s1.verdict := vrd;
      s1.op := s0.op;
      s1.wait := 0;
      if vrd = VrdData then
        s1.data := ws_data;
      end;
      if vrd = VrdRetry & isundefined(timer) then
        timer := 0;
      end;
      if vrd = VrdRetry then
        report := true;
      end;
      undefine s0;
      if !MERGE_BEFORE_ACT then
        -- act on our own verdict at once
        switch vrd
        case VrdConflict:
          abort_tx();
        case VrdData:
          ws := WsFree;
          undefine ws_data;
        else
        end;
      end;
    elsif !isundefined(s1.wait) & !had_res then
      s1.wait := s1.wait + 1;
    end;

    -- the broadcast register feeds the snoop input register
    if fan_loaded & isundefined(s0.op) then
      s0 := fan;
      undefine fan;
      fan_loaded := false;
    elsif !isundefined(fan.op) then
      fan_loaded := true;
    end;

    -- merged result
    if had_res then
      res_valid := false;
      res_retry := false;
      if MERGE_BEFORE_ACT then
        act(retry);
      else
        undefine s1;
      end;
    end;

    -- ReadUnique data and WriteBack completion
    if rsp_valid then
      rsp_valid := false;
      id_busy := false;
      if ws = WsOrphan then
        ws := WsFree;
      elsif ws = WsPend then
        ws := WsSpec;
      end;
    end;
    if wb_done then
      wb_done := false;
      if ws = WsDrain then
        ws := WsFree;
        undefine ws_data;
      end;
    end;

    -- requests toward the home take their slot first
    -- an abort taken at this edge wins over the request
    switch op
    case OpStore:
      if tx = TxRun then
        if ws = WsFree then
          assert !id_busy "transaction id reused while in flight";
          ws := WsPend;
          id_busy := true;
          enqueue(ReqRU);
        end;
        ws_data := v;
      end;
    case OpPlainLoad:
      cache_fill := true;
      enqueue(ReqRS);
    else
    end;

    -- load pipeline: the insert lands a cycle before the answer
    if !isundefined(load) then
      switch load
      case LdInsert:
        rs := true;
        if ws = WsPend | ws = WsSpec then
          undefine load;
        else
          load := LdAnswer;
        end;
      case LdAnswer:
        load := LdCache;
      case LdCache:
        if cache_valid then
          if isundefined(rv) then
            rv := cache_data;
          end;
          undefine load;
        elsif !cache_fill & room() then
          cache_fill := true;
          enqueue(ReqRS);
          load := LdFill;
        end;
      else
      end;
    end;

    -- core request
    switch op
    case OpBegin:
      tx := TxRun;
      holder := take_token;
      -- a new holder transaction starts a new delay
      if take_token then
        for i: Slot do
          if i < count then
            if queue[i].retried & queue[i].retrier = 1 then
              queue[i].retrier := 2;
            end;
            if queue[i].retried & queue[i].retrier = 0 then
              queue[i].retrier := 3;
            end;
          end;
        end;
        if !isundefined(cur.kind) then
          if cur.retried & cur.retrier = 1 then
            cur.retrier := 2;
          end;
          if cur.retried & cur.retrier = 0 then
            cur.retrier := 3;
          end;
        end;
      end;
    case OpLoad:
      if tx = TxRun then
        load := LdInsert;
      end;
    case OpEnd:
      if tx = TxRun then
        tx := TxEnd;
      end;
    else
    end;

    -- drain
    if ws = WsCommit & room() then
      ws := WsDrain;
      enqueue(ReqWB);
    end;

    -- timers
    if holder & !isundefined(timer) then
      if timer < DELAY_LIMIT then
        timer := timer + 1;
      end;
    end;
    if cache_inval then
      inval_age := inval_age + 1;
    end;
    -- time spent behind other requests for the line is not delay
    if count > 0 & phase = HomeIdle then
      if queue[0].retried then
        queue[0].age := queue[0].age + 1;
      end;
    end;
    if home_ready() then
      home_wait := home_wait + 1;
    else
      home_wait := 0;
    end;
    if phase = HomeInval | phase = HomeSnoop then
      if cur.retried then
        cur.age := cur.age + 1;
      end;
    end;
  end;
end;

-- Other agents

-- another core's holder transaction releases the token
rule "other release"
  RETRY_TABLE & !holder
  & ((exists i: Slot do i < count & queue[i].retried & queue[i].retrier = 0 end)
     | (!isundefined(cur.kind) & cur.retried & cur.retrier = 0))
==>
begin
  for i: Slot do
    if i < count then
      if queue[i].retried & queue[i].retrier = 0 then
        queue[i].retrier := 3;
      end;
    end;
  end;
  if !isundefined(cur.kind) then
    if cur.retried & cur.retrier = 0 then
      cur.retrier := 3;
    end;
  end;
end;

ruleset unique: boolean do
  rule "other request"
    !other_busy & room()
  ==>
  begin
    other_busy := true;
    if unique then
      enqueue(ReqOtherRU);
    else
      enqueue(ReqOtherRS);
    end;
  end;
end;

rule "cache invalidate"
  cache_inval
==>
begin
  cache_inval := false;
  undefine inval_age;
  cache_valid := false;
  undefine cache_data;
end;

-- Home

procedure send_snoop(op: SnpOp; who: Who);
begin
  assert isundefined(fan.op) & isundefined(s0.op) & isundefined(s1.verdict)
    "snoop sent before the last one finished";
  fan.op := op;
  fan.who := who;
  phase := HomeSnoop;
end;

rule "home start"
  phase = HomeIdle & count > 0 & isundefined(s1.verdict) & !res_valid
==>
begin
  home_wait := 0;
  cur := queue[0];
  pop_head();
  switch cur.kind
  case ReqWB:
    if owner_core then
      mem := ws_data;
      owner_core := false;
    end;
    phase := HomeRespond;
  case ReqRS:
    send_snoop(SnpShared, OwnCache);
  case ReqOtherRS:
    send_snoop(SnpShared, Other);
  else
    if cache_valid & !cache_inval then
      cache_inval := true;
      inval_age := 0;
    end;
    if CACHES_BEFORE_BLOCK then
      phase := HomeInval;
    elsif cur.kind = ReqRU then
      send_snoop(SnpUnique, OwnTxset);
    else
      send_snoop(SnpUnique, Other);
    end;
  end;
end;

rule "home caches done"
  phase = HomeInval & !cache_inval
==>
begin
  home_wait := 0;
  if cur.kind = ReqRU then
    send_snoop(SnpUnique, OwnTxset);
  else
    send_snoop(SnpUnique, Other);
  end;
end;

-- skh_mport merges this core's verdict with the other cores'; another
-- core holding the token can still turn the result into RETRY
ruleset third_retry: boolean do
  rule "merge"
    phase = HomeSnoop & !isundefined(s1.verdict) & !res_valid & !cache_inval
    & isundefined(s0.op) & s1.wait >= MERGE_MIN & !report
    & (!third_retry | (!holder & (isundefined(cur.age) | cur.age < DELAY_LIMIT)
                       & (!RETRY_TABLE | !cur.retried | cur.retrier = 0)))
  ==>
  var retry: boolean;
  var data: Value;
  var r: Request;
  begin
    home_wait := 0;
    retry := s1.verdict = VrdRetry | third_retry;
    res_valid := true;
    res_retry := retry;

    if retry then
      r := cur;
      if s1.verdict != VrdRetry then
        if r.retried & r.retrier != 0 then
          error "request retried by a second holder";
        end;
        r.retrier := 0;
        r.retried := true;
      end;
      if isundefined(r.age) then
        r.age := 0;
      end;
      if RETRY_TO_BACK then
        r.holder_behind := false;
        queue[count] := r;
      else
        r.holder_behind := own_queued();
        for i: Slot do
          if i < count then
            queue[count - i] := queue[count - i - 1];
          end;
        end;
        queue[0] := r;
      end;
      count := count + 1;
      undefine cur;
      phase := HomeIdle;
    else
      if s1.verdict = VrdData then
        data := s1.data;
        mem := data;
        owner_core := false;
      else
        data := mem;
      end;
      assert data = latest "home returned a stale value";
      switch cur.kind
      case ReqRU:
        owner_core := true;
        rsp_valid := true;
      case ReqRS:
        cache_valid := true;
        cache_data := data;
        cache_fill := false;
        if !isundefined(load) then
          if load = LdFill then
            if isundefined(rv) & tx != TxIdle then
              rv := data;
            end;
            undefine load;
          end;
        end;
      case ReqOtherRU:
        -- the other agent writes the line and writes it back at once
        owner_core := false;
        latest := 1 - data;
        mem := latest;
        other_busy := false;
      case ReqOtherRS:
        other_busy := false;
      else
      end;
      phase := HomeRespond;
    end;
  end;
end;

rule "home respond"
  phase = HomeRespond & !res_valid & !rsp_valid
==>
begin
  home_wait := 0;
  if cur.kind = ReqWB then
    wb_done := true;
  end;
  undefine cur;
  phase := HomeIdle;
end;

-- Invariants

invariant "one writer"
  (ws != WsCommit & ws != WsSpec) | owner_core | !isundefined(s1.verdict) | res_valid;

invariant "committed value kept"
  phase != HomeIdle | !isundefined(s0.op) | !isundefined(s1.verdict) | res_valid
  | ((ws = WsCommit | ws = WsDrain) & ws_data = latest)
  | (ws != WsCommit & ws != WsDrain & mem = latest);

invariant "cached copy current"
  !cache_valid | cache_inval | cache_data = latest;

invariant "bounded delay"
  (forall i: Slot do i >= count | !queue[i].retried | queue[i].age <= AGE_MAX end)
  & (isundefined(cur.kind) | !cur.retried | cur.age <= AGE_MAX);

liveness "transaction ends"
  tx = TxIdle;

liveness "home drains"
  count = 0 & phase = HomeIdle;
