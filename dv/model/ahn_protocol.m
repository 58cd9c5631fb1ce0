-- Angler-HN message protocol at three requesters, two lines and two trackers

const
  RN_COUNT: 3;
  LINE_COUNT: 2;
  TRACKER_COUNT: 2;
  -- Requests issued in one run, over all requesters
  REQUEST_BUDGET: 5;

type
  Rn: scalarset(RN_COUNT);
  Line: scalarset(LINE_COUNT);
  Tracker: scalarset(TRACKER_COUNT);
  Half: scalarset(2);
  RnSet: array [Rn] of boolean;

  -- A half is CURRENT when it holds the last write serialized for its bytes
  -- and undefined when the copy does not hold those bytes.
  Freshness: enum {CURRENT, STALE};
  Data: array [Half] of Freshness;

  CacheState: enum {C_I, C_UC, C_UD, C_SC, C_SD, C_UDP, C_UCE};
  SfState: enum {SF_I, SF_S, SF_O, SF_U};

  ReqOp: enum {NO_REQ, READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE,
               WRITE_BACK_FULL, WRITE_BACK_PTL, EVICT, STASH_ONCE_SHARED};
  SnpOp: enum {NO_SNP, SNP_SHARED_FWD, SNP_UNIQUE, SNP_CLEAN_INVALID,
               SNP_STASH_SHARED};
  SnpRspOp: enum {NO_SNP_RSP, SNP_RESP, SNP_RESP_FWDED, SNP_RESP_DATA,
                  SNP_RESP_DATA_PTL};
  RspOp: enum {NO_RSP, COMP_DBID_RESP};

  Stage: enum {T_CHAIN, T_LOOKUP, T_PARKED, T_SNOOP, T_WRITE, T_FINISH};
  BinvStage: enum {B_WAIT_HEAD, B_SNOOP, B_WRITE};

  CacheLine: record
    state: CacheState;
    data: Data;
  end;

  Requester: record
    cache: array [Line] of CacheLine;
    op: ReqOp;
    line: Line;
    retried: boolean;
    target: Rn;
  end;

  RspMsg: record
    op: RspOp;
    tid: Tracker;
  end;

  DatMsg: record
    valid: boolean;
    line: Line;
    state: CacheState;
    data: Data;
    tid: Tracker;
  end;

  SnpMsg: record
    op: SnpOp;
    line: Line;
    fwd: Rn;
  end;

  SnpRspMsg: record
    op: SnpRspOp;
    line: Line;
    state: CacheState;
    data: Data;
  end;

  MemWriteMsg: record
    valid: boolean;
    line: Line;
    data: Data;
  end;

  SfEntry: record
    state: SfState;
    tag: Line;
    owner: Rn;
    presence: RnSet;
  end;

  TrackerEntry: record
    valid: boolean;
    rn: Rn;
    op: ReqOp;
    line: Line;
    target: Rn;
    has_prev: boolean;
    prev: Tracker;
    stage: Stage;
    old_state: SfState;
    old_owner: Rn;
    others: RnSet;
    snp_due: RnSet;
    ack_due: boolean;
    wdat_due: boolean;
    fwded: boolean;
    q_state: CacheState;
    req_data: Data;
    snp_data: Data;
  end;

  BinvSlot: record
    valid: boolean;
    line: Line;
    stage: BinvStage;
    holders: RnSet;
    snp_data: Data;
  end;

var
  -- Requesters and the fabric. Each message in flight has its own slot, and
  -- any slot can be delivered next.
  rn: array [Rn] of Requester;
  rsp: array [Rn] of RspMsg;
  dat: array [Rn] of DatMsg;
  snp: array [Rn] of array [Tracker] of SnpMsg;
  fwded_rsp: array [Rn] of array [Tracker] of SnpRspMsg;
  binv_snp: array [Rn] of SnpMsg;
  mem_write: array [Tracker] of MemWriteMsg;
  binv_mem_write: MemWriteMsg;

  -- Home
  sf: SfEntry;
  tracker: array [Tracker] of TrackerEntry;
  binv: BinvSlot;
  -- Requester granted most recently while other retries wait
  last_granted: Rn;
  issued: 0..REQUEST_BUDGET;
  finished: boolean;

  -- Subordinate
  memory: array [Line] of Data;

-- Helpers

function IsUnique(s: CacheState): boolean;
begin
  return s = C_UC | s = C_UD | s = C_UDP | s = C_UCE;
end;

function IsDirty(s: CacheState): boolean;
begin
  return s = C_UD | s = C_SD | s = C_UDP;
end;

function IsClean(s: CacheState): boolean;
begin
  return s = C_UC | s = C_SC | s = C_UCE;
end;

function IsFull(d: Data): boolean;
begin
  return forall h: Half do !isundefined(d[h]) end;
end;

function IsEmpty(d: Data): boolean;
begin
  return forall h: Half do isundefined(d[h]) end;
end;

function SetEmpty(s: RnSet): boolean;
begin
  return forall r: Rn do !s[r] end;
