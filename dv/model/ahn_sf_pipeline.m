-- Angler-HN snoop filter pipeline, one rule per clock

-- One set of bank 0 is modelled with its lines. Bank 1 is seen only through
-- the reads, writes and victims of its operations, which share S1, the write
-- queue and the slots.

const
  WAYS: 2;
  SLOTS: 2;
  QUEUE_DEPTH: 2;
  LINES: 3;
  DRAIN_VISIBLE: 2;
  OP_BUDGET: 5;

type
  Way: 0..WAYS - 1;
  LineId: 0..LINES - 1;
  SlotId: 0..SLOTS - 1;
  QueueCount: 0..QUEUE_DEPTH;
  ParkCount: 0..LINES;
  PickId: 0..LINES + 1;
  Bank: 0..1;
  Count: 1..2;

  -- An entry with an undefined tag is invalid.
  Entry: record
    tag: LineId;
    count: Count;
  end;
  SetView: array [Way] of Entry;

  OpKind: enum {LOOKUP, UPDATE, OTHER_BANK};
  Outcome: enum {HIT, ALLOCATE, MISS, PARK_MATCH};
  Content: enum {WRITE_ONE, WRITE_TWO, WRITE_INVALID, NO_WRITE};
  Phase: enum {IDLE, WANT, PIPE, PARKED, ACTIVE};

  Request: record
    phase: Phase;
    kind: OpKind;
    park_slot: SlotId;
    held: boolean;
  end;

  Write: record
    valid: boolean;
    bank: Bank;
    way: Way;
    entry: Entry;
  end;

  EarlyStage: record
    valid: boolean;
    line: LineId;
    kind: OpKind;
    data: SetView;
  end;

  LateStage: record
    valid: boolean;
    line: LineId;
    kind: OpKind;
    outcome: Outcome;
    way: Way;
    victim: Entry;
    slot: SlotId;
  end;

  -- A valid slot with an undefined line holds a bank 1 victim.
  Slot: record
    valid: boolean;
    line: LineId;
  end;

var
  macro: SetView;
  shadow: SetView;
  queue: array [0..QUEUE_DEPTH - 1] of Write;
  queue_count: QueueCount;
  drained: array [1..DRAIN_VISIBLE] of Write;
  s2: EarlyStage;
  s3: EarlyStage;
  s4: LateStage;
  slot: array [SlotId] of Slot;
  request: array [LineId] of Request;
  park_list: array [0..LINES - 1] of LineId;
  park_count: ParkCount;
  issued: 0..OP_BUDGET;
  finished: boolean;

-- Helpers

function SameEntry(a: Entry; b: Entry): boolean;
begin
  if isundefined(a.tag) | isundefined(b.tag) then
    return isundefined(a.tag) & isundefined(b.tag);
  end;
  return a.tag = b.tag & a.count = b.count;
end;

function InSlot(l: LineId): boolean;
begin
  return exists s: SlotId do
           slot[s].valid & !isundefined(slot[s].line) & slot[s].line = l
         end;
end;

function FreeSlot(): boolean;
begin
  return exists s: SlotId do !slot[s].valid end;
end;

-- Bank read by S1 for a pick, none for an idle cycle
function ReadsBank(pick: PickId; b: Bank): boolean;
begin
  if pick = LINES then
    return false;
  elsif pick = LINES + 1 then
    return b = 1;
  else
    return b = 0;
  end;
end;

function Holds(v: SetView; l: LineId): boolean;
begin
  return exists w: Way do !isundefined(v[w].tag) & v[w].tag = l end;
end;

function Replayable(l: LineId): boolean;
begin
  return exists i: 0..LINES - 1 do i < park_count & park_list[i] = l end;
end;

-- Parked lookups replay oldest first.
function OlderReplayWaiting(l: LineId): boolean;
var
  seen: boolean;
  done: boolean;
begin
  seen := false;
  done := false;
  for i: 0..LINES - 1 do
    if i < park_count & !done then
      if park_list[i] = l then
        done := true;
      elsif request[park_list[i]].phase = WANT then
        seen := true;
      end;
    end;
  end;
  return seen;
