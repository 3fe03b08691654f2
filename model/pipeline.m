-- Tag-state pipeline of one direction

const
  TagCount : 2;
  RequestCount : 2;
  IssueLimit : 2;
  SubUnits : 2;
  ReturnDepth : 2;
  LaneCount : 3;
  PortLane : 2;

type
  Tag : scalarset(TagCount);
  Req : scalarset(RequestCount);
  Lane : 0 .. LaneCount - 1;
  Units : 0 .. SubUnits;

  TagState : enum { Idle, Reserved, Pending, Complete, Failed, Quarantined };
  OpKind : enum { NoOp, CplOp, AllocOp, DepartOp, DropOp, ReleaseOp, SweepOp };
  Report : enum { NoReport, Departed, Dropped };
  ReturnKind : enum { GoodData, ErrorStatus };
  RecordState : enum { RecordFree, RecordWaiting, RecordActive };
  PortChoice : enum { PortIdle, PortAlloc, PortReport, PortRelease, PortSweep };
  FlushStage : enum { FlushNone, FlushLookup, FlushCheck, FlushCommit };

  -- Dynamic state of one tag, unused fields undefined
  Value : record
    st : TagState;
    got : Units;
    sent : boolean;
    left : boolean;
    closed : boolean;
    flushed : boolean;
    resolved : boolean;
  end;

  ReturnMsg : record
    tag : Tag;
    owner : Req;
    offset : Units;
    units : Units;
    byteCount : Units;
    kind : ReturnKind;
  end;

  -- One stage slot, with the state the atomic order gives in before
  Op : record
    kind : OpKind;
    tag : Tag;
    cpl : ReturnMsg;
    owner : Req;
    expire : boolean;
    failed : boolean;
    frees : boolean;
    value : Value;
    before : Value;
  end;

  ReqRecord : record
    st : RecordState;
    tag : Tag;
  end;

  Held : record
    active : boolean;
    owner : Req;
    done : Units;
  end;

var
  -- Tables
  state : array [Tag] of Value;
  owner : array [Tag] of Req;
  ready : array [Tag] of boolean;
  report : array [Tag] of Report;
  release : array [Tag] of boolean;

  -- Atomic reference of the state table
  atomic : array [Tag] of Value;

  -- Pipeline stages: lookup, check, commit
  lookup : array [Lane] of Op;
  check : array [Lane] of Op;
  commit : array [Lane] of Op;

  -- Flush of every tag, one stage at a time like an operation
  flushDue : boolean;
  flushAt : FlushStage;
  flushValue : array [Tag] of Value;
  flushBefore : array [Tag] of Value;

  -- Surroundings
  records : array [Req] of ReqRecord;
  expecting : array [Req] of boolean;
  queue : array [Tag] of boolean;
  held : array [Tag] of Held;
  returnFifo : array [0 .. ReturnDepth - 1] of ReturnMsg;
  returnCount : 0 .. ReturnDepth;
  issued : 0 .. IssueLimit;
  peerUp : boolean;
  flushArmed : boolean;

-- Next-state function shared by the pipeline and the atomic reference

function Settled(v : Value) : Value;
var
  n : Value;
begin
  n := v;
  if n.st = Failed then
    if n.resolved & n.left then
      if n.sent & !n.closed & !n.flushed then
        undefine n;
        n.st := Quarantined;
      else
        undefine n;
        n.st := Idle;
      end;
    end;
  end;
  return n;
end;

function FailedValue(sent : boolean; left : boolean; closed : boolean; flushed : boolean) : Value;
var
  n : Value;
begin
  undefine n;
  n.st := Failed;
  n.sent := sent;
  n.left := left;
  n.closed := closed;
  n.flushed := flushed;
  n.resolved := false;
  return n;
end;

function IdleValue() : Value;
var
  n : Value;
begin
  undefine n;
  n.st := Idle;
  return n;
end;