end;

function Merge(upper: Data; lower: Data): Data;
var result: Data;
begin
  for h: Half do
    if !isundefined(upper[h]) then
      result[h] := upper[h];
    elsif !isundefined(lower[h]) then
      result[h] := lower[h];
    else
      undefine result[h];
    end;
  end;
  return result;
end;

function Tracked(l: Line; r: Rn): boolean;
begin
  return (sf.state != SF_I & sf.tag = l & sf.presence[r])
       | (binv.valid & binv.line = l & binv.holders[r]);
end;

function LookedUp(t: Tracker): boolean;
begin
  return tracker[t].valid
       & tracker[t].stage != T_CHAIN
       & tracker[t].stage != T_LOOKUP
       & tracker[t].stage != T_PARKED;
end;

function Busy(r: Rn; l: Line): boolean;
begin
  return rn[r].op != NO_REQ & rn[r].line = l;
end;

procedure ClearTracker(t: Tracker);
begin
  undefine tracker[t];
  tracker[t].valid := false;
end;

procedure ClearRequest(r: Rn);
begin
  rn[r].op := NO_REQ;
  rn[r].retried := false;
  undefine rn[r].line;
  undefine rn[r].target;
end;

procedure Invalidate(r: Rn; l: Line);
begin
  undefine rn[r].cache[l];
  rn[r].cache[l].state := C_I;
end;

procedure CheckCurrent(d: Data);
begin
  for h: Half do
    assert !isundefined(d[h]) "data to a requester is not a full line";
    assert d[h] = CURRENT "read does not return the last write";
  end;
end;

procedure Supersede(var d: Data; h: Half);
begin
  if !isundefined(d[h]) then
    d[h] := STALE;
  end;
end;

-- A store makes every other copy of its bytes, held or in flight, old.
procedure MakeStale(l: Line; h: Half);
begin
  memory[l][h] := STALE;
  for r: Rn do
    if rn[r].cache[l].state != C_I then
      Supersede(rn[r].cache[l].data, h);
    end;
    if dat[r].valid & dat[r].line = l then
      Supersede(dat[r].data, h);
    end;
  end;
  for t: Tracker do
    if mem_write[t].valid & mem_write[t].line = l then
      Supersede(mem_write[t].data, h);
    end;
    if tracker[t].valid & tracker[t].line = l then
      Supersede(tracker[t].req_data, h);
      Supersede(tracker[t].snp_data, h);
    end;
  end;
  if binv_mem_write.valid & binv_mem_write.line = l then
    Supersede(binv_mem_write.data, h);
  end;
  if binv.valid & binv.line = l then
    Supersede(binv.snp_data, h);
  end;
end;

-- Home outputs

-- Comp and the CompAck that may follow it are taken as they are sent. The
-- flow owes nothing else at that point, so a delay would only postpone its
-- retirement.
procedure Complete(r: Rn);
var l: Line;
begin
  assert rn[r].op != NO_REQ & !rn[r].retried "Comp without a request";
  l := rn[r].line;
  switch rn[r].op
  case CLEAN_UNIQUE:
    switch rn[r].cache[l].state
    case C_SC: rn[r].cache[l].state := C_UC;
    case C_SD: rn[r].cache[l].state := C_UD;
    case C_I: rn[r].cache[l].state := C_UCE;
    else error "CleanUnique completes in an unexpected state";
    end;
  case EVICT, STASH_ONCE_SHARED:
  else
    error "Comp for a request that expects none";
  end;
  ClearRequest(r);
end;

procedure SendRsp(t: Tracker; r: Rn; op: RspOp);
begin
  assert rsp[r].op = NO_RSP "response slot busy";
  rsp[r].op := op;
  rsp[r].tid := t;
end;

procedure SendData(t: Tracker; r: Rn; s: CacheState; d: Data);
begin
  assert !dat[r].valid "data slot busy";
  CheckCurrent(d);
  dat[r].valid := true;
  dat[r].line := tracker[t].line;
  dat[r].state := s;
  dat[r].data := d;
  dat[r].tid := t;
  tracker[t].ack_due := true;
end;

-- Memory reads are taken at issue. The flow holds its line, so nothing can
-- write the line before the subordinate would have read it.
procedure ReadDirect(t: Tracker; s: CacheState);
begin
  SendData(t, tracker[t].rn, s, memory[tracker[t].line]);
end;

function ReadMerged(t: Tracker): Data;
begin
  return Merge(tracker[t].snp_data, memory[tracker[t].line]);
end;

procedure WriteMemory(t: Tracker; d: Data);
begin
  assert !mem_write[t].valid "memory write slot busy";
  assert !IsEmpty(d) "memory write without data";
  mem_write[t].valid := true;
  mem_write[t].line := tracker[t].line;
  mem_write[t].data := d;
  tracker[t].stage := T_WRITE;
end;