end;

-- The entry the way will hold once the queue has drained matches the
-- architectural copy.
function PendingMatches(w: Way): boolean;
var e: Entry;
begin
  e := macro[w];
  for i: 0..QUEUE_DEPTH - 1 do
    if i < queue_count & queue[i].bank = 0 & queue[i].way = w then
      e := queue[i].entry;
    end;
  end;
  return SameEntry(e, shadow[w]);
end;

procedure RemoveParked(l: LineId);
var j: ParkCount;
begin
  j := 0;
  for i: 0..LINES - 1 do
    if i < park_count then
      if park_list[i] != l then
        park_list[j] := park_list[i];
        j := j + 1;
      end;
    end;
  end;
  for i: 0..LINES - 1 do
    if i >= j then
      undefine park_list[i];
    end;
  end;
  park_count := j;
end;

procedure Park(l: LineId);
begin
  assert park_count < LINES "park list overflow";
  park_list[park_count] := l;
  park_count := park_count + 1;
  request[l].phase := PARKED;
end;

procedure Overlay(var v: SetView; w: Write);
begin
  if w.valid & w.bank = 0 then
    v[w.way] := w.entry;
  end;
end;

-- Start state

startstate "reset"
begin
  undefine macro;
  undefine shadow;
  undefine queue;
  for i: 0..QUEUE_DEPTH - 1 do
    queue[i].valid := false;
  end;
  queue_count := 0;
  undefine drained;
  for d: 1..DRAIN_VISIBLE do
    drained[d].valid := false;
  end;
  undefine s2;
  s2.valid := false;
  undefine s3;
  s3.valid := false;
  undefine s4;
  s4.valid := false;
  undefine slot;
  for s: SlotId do
    slot[s].valid := false;
  end;
  undefine request;
  for l: LineId do
    request[l].phase := IDLE;
    request[l].held := false;
  end;
  undefine park_list;
  park_count := 0;
  issued := 0;
  finished := false;
end;

-- Operation source. Each line has at most one request, as the hazard chain
-- lets one transaction per line reach the filter.

ruleset l: LineId do

  rule "lookup"
    request[l].phase = IDLE & issued < OP_BUDGET
  ==>
  begin
    issued := issued + 1;
    request[l].phase := WANT;
    request[l].kind := LOOKUP;
  end;

  rule "update"
    request[l].phase = ACTIVE & issued < OP_BUDGET
  ==>
  begin
    issued := issued + 1;
    request[l].phase := WANT;
    request[l].kind := UPDATE;
  end;

  rule "retire"
    request[l].phase = ACTIVE
  ==>
  begin
    request[l].phase := IDLE;
    undefine request[l].kind;
  end;

end;

-- A slot retires once its snoops and memory write are done. It waits for a
-- head on its line that has passed lookup, so no update of that line can
-- still be on its way.
ruleset s: SlotId do
  rule "slot retire"
    slot[s].valid
    & (isundefined(slot[s].line)
       | request[slot[s].line].phase = IDLE
       | (request[slot[s].line].phase != ACTIVE & request[slot[s].line].kind = LOOKUP))
  ==>
  begin
    if !isundefined(slot[s].line) then
      request[slot[s].line].held := false;
    end;
    undefine slot[s];
    slot[s].valid := false;
    for l: LineId do
      if request[l].phase = PARKED
         & (isundefined(request[l].park_slot) | request[l].park_slot = s) then
        request[l].phase := WANT;
        undefine request[l].park_slot;
      end;
    end;
  end;
end;

-- Clock

