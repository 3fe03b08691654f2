-- Completion protocol of one direction

const
  RequestCount : 2;
  TagCount : 3;
  SubCount : 2;
  StepUnits : 2;
  MaxUnits : 4;
  ReturnDepth : 1;
  OutputDepth : 1;
  IssueLimit : 2;

type
  Req : scalarset(RequestCount);
  Tag : scalarset(TagCount);
  SubIndex : 0 .. SubCount - 1;
  SubLength : 1 .. StepUnits;
  StepCount : 0 .. StepUnits;
  UnitCount : 0 .. MaxUnits;

  TagState : enum { Idle, Reserved, Pending, Complete, Failed, Orphaned, Quarantined };
  Report : enum { NoReport, Departed, Dropped };
  Mode : enum { AbortMode, OnesMode };
  Event : enum { NoEvent, PeerMasterEvent, PeerDownEvent, OriginDownEvent };
  PeerState : enum { PeerUsable, PeerNoMaster, PeerDown };
  ReturnKind : enum { GoodData, PoisonData, ErrorStatus };
  PieceKind : enum { PieceData, PiecePoison, PieceOnes, PieceAbort };
  RecordState : enum { RecordFree, RecordQueued, RecordActive };

  -- Tracker entry, undefined beyond st while idle
  Entry : record
    st : TagState;
    owner : Req;
    sub : SubIndex;
    length : SubLength;
    got : StepCount;
    poison : boolean;
    sent : boolean;
    left : boolean;
    closed : boolean;
    flushed : boolean;
    resolved : boolean;
    output : boolean;
  end;

  -- Split and emitter view of one original request
  ReqRecord : record
    st : RecordState;
    subs : SubIndex;
    lastLength : SubLength;
    tags : array [SubIndex] of Tag;
    count : 0 .. SubCount;
    noTags : boolean;
    current : SubIndex;
    oldLink : boolean;
  end;

  -- Read whose later tags the split is still allocating
  Cut : record
    active : boolean;
    owner : Req;
    next : SubIndex;
    last : SubIndex;
    aborted : boolean;
  end;

  -- Originator expectation
  Expect : record
    active : boolean;
    total : UnitCount;
    remaining : UnitCount;
  end;

  -- Peer completer, one outstanding request per tag
  Held : record
    active : boolean;
    owner : Req;
    sub : SubIndex;
    length : SubLength;
    done : StepCount;
    oldLink : boolean;
  end;

  ReturnMsg : record
    tag : Tag;
    owner : Req;
    sub : SubIndex;
    offset : StepCount;
    units : StepCount;
    byteCount : StepCount;
    kind : ReturnKind;
  end;

  Piece : record
    owner : Req;
    address : UnitCount;
    units : UnitCount;
    byteCount : UnitCount;
    kind : PieceKind;
    frees : boolean;
    tag : Tag;
  end;

var
  mode : Mode;
  peer : PeerState;
  originUp : boolean;
  event : Event;
  armed : boolean;
  issued : 0 .. IssueLimit;

  tags : array [Tag] of Entry;
  report : array [Tag] of Report;
  records : array [Req] of ReqRecord;
  expect : array [Req] of Expect;
  held : array [Tag] of Held;
  cut : Cut;
  chainFlush : boolean;

  npFifo : array [0 .. RequestCount - 1] of Req;
  npCount : 0 .. RequestCount;
  orderQueue : array [0 .. TagCount - 1] of Tag;
  orderCount : 0 .. TagCount;
  returnFifo : array [0 .. ReturnDepth - 1] of ReturnMsg;
  returnCount : 0 .. ReturnDepth;
  output : array [0 .. OutputDepth - 1] of Piece;
  outputCount : 0 .. OutputDepth;

-- Helpers

function SubLen(r : Req; s : SubIndex) : SubLength;
begin
  if s = records[r].subs then
    return records[r].lastLength;
  end;
  return StepUnits;
end;

function RequestUnits(r : Req) : UnitCount;
begin
  if records[r].subs = 0 then
    return records[r].lastLength;
  end;
  return StepUnits + records[r].lastLength;
end;

function SubStart(s : SubIndex) : UnitCount;
begin
  return s * StepUnits;
end;

function InOrderQueue(t : Tag) : boolean;
begin
  for i : 0 .. TagCount - 1 do
    if i < orderCount then
      if orderQueue[i] = t then
        return true;
      end;
    end;
  end;
  return false;