procedure SendSnoop(t: Tracker; r: Rn; op: SnpOp);
begin
  assert snp[r][t].op = NO_SNP "snoop slot busy";
  assert r != tracker[t].rn "requester snooped by its own request";
  snp[r][t].op := op;
  snp[r][t].line := tracker[t].line;
  if op = SNP_SHARED_FWD then
    snp[r][t].fwd := tracker[t].rn;
  end;
  tracker[t].snp_due[r] := true;
end;

procedure SnoopOthers(t: Tracker; op: SnpOp);
begin
  for r: Rn do
    if tracker[t].others[r] then
      SendSnoop(t, r, op);
    end;
  end;
end;

-- Filter

procedure WriteEntry(l: Line; s: SfState; owner: Rn; presence: RnSet);
begin
  if s = SF_I | SetEmpty(presence) then
    undefine sf;
    sf.state := SF_I;
  else
    sf.state := s;
    sf.tag := l;
    if s = SF_O | s = SF_U then
      sf.owner := owner;
    else
      undefine sf.owner;
    end;
    sf.presence := presence;
  end;
end;

-- Returns false when the lookup must park.
function Lookup(t: Tracker): boolean;
var
  r: Rn;
  l: Line;
  hit: boolean;
  old: SfEntry;
  others: RnSet;
  presence: RnSet;
  write: boolean;
  new_state: SfState;
  new_owner: Rn;
  owner_is_r: boolean;
begin
  r := tracker[t].rn;
  l := tracker[t].line;

  -- Back-invalidation match
  if binv.valid & binv.line = l then
    return false;
  end;

  hit := sf.state != SF_I & sf.tag = l;
  if hit then
    old := sf;
  else
    undefine old;
    old.state := SF_I;
    for q: Rn do old.presence[q] := false; end;
  end;
  others := old.presence;
  others[r] := false;
  owner_is_r := (old.state = SF_O | old.state = SF_U) & old.owner = r;

  -- Lookup write
  write := false;
  undefine new_owner;
  presence := others;
  switch tracker[t].op
  case READ_SHARED:
    write := true;
    presence[r] := true;
    if old.state = SF_I | SetEmpty(others) then
      new_state := SF_U;
      new_owner := r;
    elsif old.state = SF_S then
      new_state := SF_S;
    else
      assert !owner_is_r "read from the recorded owner with other holders";
      new_state := SF_O;
      new_owner := old.owner;
    end;
  case READ_UNIQUE:
    write := true;
    new_state := SF_U;
    new_owner := r;
    presence[r] := true;
  case CLEAN_UNIQUE:
    write := true;
    new_state := SF_U;
    new_owner := r;
    presence[r] := true;
  case STASH_ONCE_SHARED:
    write := old.state = SF_I | old.state = SF_S;
    new_state := SF_S;
    presence := old.presence;
    presence[tracker[t].target] := true;
  case WRITE_BACK_FULL, WRITE_BACK_PTL, EVICT:
    write := hit;
    if owner_is_r then
      new_state := SF_S;
    else
      new_state := old.state;
      if !isundefined(old.owner) then new_owner := old.owner; end;
    end;
  end;

  -- Allocation evicts the other line into the slot
  if write & !hit & sf.state != SF_I then
    if binv.valid then
      return false;
    end;
    binv.valid := true;
    binv.line := sf.tag;
    binv.stage := B_WAIT_HEAD;
    binv.holders := sf.presence;
    undefine binv.snp_data;
  end;

  if write then
    WriteEntry(l, new_state, new_owner, presence);
  end;

  tracker[t].old_state := old.state;
  if (old.state = SF_O | old.state = SF_U) & !owner_is_r then
    tracker[t].old_owner := old.owner;
  end;
  tracker[t].others := others;
  return true;
end;

-- Replaces the entry only while its tag still hits.
procedure Update(t: Tracker; s: SfState; presence: RnSet);
begin
  if sf.state != SF_I & sf.tag = tracker[t].line then
    WriteEntry(tracker[t].line, s, tracker[t].rn, presence);
  end;
end;

procedure UpdateUnique(t: Tracker);
var presence: RnSet;
begin
  for q: Rn do presence[q] := (q = tracker[t].rn); end;
  Update(t, SF_U, presence);
end;

-- Flow steps

procedure ReleaseSlot();
begin
  undefine binv;
  binv.valid := false;
  for t: Tracker do
    if tracker[t].valid & tracker[t].stage = T_PARKED then
      tracker[t].stage := T_LOOKUP;
    end;
  end;
end;

-- Once a flow only waits for its CompAck or memory Comp, the fields that
-- served its decisions are dropped to keep equal states equal.
procedure Tidy(t: Tracker);
begin
  undefine tracker[t].old_state;
  undefine tracker[t].old_owner;
  undefine tracker[t].others;
  undefine tracker[t].q_state;
  undefine tracker[t].req_data;
  undefine tracker[t].snp_data;
  tracker[t].fwded := false;
end;