ruleset pick: PickId; content: Content do
  rule "cycle"
    -- S1 pick, held off the bank while the queue is full
    (pick = LINES
     | (pick = LINES + 1 & issued < OP_BUDGET)
     | (pick < LINES & request[pick].phase = WANT
        & (!Replayable(pick) | !OlderReplayWaiting(pick))))
    & !(queue_count = QUEUE_DEPTH & ReadsBank(pick, queue[0].bank))
    -- S4 write content
    & (s4.valid & s4.kind = LOOKUP & (s4.outcome = HIT | s4.outcome = ALLOCATE)
       -> (content = WRITE_ONE | content = WRITE_TWO))
    & (s4.valid & s4.kind = UPDATE & s4.outcome = HIT
       -> (content = WRITE_ONE | content = WRITE_INVALID))
    & (s4.valid & s4.kind = OTHER_BANK
       -> (content = WRITE_ONE | (content = WRITE_TWO & FreeSlot())))
    & (!(s4.valid & (s4.kind = OTHER_BANK | s4.outcome = HIT | s4.outcome = ALLOCATE))
       -> content = NO_WRITE)
  ==>
  var
    write: Write;
    view: SetView;
    next_s4: LateStage;
    free: boolean;
    drain: Write;
  begin
    -- S4 compute and push
    undefine write;
    write.valid := false;
    if s4.valid & s4.kind = OTHER_BANK then
      write.valid := true;
      write.bank := 1;
      free := content != WRITE_TWO;
      for s: SlotId do
        if !free & !slot[s].valid then
          slot[s].valid := true;
          free := true;
        end;
      end;
    elsif s4.valid then
      switch s4.outcome
      case PARK_MATCH:
        -- The slot may have retired since the S3 compare. Its valid level,
        -- not the retire pulse, decides whether the lookup waits.
        Park(s4.line);
        if slot[s4.slot].valid & !isundefined(slot[s4.slot].line)
           & slot[s4.slot].line = s4.line then
          request[s4.line].park_slot := s4.slot;
        else
          request[s4.line].phase := WANT;
        end;
      case MISS:
        request[s4.line].phase := ACTIVE;
      case HIT, ALLOCATE:
        -- The victim moves to a free slot, or the lookup parks
        free := true;
        if s4.outcome = ALLOCATE & !isundefined(s4.victim.tag) then
          free := false;
          for s: SlotId do
            if !free & !slot[s].valid then
              slot[s].valid := true;
              slot[s].line := s4.victim.tag;
              free := true;
            end;
          end;
        end;
        if free then
          write.valid := true;
          write.bank := 0;
          write.way := s4.way;
          switch content
          case WRITE_ONE:
            write.entry.tag := s4.line;
            write.entry.count := 1;
            request[s4.line].held := true;
          case WRITE_TWO:
            write.entry.tag := s4.line;
            write.entry.count := 2;
            request[s4.line].held := true;
          case WRITE_INVALID:
            undefine write.entry;
            request[s4.line].held := false;
          end;
          assert !InSlot(s4.line) "write for a line held by a slot";
          shadow[s4.way] := write.entry;
          request[s4.line].phase := ACTIVE;
        else
          undefine request[s4.line].park_slot;
          Park(s4.line);
        end;
      end;
    end;

    -- S3 compare with bypass
    undefine next_s4;
    next_s4.valid := false;
    if s3.valid & s3.kind = OTHER_BANK then
      next_s4.valid := true;
      next_s4.kind := OTHER_BANK;
    elsif s3.valid then
      view := s3.data;
      for d: 1..DRAIN_VISIBLE do
        Overlay(view, drained[DRAIN_VISIBLE + 1 - d]);
      end;
      for i: 0..QUEUE_DEPTH - 1 do
        if i < queue_count then
          Overlay(view, queue[i]);
        end;
      end;
      Overlay(view, write);
      for w: Way do
        assert SameEntry(view[w], shadow[w]) "lookup sees a stale entry";
        cover "a lookup needs a drained write"
          !SameEntry(view[w], s3.data[w])
          & forall i: 0..QUEUE_DEPTH - 1 do
              !(i < queue_count & queue[i].bank = 0 & queue[i].way = w)
            end
          & !(write.valid & write.bank = 0 & write.way = w);
      end;

      next_s4.valid := true;
      next_s4.line := s3.line;
      next_s4.kind := s3.kind;
      next_s4.outcome := MISS;
      for w: Way do
        if !isundefined(view[w].tag) & view[w].tag = s3.line then
          next_s4.outcome := HIT;
          next_s4.way := w;
        end;
      end;

      -- Back-invalidation compare, the victim leaving S4 included
      if s3.kind = LOOKUP then
        for s: SlotId do
          if slot[s].valid & !isundefined(slot[s].line) & slot[s].line = s3.line then
            assert next_s4.outcome = MISS "slot line still in the filter";
            next_s4.outcome := PARK_MATCH;
            next_s4.slot := s;
          end;
        end;
      end;

      -- Victim choice: an invalid way, else the fewest sharers, ties to
      -- the lower way
      if next_s4.outcome = MISS & s3.kind = LOOKUP then
        next_s4.outcome := ALLOCATE;
        for w: Way do
          if isundefined(next_s4.way) then
            next_s4.way := w;
          elsif !isundefined(view[next_s4.way].tag)
                & (isundefined(view[w].tag) | view[w].count < view[next_s4.way].count) then
            next_s4.way := w;
          end;
        end;
        next_s4.victim := view[next_s4.way];
      end;
    end;

    -- S2 to S3
    s3 := s2;

    -- S1 pick and read
    undefine s2;
    s2.valid := false;
    if pick = LINES + 1 then
      s2.valid := true;
      s2.kind := OTHER_BANK;
      issued := issued + 1;
    elsif pick != LINES then
      s2.valid := true;
      s2.line := pick;
      s2.kind := request[pick].kind;
      s2.data := macro;
      request[pick].phase := PIPE;
      RemoveParked(pick);
    end;

    -- Drain the oldest write when S1 leaves its bank free
    undefine drain;
    drain.valid := false;
    if queue_count > 0 & !ReadsBank(pick, queue[0].bank) then
      drain := queue[0];
      if drain.bank = 0 then
        macro[drain.way] := drain.entry;
      end;
      for i: 0..QUEUE_DEPTH - 2 do
        queue[i] := queue[i + 1];
      end;
      undefine queue[QUEUE_DEPTH - 1];
      queue[QUEUE_DEPTH - 1].valid := false;
      queue_count := queue_count - 1;
    end;
    for d: 2..DRAIN_VISIBLE do
      drained[DRAIN_VISIBLE + 2 - d] := drained[DRAIN_VISIBLE + 1 - d];
    end;
    drained[1] := drain;

    -- Push the S4 write
    if write.valid then
      assert queue_count < QUEUE_DEPTH "write queue overflow";
      queue[queue_count] := write;
      queue_count := queue_count + 1;
    end;

    s4 := next_s4;
  end;