end;

function OnLink(t : Tag) : boolean;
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

-- A tag is still needed while an unanswered sub-request of a live request names it
function Referenced(t : Tag) : boolean;
begin
  for r : Req do
    if records[r].st = RecordActive & !records[r].noTags then
      for s : SubIndex do
        if s >= records[r].current & s < records[r].count then
          if records[r].tags[s] = t then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

procedure FreeTag(t : Tag);
begin
  undefine tags[t];
  tags[t].st := Idle;
end;

procedure Quarantine(t : Tag);
begin
  undefine tags[t];
  tags[t].st := Quarantined;
end;

-- Move a resolved failed tag on once its sub-request has left order
procedure Settle(t : Tag);
begin
  if tags[t].st = Failed then
    if tags[t].resolved & tags[t].left & report[t] = NoReport then
      if tags[t].sent & !tags[t].closed & !tags[t].flushed then
        Quarantine(t);
      else
        FreeTag(t);
      end;
    end;
  end;
end;

procedure FailTag(t : Tag);
begin
  if tags[t].st = Reserved then
    tags[t].st := Failed;
    tags[t].sent := false;
    tags[t].left := false;
    tags[t].closed := false;
    tags[t].flushed := false;
    tags[t].resolved := false;
    undefine tags[t].got;
    undefine tags[t].poison;
    undefine tags[t].output;
  elsif tags[t].st = Pending then
    tags[t].st := Failed;
    tags[t].sent := true;
    tags[t].left := true;
    tags[t].closed := false;
    tags[t].flushed := false;
    tags[t].resolved := false;
    undefine tags[t].got;
    undefine tags[t].poison;
    undefine tags[t].output;
  end;
end;

procedure ReleaseRecord(r : Req);
begin
  undefine records[r];
  records[r].st := RecordFree;
end;

procedure PushPiece(r : Req; address : UnitCount; units : UnitCount; byteCount : UnitCount;
                    kind : PieceKind);
begin
  assert outputCount < OutputDepth "output queue overflow";
  output[outputCount].owner := r;
  output[outputCount].address := address;
  output[outputCount].units := units;
  output[outputCount].byteCount := byteCount;
  output[outputCount].kind := kind;
  output[outputCount].frees := false;
  undefine output[outputCount].tag;
  outputCount := outputCount + 1;
end;

-- Turn the rest of an aborted chain into orphans
procedure AbortChain(r : Req; from : SubIndex);
begin
  -- Cancel the tags that the split has still to allocate
  if cut.active & cut.owner = r & !cut.aborted then
    cut.aborted := true;
  end;

  for s : SubIndex do
    if s >= from & s < records[r].count then
      alias t : records[r].tags[s] do
        switch tags[t].st
        case Reserved:
          FailTag(t);
          tags[t].resolved := true;
        case Pending:
          tags[t].st := Orphaned;
          undefine tags[t].poison;
          undefine tags[t].sent;
          undefine tags[t].left;
          undefine tags[t].closed;
          undefine tags[t].flushed;
          undefine tags[t].resolved;
          undefine tags[t].output;
        case Complete:
          FreeTag(t);
        case Failed:
          tags[t].resolved := true;
          Settle(t);
        else
          error "aborted chain names a tag in an unexpected state";
        end;
      end;
    end;
  end;
end;

-- Originator

ruleset r : Req do
  ruleset chainLast : SubIndex do
      rule "originator issues read"
        originUp & !expect[r].active & records[r].st = RecordFree & npCount < RequestCount &
        issued < IssueLimit
      ==>
      begin
        issued := issued + 1;
        records[r].st := RecordQueued;
        records[r].subs := chainLast;
        records[r].lastLength := StepUnits - chainLast;
        records[r].noTags := false;
        records[r].current := 0;
        expect[r].active := true;
        expect[r].total := RequestUnits(r);
        expect[r].remaining := expect[r].total;
        npFifo[npCount] := r;
        npCount := npCount + 1;
      end;
  end;
end;

-- Split

procedure PopFifo();
begin
  for i : 0 .. RequestCount - 2 do
    if i + 1 < npCount then
      npFifo[i] := npFifo[i + 1];
    end;
  end;
  npCount := npCount - 1;
  undefine npFifo[npCount];
end;

rule "split answers head without tags"
  npCount > 0 & !cut.active
==>
var
  r : Req;