procedure Retire(t: Tracker);
begin
  for u: Tracker do
    if tracker[u].valid & tracker[u].has_prev & tracker[u].prev = t then
      tracker[u].has_prev := false;
      undefine tracker[u].prev;
      tracker[u].stage := T_LOOKUP;
    end;
  end;
  ClearTracker(t);
end;

procedure TryRetire(t: Tracker);
begin
  if tracker[t].stage = T_FINISH & !tracker[t].ack_due & !mem_write[t].valid then
    Retire(t);
  end;
end;

procedure ResponsesDone(t: Tracker);
var
  r: Rn;
  q: Rn;
  presence: RnSet;
  d: Data;
begin
  r := tracker[t].rn;
  presence := tracker[t].others;
  tracker[t].stage := T_FINISH;
  switch tracker[t].op
  case READ_SHARED:
    q := tracker[t].old_owner;
    presence[r] := true;
    if tracker[t].fwded then
      if tracker[t].q_state = C_SC then
        Update(t, SF_S, presence);
      end;
    else
      presence[q] := false;
      if IsEmpty(tracker[t].snp_data) then
        ReadDirect(t, C_SC);
      else
        d := ReadMerged(t);
        SendData(t, r, C_SC, d);
        WriteMemory(t, d);
      end;
      Update(t, SF_S, presence);
    end;
  case READ_UNIQUE:
    if IsFull(tracker[t].snp_data) then
      SendData(t, r, C_UD, tracker[t].snp_data);
    elsif !IsEmpty(tracker[t].snp_data) then
      SendData(t, r, C_UD, ReadMerged(t));
    else
      ReadDirect(t, C_UC);
    end;
    UpdateUnique(t);
  case CLEAN_UNIQUE:
    if !IsEmpty(tracker[t].snp_data) then
      WriteMemory(t, tracker[t].snp_data);
    else
      Complete(r);
      UpdateUnique(t);
    end;
  case WRITE_BACK_FULL, WRITE_BACK_PTL:
    if IsDirty(tracker[t].q_state) then
      WriteMemory(t, tracker[t].req_data);
    end;
  case STASH_ONCE_SHARED:
    Complete(r);
  else
    error "responses done in a flow without snoops";
  end;
  Tidy(t);
end;

procedure WriteDone(t: Tracker);
begin
  tracker[t].stage := T_FINISH;
  if tracker[t].op = CLEAN_UNIQUE then
    Complete(tracker[t].rn);
    UpdateUnique(t);
  end;
end;

procedure StartFlow(t: Tracker);
var r: Rn;
begin
  r := tracker[t].rn;
  tracker[t].stage := T_FINISH;
  switch tracker[t].op
  case READ_SHARED:
    if tracker[t].old_state = SF_I | SetEmpty(tracker[t].others) then
      ReadDirect(t, C_UC);
    elsif tracker[t].old_state = SF_S then
      ReadDirect(t, C_SC);
    else
      SendSnoop(t, tracker[t].old_owner, SNP_SHARED_FWD);
      tracker[t].ack_due := true;
      tracker[t].stage := T_SNOOP;
    end;
  case READ_UNIQUE:
    if tracker[t].old_state = SF_I | SetEmpty(tracker[t].others) then
      ReadDirect(t, C_UC);
    else
      SnoopOthers(t, SNP_UNIQUE);
      tracker[t].stage := T_SNOOP;
    end;
  case CLEAN_UNIQUE:
    SnoopOthers(t, SNP_CLEAN_INVALID);
    tracker[t].stage := T_SNOOP;
  case WRITE_BACK_FULL, WRITE_BACK_PTL:
    SendRsp(t, r, COMP_DBID_RESP);
    tracker[t].wdat_due := true;
    tracker[t].stage := T_SNOOP;
  case EVICT:
    Complete(r);
  case STASH_ONCE_SHARED:
    -- A stash to an owned or unique line completes without a snoop, because
    -- fetching the line from its owner is not modelled.
    if tracker[t].old_state = SF_O | tracker[t].old_state = SF_U then
      Complete(r);
    else
      SendSnoop(t, tracker[t].target, SNP_STASH_SHARED);
      tracker[t].stage := T_SNOOP;
    end;
  end;
  if tracker[t].stage = T_SNOOP & SetEmpty(tracker[t].snp_due) & !tracker[t].wdat_due then
    ResponsesDone(t);
  elsif tracker[t].stage != T_SNOOP then
    Tidy(t);
  else
    undefine tracker[t].old_state;
    if tracker[t].op != READ_SHARED then
      undefine tracker[t].old_owner;
      undefine tracker[t].others;
    end;
  end;
end;

procedure TakeSnoopResponse(r: Rn; t: Tracker; m: SnpRspMsg);
begin
  assert tracker[t].valid & tracker[t].stage = T_SNOOP & tracker[t].snp_due[r]
         "unexpected snoop response";
  switch m.op
  case SNP_RESP_FWDED:
    tracker[t].fwded := true;
    tracker[t].q_state := m.state;
  case SNP_RESP_DATA, SNP_RESP_DATA_PTL:
    assert IsEmpty(tracker[t].snp_data) "two snoop responses with data";
    tracker[t].snp_data := m.data;
    tracker[t].q_state := C_I;
  case SNP_RESP:
    tracker[t].q_state := m.state;
  end;
  tracker[t].snp_due[r] := false;
  if SetEmpty(tracker[t].snp_due) & !tracker[t].wdat_due then
    ResponsesDone(t);
    TryRetire(t);
  end;