end;

-- A run that has spent its operations and drained toggles this flag, so
-- that rumur's deadlock check (stuttering) flags only states that cannot
-- drain.
rule "run complete"
  issued = OP_BUDGET
  & forall l: LineId do request[l].phase = IDLE end
  & !s2.valid & !s3.valid & !s4.valid & queue_count = 0
  & forall s: SlotId do !slot[s].valid end
==>
begin
  finished := !finished;
end;

-- Properties

invariant "no line allocated twice in a set"
  !(!isundefined(shadow[0].tag) & !isundefined(shadow[1].tag) & shadow[0].tag = shadow[1].tag);

invariant "macro and write queue give the architectural set"
  forall w: Way do PendingMatches(w) end;

invariant "every held line is in the filter or a slot"
  forall l: LineId do
    request[l].held -> (Holds(shadow, l) | InSlot(l))
  end;

invariant "no slot line in the filter"
  forall s: SlotId do
    (slot[s].valid & !isundefined(slot[s].line)) -> !Holds(shadow, slot[s].line)
  end;

cover "write queue full" queue_count = QUEUE_DEPTH;

cover "lookup parked on a slot" exists l: LineId do request[l].phase = PARKED & !isundefined(request[l].park_slot) end;

cover "lookup parked for want of a slot" exists l: LineId do request[l].phase = PARKED & isundefined(request[l].park_slot) end;

liveness "every parked lookup can be replayed"
  forall l: LineId do request[l].phase != PARKED end;

liveness "the pipeline can drain"
  forall l: LineId do request[l].phase = IDLE end
  & !s2.valid & !s3.valid & !s4.valid & queue_count = 0;