begin
  -- The head's stamp may expire at any time, and an unusable peer forces it
  r := npFifo[0];
  records[r].st := RecordActive;
  records[r].noTags := true;
  undefine records[r].tags;
  PopFifo();
end;

-- Allocate one tag. Every allocation is failed while the peer is down, and so
-- is every later one of a chain that was open at the down.
procedure Allocate(r : Req; s : SubIndex; t : Tag; aborted : boolean);
var
  flush : boolean;
begin
  assert tags[t].st = Idle "allocating a busy tag";
  assert !Referenced(t) "allocating a tag that the emitter still reads";
  assert report[t] = NoReport & !OnLink(t) "allocating a tag that is still on the link";
  flush := peer = PeerDown | (s > 0 & chainFlush);
  tags[t].st := Reserved;
  tags[t].owner := r;
  tags[t].sub := s;
  if aborted then
    FailTag(t);
    tags[t].resolved := true;
    tags[t].flushed := flush;
  else
    tags[t].length := SubLen(r, s);
    records[r].tags[s] := t;
    records[r].count := s + 1;
    if flush then
      FailTag(t);
      tags[t].flushed := true;
    end;
  end;
  chainFlush := flush & s < cut.last;
  orderQueue[orderCount] := t;
  orderCount := orderCount + 1;
end;

ruleset t : Tag do
  rule "split starts head and allocates its first tag"
    npCount > 0 & !cut.active & peer = PeerUsable & tags[t].st = Idle &
    (records[npFifo[0]].subs = 0 | exists u : Tag do u != t & tags[u].st = Idle end)
  ==>
  var
    r : Req;
  begin
    r := npFifo[0];
    records[r].st := RecordActive;
    records[r].count := 0;
    records[r].oldLink := false;
    cut.owner := r;
    cut.last := records[r].subs;
    cut.aborted := false;
    Allocate(r, 0, t, false);
    if records[r].subs > 0 then
      cut.active := true;
      cut.next := 1;
    else
      undefine cut;
      cut.active := false;
    end;
    PopFifo();
  end;

  rule "split allocates the next tag of its read"
    cut.active & tags[t].st = Idle
  ==>
  begin
    Allocate(cut.owner, cut.next, t, cut.aborted);
    if cut.next = cut.last then
      undefine cut;
      cut.active := false;
    else
      cut.next := cut.next + 1;
    end;
  end;
end;

-- Egress order queue and departure reports

procedure PopOrder();
begin
  for i : 0 .. TagCount - 2 do
    if i + 1 < orderCount then
      orderQueue[i] := orderQueue[i + 1];
    end;
  end;
  orderCount := orderCount - 1;
  undefine orderQueue[orderCount];
end;

-- The head leaves only toward a usable peer and is dropped otherwise
rule "egress sends or drops queue head"
  orderCount > 0
==>
var
  t : Tag;
begin
  t := orderQueue[0];
  assert report[t] = NoReport "second report for one tag";
  if tags[t].st = Failed then
    assert !tags[t].left "cancelled sub-request left twice";
    report[t] := Dropped;
  elsif peer != PeerUsable then
    assert tags[t].st = Reserved "queued sub-request with a tag that is not reserved";
    report[t] := Dropped;
  else
    assert tags[t].st = Reserved "queued sub-request with a tag that is not reserved";
    assert !OnLink(t) "two requests with one tag on the link";
    held[t].active := true;
    held[t].owner := tags[t].owner;
    held[t].sub := tags[t].sub;
    held[t].length := tags[t].length;
    held[t].done := 0;
    held[t].oldLink := records[tags[t].owner].oldLink;
    report[t] := Departed;
  end;
  PopOrder();
end;

ruleset t : Tag do
  rule "tracker applies departure report"
    report[t] != NoReport
  ==>
  begin
    if report[t] = Departed then
      switch tags[t].st
      case Reserved:
        tags[t].st := Pending;
        tags[t].got := 0;
        tags[t].poison := false;
      case Failed:
        assert !tags[t].left "departure of a sub-request that already left";
        tags[t].sent := true;
        tags[t].left := true;
      else
        error "departure report for a tag that was not queued";
      end;
    elsif tags[t].st = Reserved then
      FailTag(t);
      tags[t].left := true;
    else
      assert tags[t].st = Failed & !tags[t].sent "drop report for a tag that was not cancelled";
      tags[t].left := true;
    end;
    report[t] := NoReport;
    Settle(t);
  end;