end;

procedure DoLookup(t: Tracker);
begin
  if Lookup(t) then
    StartFlow(t);
    TryRetire(t);
  else
    tracker[t].stage := T_PARKED;
  end;
end;

procedure Allocate(t: Tracker; r: Rn);
var l: Line;
begin
  l := rn[r].line;
  undefine tracker[t];
  tracker[t].valid := true;
  tracker[t].rn := r;
  tracker[t].op := rn[r].op;
  tracker[t].line := l;
  if rn[r].op = STASH_ONCE_SHARED then
    tracker[t].target := rn[r].target;
  end;

  -- Link behind the tail of the line
  tracker[t].has_prev := false;
  tracker[t].stage := T_LOOKUP;
  for u: Tracker do
    if u != t & tracker[u].valid & tracker[u].line = l
       & !exists v: Tracker do tracker[v].valid & tracker[v].has_prev & tracker[v].prev = u end then
      tracker[t].has_prev := true;
      tracker[t].prev := u;
      tracker[t].stage := T_CHAIN;
    end;
  end;

  for q: Rn do tracker[t].snp_due[q] := false; end;
  tracker[t].ack_due := false;
  tracker[t].wdat_due := false;
  tracker[t].fwded := false;
  for h: Half do
    undefine tracker[t].req_data[h];
    undefine tracker[t].snp_data[h];
  end;

  -- A new head looks up as it arrives. Only woken and replayed lookups wait
  -- for a step of their own, which is where a slot can overtake them.
  if tracker[t].stage = T_LOOKUP then
    DoLookup(t);
  end;
end;

-- CompAck is taken as it is sent. The forwarder's response is still in
-- flight, so a flow that retired on CompAck alone would be caught.
procedure TakeCompAck(r: Rn; t: Tracker);
begin
  assert tracker[t].valid & tracker[t].ack_due & tracker[t].rn = r "unexpected CompAck";
  tracker[t].ack_due := false;
  TryRetire(t);
end;

function RetryWaiting(): boolean;
begin
  return exists r: Rn do rn[r].retried end;
end;

-- Least recently granted first, kept only as far as the last grant: the
-- requester granted last goes behind every other waiting requester, and the
-- others may win in any order. The last grant is forgotten once no other
-- retry waits, which only adds orders.
function CreditWinner(r: Rn): boolean;
begin
  return rn[r].retried
       & (isundefined(last_granted) | last_granted != r
          | !exists q: Rn do q != r & rn[q].retried end);
end;

procedure Credit(r: Rn);
begin
  assert rn[r].retried "credit for a request never retried";
  cover "credit decided between two waiting retries"
    exists q: Rn do q != r & rn[q].retried end;
  cover "requester granted last passed over"
    !isundefined(last_granted) & last_granted != r & rn[last_granted].retried;
  if exists q: Rn do q != r & rn[q].retried end then
    last_granted := r;
  else
    undefine last_granted;
  end;
end;

-- Ingress. A request reaches the home as it is issued. Requesters issue in
-- any order, so the arrival order is still free.
procedure Arrive(r: Rn);
var placed: boolean;
begin
  placed := false;
  if !RetryWaiting() then
    for t: Tracker do
      if !placed & !tracker[t].valid then
        Allocate(t, r);
        placed := true;
      end;
    end;
  end;
  if !placed then
    rn[r].retried := true;
  end;
end;

-- Requester side

procedure Forward(r: Rn; l: Line; dest: Rn; t: Tracker; s: CacheState);
begin
  assert !dat[dest].valid "data slot busy";
  CheckCurrent(rn[r].cache[l].data);
  dat[dest].valid := true;
  dat[dest].line := l;
  dat[dest].state := s;
  dat[dest].data := rn[r].cache[l].data;
  dat[dest].tid := t;
end;

-- Answers from the current cache state. A copyback outstanding on the line
-- does not change the answer.
procedure AnswerSnoop(r: Rn; m: SnpMsg; var answer: SnpRspMsg);
var
  s: CacheState;
  l: Line;