function Apply(op : Op; v : Value) : Value;
var
  n : Value;
begin
  n := v;
  switch op.kind
  case CplOp:
    if v.st = Pending then
      if op.cpl.kind = ErrorStatus then
        n := FailedValue(true, true, true, false);
      elsif op.cpl.byteCount = SubUnits - v.got & op.cpl.offset = v.got then
        n.got := v.got + op.cpl.units;
        if n.got = SubUnits then
          undefine n;
          n.st := Complete;
        end;
      end;
    end;
  case AllocOp:
    if op.failed then
      n := FailedValue(false, false, false, true);
    else
      undefine n;
      n.st := Reserved;
    end;
  case DepartOp:
    if v.st = Reserved then
      undefine n;
      n.st := Pending;
      n.got := 0;
    elsif v.st = Failed then
      n.sent := true;
      n.left := true;
    end;
  case DropOp:
    if v.st = Failed then
      n.left := true;
    end;
  case ReleaseOp:
    if v.st = Complete then
      n := IdleValue();
    elsif v.st = Failed then
      n.resolved := true;
    end;
  case SweepOp:
    if v.st = Reserved then
      n := FailedValue(false, false, false, false);
    elsif v.st = Pending then
      n := FailedValue(true, true, false, false);
    elsif v.st = Quarantined & op.expire then
      n := IdleValue();
    end;
  else
  end;
  return Settled(n);
end;

function FlushStep(v : Value) : Value;
var
  n : Value;
begin
  n := v;
  if v.st = Reserved then
    n := FailedValue(false, false, false, true);
  elsif v.st = Pending then
    n := FailedValue(true, true, false, true);
  elsif v.st = Failed then
    n.flushed := true;
  elsif v.st = Quarantined then
    n := IdleValue();
  end;
  return Settled(n);
end;

-- Checks made when an op reaches the check stage with its bypassed value

procedure CheckOp(op : Op; v : Value);
begin
  assert v = op.before "check stage used a stale tag state";
  switch op.kind
  case CplOp:
    if v.st = Pending & op.cpl.kind = GoodData &
       op.cpl.byteCount = SubUnits - v.got & op.cpl.offset = v.got then
      assert op.cpl.owner = owner[op.tag] "late completion delivered as data";
    end;
    if v.st = Pending & op.cpl.kind = ErrorStatus then
      assert op.cpl.owner = owner[op.tag] "late error completion accepted";
    end;
  case AllocOp:
    assert v.st = Idle "allocating a busy tag";
  case DepartOp:
    assert v.st = Reserved | (v.st = Failed & !v.left) "departure report for a tag that was not queued";
  case DropOp:
    assert v.st = Failed & !v.sent & !v.left "drop report for a tag that was not cancelled";
  case ReleaseOp:
    assert v.st = Complete | (v.st = Failed & !v.resolved) "release of a tag that is not held";
  else
  end;
end;

function InFlight(t : Tag) : boolean;
begin
  if held[t].active then
    return true;
  end;
  for i : 0 .. ReturnDepth - 1 do
    if i < returnCount then
      if returnFifo[i].tag = t then
        return true;
      end;
    end;
  end;
  return false;
end;

function Busy(t : Tag) : boolean;
begin
  if flushAt != FlushNone then
    return true;
  end;
  for l : Lane do
    if lookup[l].kind != NoOp & lookup[l].tag = t then
      return true;
    end;
    if check[l].kind != NoOp & check[l].tag = t then
      return true;
    end;
    if commit[l].kind != NoOp & commit[l].tag = t then
      return true;
    end;
  end;
  return false;
end;

procedure ClearOp(var op : Op);
begin
  undefine op;
  op.kind := NoOp;
end;

procedure PopReturn(var m : ReturnMsg);
begin
  m := returnFifo[0];
  for i : 0 .. ReturnDepth - 1 do
    if i + 1 < returnCount then
      returnFifo[i] := returnFifo[i + 1];
    end;
  end;
  returnCount := returnCount - 1;
  undefine returnFifo[returnCount];