end;

-- Peer completer

procedure PushReturn(t : Tag; offset : StepCount; units : StepCount; kind : ReturnKind);
begin
  returnFifo[returnCount].tag := t;
  returnFifo[returnCount].owner := held[t].owner;
  returnFifo[returnCount].sub := held[t].sub;
  returnFifo[returnCount].offset := offset;
  returnFifo[returnCount].units := units;
  returnFifo[returnCount].byteCount := held[t].length - held[t].done;
  returnFifo[returnCount].kind := kind;
  returnCount := returnCount + 1;
end;

procedure Retire(t : Tag);
begin
  undefine held[t];
  held[t].active := false;
end;

ruleset t : Tag do
  -- The peer answers only after the departure report has been applied
  ruleset poisoned : boolean do
    ruleset whole : boolean do
      rule "peer returns data"
        held[t].active & report[t] = NoReport & peer != PeerDown & returnCount < ReturnDepth
      ==>
      var
        units : StepCount;
      begin
        if whole then
          units := held[t].length - held[t].done;
        else
          units := 1;
        end;
        if poisoned then
          PushReturn(t, held[t].done, units, PoisonData);
        else
          PushReturn(t, held[t].done, units, GoodData);
        end;
        held[t].done := held[t].done + units;
        if held[t].done = held[t].length then
          Retire(t);
        end;
      end;
    end;
  end;

  rule "peer returns error status"
    held[t].active & report[t] = NoReport & peer != PeerDown & returnCount < ReturnDepth
  ==>
  begin
    PushReturn(t, held[t].done, 0, ErrorStatus);
    Retire(t);
  end;

  rule "peer loses the rest of a request"
    held[t].active & report[t] = NoReport
  ==>
  begin
    Retire(t);
  end;
end;

-- Tracker completion port

procedure PopReturn();
begin
  for i : 0 .. ReturnDepth - 1 do
    if i + 1 < returnCount then
      returnFifo[i] := returnFifo[i + 1];
    end;
  end;
  returnCount := returnCount - 1;
  undefine returnFifo[returnCount];
end;

function Matches(m : ReturnMsg) : boolean;
begin
  return tags[m.tag].owner = m.owner & tags[m.tag].sub = m.sub;
end;

rule "tracker takes completion"
  returnCount > 0
==>
var
  m : ReturnMsg;
  t : Tag;
begin
  m := returnFifo[0];
  t := m.tag;
  PopReturn();
  if tags[t].st = Pending | tags[t].st = Orphaned then
    if m.kind = ErrorStatus then
      assert Matches(m) "late error completion accepted";
      if tags[t].st = Pending then
        tags[t].st := Failed;
        tags[t].closed := true;
        tags[t].flushed := false;
        tags[t].resolved := false;
        tags[t].sent := true;
        tags[t].left := true;
        undefine tags[t].got;
        undefine tags[t].poison;
        undefine tags[t].output;
      else
        FreeTag(t);
      end;
    elsif m.byteCount = tags[t].length - tags[t].got & m.offset = tags[t].got &
          m.units <= tags[t].length - tags[t].got then
      assert Matches(m) "late completion delivered as data";
      tags[t].got := tags[t].got + m.units;
      if tags[t].st = Pending then
        tags[t].poison := tags[t].poison | m.kind = PoisonData;
        if tags[t].got = tags[t].length then
          tags[t].st := Complete;
          tags[t].output := false;
          undefine tags[t].got;
        end;
      elsif tags[t].got = tags[t].length then
        FreeTag(t);
      end;
    end;
    -- A completion that fails its checks is dropped and logged
  end;
  -- Any other state makes it an Unexpected Completion, dropped and logged
end;

-- Timeout sweep and quarantine

ruleset t : Tag do
  rule "tracker times out tag"
    tags[t].st = Reserved | tags[t].st = Pending | tags[t].st = Orphaned
  ==>
  begin
    if tags[t].st = Orphaned then
      Quarantine(t);
    else
      FailTag(t);
    end;
  end;

  -- The quarantine period outlasts every completion still in flight
  rule "quarantine expires"
    tags[t].st = Quarantined & !OnLink(t) & report[t] = NoReport
  ==>
  begin
    FreeTag(t);
  end;
end;

-- Emitter

procedure NextSub(r : Req);
begin
  if records[r].current = records[r].subs then
    ReleaseRecord(r);
  else
    records[r].current := records[r].current + 1;
  end;