begin
  l := m.line;
  s := rn[r].cache[l].state;
  undefine answer;
  answer.line := l;
  answer.op := SNP_RESP;
  answer.state := C_I;
  switch m.op
  case SNP_SHARED_FWD:
    if s = C_UD | s = C_SD | s = C_UC | s = C_SC then
      if IsDirty(s) then
        rn[r].cache[l].state := C_SD;
      else
        rn[r].cache[l].state := C_SC;
      end;
      answer.op := SNP_RESP_FWDED;
      answer.state := rn[r].cache[l].state;
    elsif s = C_UDP then
      answer.op := SNP_RESP_DATA_PTL;
      answer.data := rn[r].cache[l].data;
      Invalidate(r, l);
    else
      Invalidate(r, l);
    end;
  case SNP_UNIQUE, SNP_CLEAN_INVALID:
    if s = C_UD | s = C_SD then
      answer.op := SNP_RESP_DATA;
      answer.data := rn[r].cache[l].data;
    elsif s = C_UDP then
      answer.op := SNP_RESP_DATA_PTL;
      answer.data := rn[r].cache[l].data;
    end;
    Invalidate(r, l);
  -- A stash target always declines. Taking the line with DataPull is not
  -- modelled.
  case SNP_STASH_SHARED:
    answer.state := s;
  end;
end;

procedure Issue(r: Rn; op: ReqOp; l: Line);
begin
  issued := issued + 1;
  rn[r].op := op;
  rn[r].line := l;
  Arrive(r);
end;

function Quiescent(): boolean;
begin
  return forall r: Rn do rn[r].op = NO_REQ end
       & forall t: Tracker do !tracker[t].valid end
       & !binv.valid;
end;

-- Start state

startstate "reset"
begin
  for r: Rn do
    undefine rn[r];
    for l: Line do
      rn[r].cache[l].state := C_I;
    end;
    rn[r].op := NO_REQ;
    rn[r].retried := false;
    undefine rsp[r];
    rsp[r].op := NO_RSP;
    undefine dat[r];
    dat[r].valid := false;
    for t: Tracker do
      undefine snp[r][t];
      snp[r][t].op := NO_SNP;
      undefine fwded_rsp[r][t];
      fwded_rsp[r][t].op := NO_SNP_RSP;
    end;
    undefine binv_snp[r];
    binv_snp[r].op := NO_SNP;
  end;
  for t: Tracker do
    undefine mem_write[t];
    mem_write[t].valid := false;
    ClearTracker(t);
  end;
  undefine binv_mem_write;
  binv_mem_write.valid := false;
  undefine sf;
  sf.state := SF_I;
  undefine binv;
  binv.valid := false;
  undefine last_granted;
  issued := 0;
  finished := false;
  for l: Line do
    for h: Half do
      memory[l][h] := CURRENT;
    end;
  end;
end;

-- Requester issue

ruleset r: Rn; l: Line do

  rule "ReadShared"
    rn[r].op = NO_REQ & issued < REQUEST_BUDGET & rn[r].cache[l].state = C_I
  ==>
  begin
    Issue(r, READ_SHARED, l);
  end;

  rule "ReadUnique"
    rn[r].op = NO_REQ & issued < REQUEST_BUDGET & rn[r].cache[l].state = C_I
  ==>
  begin
    Issue(r, READ_UNIQUE, l);
  end;

  rule "CleanUnique"
    rn[r].op = NO_REQ & issued < REQUEST_BUDGET & (rn[r].cache[l].state = C_SC | rn[r].cache[l].state = C_SD)
  ==>
  begin
    Issue(r, CLEAN_UNIQUE, l);
  end;

  rule "WriteBack"
    rn[r].op = NO_REQ & issued < REQUEST_BUDGET & IsDirty(rn[r].cache[l].state)
  ==>
  begin
    if rn[r].cache[l].state = C_UDP then
      Issue(r, WRITE_BACK_PTL, l);
    else
      Issue(r, WRITE_BACK_FULL, l);
    end;
  end;

  -- The copy is dropped when the Evict is sent.
  rule "Evict"
    rn[r].op = NO_REQ & issued < REQUEST_BUDGET & IsClean(rn[r].cache[l].state)
  ==>
  begin
    Invalidate(r, l);
    Issue(r, EVICT, l);
  end;

  rule "silent drop"
    !Busy(r, l) & IsClean(rn[r].cache[l].state)
  ==>
  begin
    Invalidate(r, l);
  end;

end;

-- A store to a line with data writes all of it. A store to UCE writes one
-- half, which is how UDP arises.
ruleset r: Rn; l: Line do
  rule "store"
    !Busy(r, l) & (rn[r].cache[l].state = C_UC | rn[r].cache[l].state = C_UD)
  ==>
  begin
    for h: Half do
      MakeStale(l, h);
      rn[r].cache[l].data[h] := CURRENT;
    end;
    rn[r].cache[l].state := C_UD;
  end;
end;

ruleset r: Rn; l: Line; h: Half do
  rule "partial store"
    !Busy(r, l) & (rn[r].cache[l].state = C_UCE | rn[r].cache[l].state = C_UDP)
    & isundefined(rn[r].cache[l].data[h])
  ==>
  begin
    MakeStale(l, h);
    rn[r].cache[l].data[h] := CURRENT;
    if IsFull(rn[r].cache[l].data) then
      rn[r].cache[l].state := C_UD;
    else
      rn[r].cache[l].state := C_UDP;
    end;
  end;
end;