end;

-- Enter one op into lookup and step the atomic reference
procedure Enter(l : Lane; var op : Op);
begin
  op.before := atomic[op.tag];
  atomic[op.tag] := Apply(op, atomic[op.tag]);
  lookup[l] := op;
end;

-- Enter the flush after the ops of its cycle, in the atomic order too
procedure EnterFlush();
begin
  assert flushAt = FlushNone "second flush in the pipeline";
  for t : Tag do
    flushBefore[t] := atomic[t];
    atomic[t] := FlushStep(atomic[t]);
  end;
  flushAt := FlushLookup;
  flushDue := false;
end;

function FailedAlloc(op : Op) : boolean;
begin
  return op.kind = AllocOp & op.failed;
end;

-- Clock

ruleset take : 0 .. 2; choice : PortChoice; pick : Tag do
  rule "clock"
    take <= returnCount &
    (take > 0 | choice != PortIdle | flushDue | flushAt != FlushNone |
     exists l : Lane do lookup[l].kind != NoOp | check[l].kind != NoOp | commit[l].kind != NoOp end) &
    (choice = PortIdle |
     (choice = PortAlloc & ready[pick] &
      exists r : Req do records[r].st = RecordWaiting end) |
     (choice = PortReport & report[pick] != NoReport) |
     (choice = PortRelease & release[pick]) |
     (choice = PortSweep &
      (state[pick].st = Reserved | state[pick].st = Pending |
       (state[pick].st = Quarantined & !InFlight(pick)))))
  ==>
  var
    v : Value;
    op : Op;
    m : ReturnMsg;
    chosen : Req;
    found : boolean;
    flushWritten : boolean;
  begin
    -- Commit stage writes the table, later lanes last
    for l : Lane do
      if commit[l].kind != NoOp then
        alias t : commit[l].tag do
          state[t] := commit[l].value;
          if commit[l].kind = AllocOp then
            owner[t] := commit[l].owner;
            queue[t] := true;
          end;
          if commit[l].frees then
            assert !ready[t] "tag freed twice";
            ready[t] := true;
            undefine owner[t];
          end;
        end;
      end;
    end;
    flushWritten := flushAt = FlushCommit;
    if flushWritten then
      for t : Tag do
        if state[t].st != Idle & flushValue[t].st = Idle then
          assert !ready[t] "tag freed twice";
          ready[t] := true;
          undefine owner[t];
        end;
        state[t] := flushValue[t];
      end;
      undefine flushValue;
      undefine flushBefore;
      flushAt := FlushNone;
    end;

    -- Check stage takes the commit bypass, then the results of earlier lanes.
    -- A flush written in this cycle was last, so the table holds its result.
    for l : Lane do
      if check[l].kind != NoOp then
        alias t : check[l].tag do
          v := check[l].value;
          for k : Lane do
            if commit[k].kind != NoOp & commit[k].tag = t then
              v := commit[k].value;
            end;
          end;
          if flushWritten then
            v := state[t];
          end;
          for k : Lane do
            if k < l & check[k].kind != NoOp & check[k].tag = t then
              v := check[k].value;
            end;
          end;
          CheckOp(check[l], v);
          check[l].value := Apply(check[l], v);
          check[l].frees := v.st != Idle & check[l].value.st = Idle;
        end;
      end;
    end;

    -- The flush takes the same bypass and comes after every lane
    if flushAt = FlushCheck then
      for t : Tag do
        v := flushValue[t];
        for k : Lane do
          if commit[k].kind != NoOp & commit[k].tag = t then
            v := commit[k].value;
          end;
        end;
        for k : Lane do
          if check[k].kind != NoOp & check[k].tag = t then
            v := check[k].value;
          end;
        end;
        assert v = flushBefore[t] "flush used a stale tag state";
        flushValue[t] := FlushStep(v);
      end;
      flushAt := FlushCommit;
    end;
    commit := check;

    -- Lookup stage reads the table after this cycle's commit
    for l : Lane do
      if lookup[l].kind != NoOp then
        lookup[l].value := state[lookup[l].tag];
      end;
    end;
    check := lookup;
    for l : Lane do
      ClearOp(lookup[l]);
    end;
    if flushAt = FlushLookup then
      for t : Tag do
        flushValue[t] := state[t];
      end;
      flushAt := FlushCheck;
    end;

    -- Completion port takes up to two completions
    for l : Lane do
      if l < take then
        PopReturn(m);
        undefine op;
        op.kind := CplOp;
        op.tag := m.tag;
        op.cpl := m;
        Enter(l, op);
      end;
    end;

    -- Second port takes one operation
    undefine op;
    op.tag := pick;
    switch choice
    case PortAlloc:
      found := false;
      for r : Req do
        if records[r].st = RecordWaiting & !found then
          chosen := r;
          found := true;
        end;
      end;
      op.kind := AllocOp;
      op.owner := chosen;
      op.failed := !peerUp;
      ready[pick] := false;
      records[chosen].st := RecordActive;
      records[chosen].tag := pick;
    case PortReport:
      if report[pick] = Departed then
        op.kind := DepartOp;
      else
        op.kind := DropOp;
      end;
      report[pick] := NoReport;
    case PortRelease:
      op.kind := ReleaseOp;
      release[pick] := false;
    case PortSweep:
      op.kind := SweepOp;
      op.expire := !InFlight(pick);
    else
      op.kind := NoOp;
    end;
    if op.kind != NoOp then
      Enter(PortLane, op);
    end;

    -- Flush every tag in the cycle after the peer link-down
    if flushDue then
      EnterFlush();
    end;
  end;