end;

ruleset r : Req do
  rule "emitter answers request without tags"
    records[r].st = RecordActive & records[r].noTags & outputCount < OutputDepth
  ==>
  var
    address : UnitCount;
  begin
    address := SubStart(records[r].current);
    if mode = AbortMode then
      PushPiece(r, address, 0, RequestUnits(r) - address, PieceAbort);
      ReleaseRecord(r);
    else
      PushPiece(r, address, SubLen(r, records[r].current), RequestUnits(r) - address, PieceOnes);
      NextSub(r);
    end;
  end;

  rule "emitter sends chain head"
    records[r].st = RecordActive & !records[r].noTags & outputCount < OutputDepth &
    records[r].current < records[r].count &
    (tags[records[r].tags[records[r].current]].st = Complete |
     (tags[records[r].tags[records[r].current]].st = Failed &
      !tags[records[r].tags[records[r].current]].resolved))
  ==>
  var
    s : SubIndex;
    t : Tag;
    address : UnitCount;
  begin
    s := records[r].current;
    t := records[r].tags[s];
    assert tags[t].owner = r & tags[t].sub = s "emitter reads an entry of another request";
    address := SubStart(s);

    if tags[t].st = Complete then
      if tags[t].poison then
        PushPiece(r, address, SubLen(r, s), RequestUnits(r) - address, PiecePoison);
      else
        PushPiece(r, address, SubLen(r, s), RequestUnits(r) - address, PieceData);
      end;
      output[outputCount - 1].frees := true;
      output[outputCount - 1].tag := t;
      tags[t].output := true;
      NextSub(r);
    elsif mode = AbortMode then
      PushPiece(r, address, 0, RequestUnits(r) - address, PieceAbort);
      tags[t].resolved := true;
      Settle(t);
      if s < records[r].subs then
        AbortChain(r, s + 1);
      end;
      ReleaseRecord(r);
    else
      PushPiece(r, address, SubLen(r, s), RequestUnits(r) - address, PieceOnes);
      tags[t].resolved := true;
      Settle(t);
      NextSub(r);
    end;
  end;
end;

-- Ingress side output and originator checks

rule "originator receives piece"
  outputCount > 0 & originUp
==>
var
  p : Piece;
begin
  p := output[0];
  for i : 0 .. OutputDepth - 1 do
    if i + 1 < outputCount then
      output[i] := output[i + 1];
    end;
  end;
  outputCount := outputCount - 1;
  undefine output[outputCount];

  if p.frees then
    assert tags[p.tag].st = Complete & tags[p.tag].output "slot freed twice";
    FreeTag(p.tag);
  end;

  alias e : expect[p.owner] do
    assert e.active "completion for a request that is not outstanding";
    assert p.byteCount = e.remaining "byte count does not add up";
    assert p.address = e.total - e.remaining "completion out of address order";
    if p.kind = PieceAbort then
      e.active := false;
    else
      assert p.units > 0 & p.units <= e.remaining "completion longer than the request";
      e.remaining := e.remaining - p.units;
      if e.remaining = 0 then
        e.active := false;
      end;
    end;
    if !e.active then
      undefine e.total;
      undefine e.remaining;
    end;
  end;
end;

-- Peer Bus Master Enable and link

-- The flush holds while a chain open at the down still allocates and while a
-- flushed tag is left
function FlushBusy() : boolean;
begin
  return chainFlush | exists t : Tag do tags[t].st = Failed & tags[t].flushed end;
end;

rule "peer clears Bus Master Enable"
  peer = PeerUsable & event = PeerMasterEvent & armed
==>
begin
  armed := false;
  peer := PeerNoMaster;
end;

rule "peer sets Bus Master Enable"
  peer = PeerNoMaster & !FlushBusy()
==>
begin
  peer := PeerUsable;
end;

rule "peer link goes down"
  peer != PeerDown & event = PeerDownEvent & armed