ruleset r: Rn; l: Line; target: Rn do
  rule "StashOnceShared"
    r != target & rn[r].op = NO_REQ & issued < REQUEST_BUDGET
  ==>
  begin
    rn[r].target := target;
    Issue(r, STASH_ONCE_SHARED, l);
  end;
end;

-- Requester receive

ruleset r: Rn do

  rule "CompData"
    dat[r].valid
  ==>
  var l: Line;
  begin
    l := dat[r].line;
    assert (rn[r].op = READ_SHARED | rn[r].op = READ_UNIQUE)
           & !rn[r].retried & rn[r].line = l "CompData without a read";
    if rn[r].op = READ_SHARED then
      assert dat[r].state = C_UC | dat[r].state = C_SC "ReadShared grant";
    else
      assert dat[r].state = C_UC | dat[r].state = C_UD "ReadUnique grant";
    end;
    rn[r].cache[l].state := dat[r].state;
    rn[r].cache[l].data := dat[r].data;
    ClearRequest(r);
    TakeCompAck(r, dat[r].tid);
    undefine dat[r];
    dat[r].valid := false;
  end;

  -- CopyBackWrData lands at the home as the CompDBIDResp is taken. The flow
  -- waits for nothing else, so holding it in flight adds no order.
  rule "CompDBIDResp"
    rsp[r].op = COMP_DBID_RESP
  ==>
  var
    l: Line;
    t: Tracker;
  begin
    assert (rn[r].op = WRITE_BACK_FULL | rn[r].op = WRITE_BACK_PTL) & !rn[r].retried
           "CompDBIDResp without a copyback";
    l := rn[r].line;
    t := rsp[r].tid;
    assert tracker[t].valid & tracker[t].rn = r & tracker[t].wdat_due "unexpected write data";
    cover "copyback data dropped after a crossing snoop" rn[r].cache[l].state = C_I;
    tracker[t].wdat_due := false;
    tracker[t].q_state := rn[r].cache[l].state;
    if IsDirty(rn[r].cache[l].state) then
      tracker[t].req_data := rn[r].cache[l].data;
    end;
    Invalidate(r, l);
    ClearRequest(r);
    undefine rsp[r];
    rsp[r].op := NO_RSP;
    if SetEmpty(tracker[t].snp_due) then
      ResponsesDone(t);
      TryRetire(t);
    end;
  end;

  -- Back-invalidation responses are collected as they are sent.
  rule "back-invalidation snoop"
    binv_snp[r].op != NO_SNP
  ==>
  var answer: SnpRspMsg;
  begin
    assert binv.valid & binv.stage = B_SNOOP & binv.holders[r] "unexpected snoop response";
    AnswerSnoop(r, binv_snp[r], answer);
    undefine binv_snp[r];
    binv_snp[r].op := NO_SNP;
    if answer.op = SNP_RESP_DATA | answer.op = SNP_RESP_DATA_PTL then
      assert IsEmpty(binv.snp_data) "two snoop responses with data";
      binv.snp_data := answer.data;
    end;
    binv.holders[r] := false;
    if SetEmpty(binv.holders) then
      if IsEmpty(binv.snp_data) then
        ReleaseSlot();
      else
        binv_mem_write.valid := true;
        binv_mem_write.line := binv.line;
        binv_mem_write.data := binv.snp_data;
        binv.stage := B_WRITE;
      end;
    end;
  end;

end;

-- Only the forwarder's response is held in flight, because the home must
-- not retire a DCT read on its CompAck alone. Other responses are taken as
-- they are sent.
ruleset r: Rn; t: Tracker do

  rule "snoop"
    snp[r][t].op != NO_SNP
  ==>
  var answer: SnpRspMsg;
  begin
    AnswerSnoop(r, snp[r][t], answer);
    if answer.op = SNP_RESP_FWDED then
      Forward(r, snp[r][t].line, snp[r][t].fwd, t, C_SC);
      assert fwded_rsp[r][t].op = NO_SNP_RSP "snoop response slot busy";
      fwded_rsp[r][t] := answer;
    else
      TakeSnoopResponse(r, t, answer);
    end;
    undefine snp[r][t];
    snp[r][t].op := NO_SNP;
  end;

  rule "SnpRespFwded"
    fwded_rsp[r][t].op != NO_SNP_RSP
  ==>
  var answer: SnpRspMsg;
  begin
    answer := fwded_rsp[r][t];
    undefine fwded_rsp[r][t];
    fwded_rsp[r][t].op := NO_SNP_RSP;
    TakeSnoopResponse(r, t, answer);
  end;

  -- The grant and the requester's answer to it, a resend on the credit or
  -- a PCrdReturn, are one step.
  rule "PCrdGrant, resend"
    !tracker[t].valid & CreditWinner(r)
  ==>
  begin
    Credit(r);
    rn[r].retried := false;
    Allocate(t, r);
  end;

  rule "PCrdGrant, PCrdReturn"
    !tracker[t].valid & CreditWinner(r)
  ==>
  begin
    Credit(r);
    ClearRequest(r);
  end;