end;

-- Originator and split

ruleset r : Req do
  rule "originator issues read"
    records[r].st = RecordFree & !expecting[r] & issued < IssueLimit & peerUp
  ==>
  begin
    issued := issued + 1;
    records[r].st := RecordWaiting;
    expecting[r] := true;
  end;

  rule "split answers read without tags"
    records[r].st = RecordWaiting & !peerUp
  ==>
  begin
    assert expecting[r] "completion for a request that is not outstanding";
    expecting[r] := false;
    undefine records[r];
    records[r].st := RecordFree;
  end;
end;

-- Egress queue head, peer and return path

ruleset t : Tag do
  rule "egress sends or drops queued sub-request"
    queue[t] & report[t] = NoReport & (peerUp | state[t].st = Failed)
  ==>
  begin
    queue[t] := false;
    if state[t].st = Failed then
      report[t] := Dropped;
    else
      assert state[t].st = Reserved "queued sub-request with a tag that is not reserved";
      assert !InFlight(t) "two requests with one tag on the link";
      held[t].active := true;
      held[t].owner := owner[t];
      held[t].done := 0;
      report[t] := Departed;
    end;
  end;

  ruleset whole : boolean do
    rule "peer returns data"
      held[t].active & report[t] = NoReport & returnCount < ReturnDepth
    ==>
    var
      units : Units;
    begin
      if whole then
        units := SubUnits - held[t].done;
      else
        units := 1;
      end;
      returnFifo[returnCount].tag := t;
      returnFifo[returnCount].owner := held[t].owner;
      returnFifo[returnCount].offset := held[t].done;
      returnFifo[returnCount].units := units;
      returnFifo[returnCount].byteCount := SubUnits - held[t].done;
      returnFifo[returnCount].kind := GoodData;
      returnCount := returnCount + 1;
      held[t].done := held[t].done + units;
      if held[t].done = SubUnits then
        undefine held[t];
        held[t].active := false;
      end;
    end;
  end;

  rule "peer returns error status"
    held[t].active & report[t] = NoReport & returnCount < ReturnDepth
  ==>
  begin
    returnFifo[returnCount].tag := t;
    returnFifo[returnCount].owner := held[t].owner;
    returnFifo[returnCount].offset := held[t].done;
    returnFifo[returnCount].units := 0;
    returnFifo[returnCount].byteCount := SubUnits - held[t].done;
    returnFifo[returnCount].kind := ErrorStatus;
    returnCount := returnCount + 1;
    undefine held[t];
    held[t].active := false;
  end;