==>
begin
  armed := false;
  peer := PeerDown;

  -- Mark the reads that have tags, and fail the rest of an open chain
  for r : Req do
    if records[r].st = RecordActive & !records[r].noTags then
      records[r].oldLink := true;
    end;
  end;
  if cut.active then
    chainFlush := true;
  end;

  -- Discard requests and completions on the reset link
  for t : Tag do
    Retire(t);
  end;
  returnCount := 0;
  undefine returnFifo;

  -- Fail what was sent and cancel what is queued
  for t : Tag do
    switch tags[t].st
    case Reserved, Pending:
      FailTag(t);
      tags[t].flushed := true;
    case Failed:
      tags[t].flushed := true;
    case Orphaned, Quarantined:
      FreeTag(t);
    else
    end;
  end;
  for i : 0 .. TagCount - 1 do
    if i < orderCount then
      alias t : orderQueue[i] do
        assert report[t] = NoReport "queued tag with a report";
        tags[t].left := true;
      end;
    end;
  end;
  orderCount := 0;
  undefine orderQueue;
  for t : Tag do
    Settle(t);
  end;
end;

rule "peer link comes up"
  peer = PeerDown
==>
begin
  peer := PeerNoMaster;
end;

-- Originator link

rule "originator link goes down"
  originUp & event = OriginDownEvent & armed
==>
begin
  armed := false;
  originUp := false;

  -- Drop queued output and free the slots behind it
  for i : 0 .. OutputDepth - 1 do
    if i < outputCount then
      if output[i].frees then
        FreeTag(output[i].tag);
      end;
    end;
  end;
  outputCount := 0;
  undefine output;

  -- Drop requests that have no tags yet and the read being cut
  npCount := 0;
  undefine npFifo;
  undefine cut;
  cut.active := false;
  chainFlush := false;

  -- Abandon every chain
  for t : Tag do
    switch tags[t].st
    case Reserved:
      FailTag(t);
      tags[t].resolved := true;
    case Pending:
      tags[t].st := Orphaned;
      undefine tags[t].poison;
      undefine tags[t].sent;
      undefine tags[t].left;
      undefine tags[t].closed;
      undefine tags[t].flushed;
      undefine tags[t].resolved;
      undefine tags[t].output;
    case Complete:
      FreeTag(t);
    case Failed:
      tags[t].resolved := true;
    else
    end;
  end;
  for i : 0 .. TagCount - 1 do
    if i < orderCount then
      alias t : orderQueue[i] do
        tags[t].left := true;
      end;
    end;
  end;
  orderCount := 0;
  undefine orderQueue;
  for t : Tag do
    Settle(t);
  end;

  for r : Req do
    ReleaseRecord(r);
    expect[r].active := false;
    undefine expect[r].total;
    undefine expect[r].remaining;
  end;
end;

rule "originator link comes up"
  !originUp
==>
begin
  originUp := true;
end;

-- Start

ruleset m : Mode; ev : Event do
  startstate
  begin
    mode := m;
    event := ev;
    armed := ev != NoEvent;
    peer := PeerUsable;
    originUp := true;
    for t : Tag do
      FreeTag(t);
      report[t] := NoReport;
      Retire(t);
    end;
    for r : Req do
      ReleaseRecord(r);
      expect[r].active := false;
    end;
    undefine cut;
    cut.active := false;
    chainFlush := false;
    issued := 0;
    npCount := 0;
    orderCount := 0;
    returnCount := 0;
    outputCount := 0;
  end;
end;

-- Properties

invariant "at most one completer request per tag and no stray report"
  forall t : Tag do
    (held[t].active -> (tags[t].st = Reserved & report[t] = Departed |
                        tags[t].st = Pending | tags[t].st = Failed |
                        tags[t].st = Orphaned | tags[t].st = Quarantined)) &
    (tags[t].st = Idle -> (report[t] = NoReport & !OnLink(t) & !InOrderQueue(t)))
  end;

invariant "an idle tag is named by no live chain"
  forall t : Tag do
    tags[t].st = Idle -> !Referenced(t)
  end;

-- Only one peer link-down happens in a run, and it retires every request at
-- the completer, so any request held afterwards left on the next link
invariant "no sub-request of a read that had tags at the peer link-down leaves on the next link"
  forall t : Tag do
    held[t].active -> !held[t].oldLink
  end;

-- The run ends only here, so a stuck state is a deadlock or a lost tag
function Quiescent() : boolean;
begin
  return (forall t : Tag do tags[t].st = Idle end) &
         (forall r : Req do !expect[r].active & records[r].st = RecordFree end) &
         outputCount = 0 & returnCount = 0 & orderCount = 0 & npCount = 0 &
         !cut.active & !chainFlush & issued = IssueLimit;
end;

rule "quiescent"
  Quiescent()
==>
begin
end;