end;

-- Home tracker

ruleset t: Tracker do

  rule "lookup"
    tracker[t].valid & tracker[t].stage = T_LOOKUP
  ==>
  begin
    DoLookup(t);
  end;

end;

-- Back-invalidation slot

-- The slot waits for a head on its line that has passed its lookup. A head
-- that has not looked up yet parks on the slot instead.
rule "back-invalidation start"
  binv.valid & binv.stage = B_WAIT_HEAD
  & !exists t: Tracker do LookedUp(t) & tracker[t].line = binv.line end
==>
begin
  for r: Rn do
    if binv.holders[r] then
      assert binv_snp[r].op = NO_SNP "snoop slot busy";
      binv_snp[r].op := SNP_UNIQUE;
      binv_snp[r].line := binv.line;
    end;
  end;
  binv.stage := B_SNOOP;
  if SetEmpty(binv.holders) then
    ReleaseSlot();
  end;
end;

-- Subordinate. A write is applied and confirmed by Comp in one step.

ruleset t: Tracker do
  rule "memory write"
    mem_write[t].valid
  ==>
  var l: Line;
  begin
    assert tracker[t].valid & tracker[t].stage = T_WRITE "unexpected memory Comp";
    l := mem_write[t].line;
    for h: Half do
      if !isundefined(mem_write[t].data[h]) then
        memory[l][h] := mem_write[t].data[h];
      end;
    end;
    undefine mem_write[t];
    mem_write[t].valid := false;
    WriteDone(t);
    TryRetire(t);
  end;
end;

rule "memory write, back-invalidation"
  binv_mem_write.valid
==>
var l: Line;
begin
  assert binv.valid & binv.stage = B_WRITE "unexpected memory Comp";
  l := binv_mem_write.line;
  for h: Half do
    if !isundefined(binv_mem_write.data[h]) then
      memory[l][h] := binv_mem_write.data[h];
    end;
  end;
  undefine binv_mem_write;
  binv_mem_write.valid := false;
  ReleaseSlot();
end;

-- A run that has spent its requests and drained toggles this flag, so that
-- rumur's deadlock check (stuttering) flags only states that cannot drain.
rule "run complete"
  issued = REQUEST_BUDGET & Quiescent()
==>
begin
  finished := !finished;
end;

-- Scenarios the run must reach

cover "read served from partial snooped data"
  exists t: Tracker do
    tracker[t].valid & tracker[t].op = READ_SHARED & tracker[t].stage = T_WRITE
  end;

cover "CompAck ahead of SnpRespFwded"
  exists t: Tracker do
    tracker[t].valid & tracker[t].op = READ_SHARED & tracker[t].stage = T_SNOOP
    & !tracker[t].ack_due
  end;

cover "waiting lookup parked on the slot"
  exists t: Tracker do tracker[t].valid & tracker[t].stage = T_PARKED end;

cover "request retried with both trackers busy" RetryWaiting();

cover "unique copy from CleanUnique without data" exists r: Rn do exists l: Line do
  rn[r].cache[l].state = C_UDP
end end;

-- Properties. A cache state counts from the step in which the requester
-- takes the message that grants it.

invariant "single writer"
  forall l: Line do forall r: Rn do forall q: Rn do
    (r != q & IsUnique(rn[r].cache[l].state)) -> rn[q].cache[l].state = C_I
  end end end;

invariant "valid copies hold the last write"
  forall l: Line do forall r: Rn do
    rn[r].cache[l].state != C_I
    -> forall h: Half do
         (isundefined(rn[r].cache[l].data[h])
          -> (rn[r].cache[l].state = C_UDP | rn[r].cache[l].state = C_UCE))
         & (!isundefined(rn[r].cache[l].data[h]) -> rn[r].cache[l].data[h] = CURRENT)
       end
  end end;

-- A copy whose copyback has passed its lookup is owed to the home and needs
-- no presence bit.
invariant "filter inclusion"
  forall l: Line do forall r: Rn do
    (rn[r].cache[l].state != C_I
     & !exists t: Tracker do
          LookedUp(t) & tracker[t].rn = r & tracker[t].line = l
          & (tracker[t].op = WRITE_BACK_FULL | tracker[t].op = WRITE_BACK_PTL)
        end)
    -> Tracked(l, r)
  end end;

invariant "one transaction per line, in order"
  forall t: Tracker do forall u: Tracker do
    (t != u & LookedUp(t) & LookedUp(u)) -> tracker[t].line != tracker[u].line
  end end
  & forall t: Tracker do
      tracker[t].valid -> (tracker[t].has_prev = (tracker[t].stage = T_CHAIN))
    end;

invariant "memory current when no dirty copy is owed"
  forall l: Line do
    (!exists t: Tracker do tracker[t].valid & tracker[t].line = l end
     & !(binv.valid & binv.line = l)
     & !exists r: Rn do IsDirty(rn[r].cache[l].state) end)
    -> forall h: Half do memory[l][h] = CURRENT end
  end;