end;

-- Emitter reads the committed table and the originator checks the answer

ruleset r : Req do
  rule "emitter sends chain head"
    records[r].st = RecordActive &
    (state[records[r].tag].st = Complete |
     (state[records[r].tag].st = Failed & !state[records[r].tag].resolved))
  ==>
  var
    t : Tag;
  begin
    t := records[r].tag;
    assert owner[t] = r "emitter reads an entry of another request";
    assert expecting[r] "completion for a request that is not outstanding";
    assert !release[t] "tag released twice";
    expecting[r] := false;
    release[t] := true;
    undefine records[r];
    records[r].st := RecordFree;
  end;
end;

-- Peer link loss flushes every tag in the next cycle

rule "peer link goes down"
  peerUp & flushArmed
==>
begin
  peerUp := false;
  flushArmed := false;
  flushDue := true;
  for t : Tag do
    undefine held[t];
    held[t].active := false;
  end;
  returnCount := 0;
  undefine returnFifo;
end;

-- Re-arm waits until the flush has committed, no failed allocation is in
-- flight, no flushed tag is left and the egress queue is empty
rule "peer becomes usable again"
  !peerUp & !flushDue & flushAt = FlushNone &
  (forall l : Lane do !FailedAlloc(lookup[l]) & !FailedAlloc(check[l]) & !FailedAlloc(commit[l]) end) &
  (forall t : Tag do !queue[t] & !(state[t].st = Failed & state[t].flushed) end)
==>
begin
  peerUp := true;
end;

-- Start

ruleset down : boolean do
  startstate
  begin
    for t : Tag do
      state[t] := IdleValue();
      atomic[t] := IdleValue();
      undefine owner[t];
      ready[t] := true;
      report[t] := NoReport;
      release[t] := false;
      queue[t] := false;
      undefine held[t];
      held[t].active := false;
    end;
    for l : Lane do
      ClearOp(lookup[l]);
      ClearOp(check[l]);
      ClearOp(commit[l]);
    end;
    flushDue := false;
    flushAt := FlushNone;
    undefine flushValue;
    undefine flushBefore;
    for r : Req do
      undefine records[r];
      records[r].st := RecordFree;
      expecting[r] := false;
    end;
    returnCount := 0;
    issued := 0;
    peerUp := true;
    flushArmed := down;
  end;
end;

-- Properties

function Quiescent() : boolean;
begin
  return issued = IssueLimit &
         (forall t : Tag do state[t].st = Idle & ready[t] & !queue[t] & !held[t].active end) &
         (forall r : Req do records[r].st = RecordFree & !expecting[r] end) &
         (forall l : Lane do lookup[l].kind = NoOp & check[l].kind = NoOp & commit[l].kind = NoOp end) &
         returnCount = 0 & !flushDue & flushAt = FlushNone &
         (forall t : Tag do !release[t] & report[t] = NoReport end);
end;

rule "quiescent"
  Quiescent()
==>
begin
end;

invariant "committed table matches the atomic order when no op is in flight"
  forall t : Tag do
    !Busy(t) -> state[t] = atomic[t]
  end;

invariant "an idle tag has nothing on the link"
  forall t : Tag do
    (atomic[t].st = Idle -> !InFlight(t)) &
    (atomic[t].st = Reserved -> (!InFlight(t) | report[t] = Departed))
  end;
