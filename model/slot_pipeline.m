-- Slot pipeline on one account and one index bucket, cycle by cycle

const
  Keys : 2;
  Ways : 1;
  Generations : 2;
  Shares : 2;
  Limit : 3;
  Operations : 3;

  IndexRead : 0;
  RecordRead : 3;
  ExposureRead : 6;
  ForwardStage : 9;
  DecideStage : 10;
  CommitStage : 11;
  IndexWindow : 11;
  RecordWindow : 8;
  ExposureWindow : 5;
  Depth : 21;

  -- Launches still possible after a buffer reaches its mark, and the cycles until no read
  -- is left in flight
  LateLaunches : 1;
  IdleWithin : 9;

  -- A write buffer can reach its mark.
  Stalls : true;

  -- The index forwards removals as well as inserts.
  ForwardIndexRemovals : true;

type
  Stage : 0..Depth-1;
  Key : scalarset(Keys);
  Way : 0..Ways-1;
  Generation : 0..Generations-1;
  Quantity : 0..Shares;
  Notional : 0..Keys*Shares;
  Count : 0..Keys;
  OpKind : enum { NewOrder, Cancel, Fill, CancelAck };
  OrderState : enum { Free, Sent, Working, CancelSent };
  Reason : enum { Accepted, DuplicateId, UnknownOrder, OrderClosing, OpenBuy, IndexFull,
                  EvUnknown, EvStale };

  Entry : record
    valid : boolean;
    key : Key;
  end;

  Bucket : array [Way] of Entry;

  -- Handle k belongs to client order ID k.
  OrderRecord : record
    state : OrderState;
    generation : Generation;
    leaves : Quantity;
    way : Way;
  end;

  Exposure : record
    open : Notional;
    working : Count;
  end;

  Slot : record
    busy : boolean;
    kind : OpKind;
    key : Key;
    generation : Generation;
    fill : 1..Shares;

    bucket : Bucket;
    order : OrderRecord;
    exposure : Exposure;

    reason : Reason;
    writesIndex : boolean;
    writesRecord : boolean;
    writesExposure : boolean;
    indexWay : Way;
    indexEntry : Entry;
    recordWrite : OrderRecord;
    exposureWrite : Exposure;
  end;

  Tables : record
    bucket : Bucket;
    orders : array [Key] of OrderRecord;
    exposure : Exposure;
  end;

var
  pipe : array [Stage] of Slot;
  tables : Tables;
  shadow : Tables;
  launched : 0..Operations;
  sinceOrder : 0..2;
  stall : boolean;
  stallBefore : array [1..2] of boolean;
  full : boolean;
  lateLaunches : 0..LateLaunches+1;
  stallCycles : 0..IdleWithin+1;

-- Decision, shared by the pipeline and the serial shadow

procedure ClearWrites(var s : Slot);
begin
  s.writesIndex := false;
  s.writesRecord := false;
  s.writesExposure := false;
  undefine s.indexWay;
  undefine s.indexEntry;
  undefine s.recordWrite;
  undefine s.exposureWrite;
end;

procedure CloseWrites(var s : Slot);
begin
  s.writesRecord := true;
  undefine s.recordWrite;
  s.recordWrite.state := Free;
  s.recordWrite.generation := (s.order.generation + 1) % Generations;

  s.writesExposure := true;
  s.exposureWrite.open := s.exposure.open - s.order.leaves;
  s.exposureWrite.working := s.exposure.working - 1;

  s.writesIndex := true;
  s.indexWay := s.order.way;
  undefine s.indexEntry;
  s.indexEntry.valid := false;
end;

procedure Decide(var s : Slot);
var found : boolean;
    free : boolean;
    way : Way;
begin
  ClearWrites(s);
  s.reason := Accepted;

  switch s.kind
  case NewOrder:
    found := exists w : Way do s.bucket[w].valid & s.bucket[w].key = s.key endexists;
    free := exists w : Way do !s.bucket[w].valid endexists;
    if found then
      s.reason := DuplicateId;
    elsif s.exposure.open + Shares > Limit then
      s.reason := OpenBuy;
    elsif !free then
      s.reason := IndexFull;
    else
      found := false;
      for w : Way do
        if !found & !s.bucket[w].valid then
          way := w;
          found := true;
        endif;
      endfor;
      s.writesIndex := true;
      s.indexWay := way;
      s.indexEntry.valid := true;
      s.indexEntry.key := s.key;
      s.writesRecord := true;
      s.recordWrite.state := Sent;
      s.recordWrite.generation := s.order.generation;
      s.recordWrite.leaves := Shares;
      s.recordWrite.way := way;
      s.writesExposure := true;
      s.exposureWrite.open := s.exposure.open + Shares;
      s.exposureWrite.working := s.exposure.working + 1;
    endif;

  case Cancel:
    found := exists w : Way do s.bucket[w].valid & s.bucket[w].key = s.key endexists;
    if !found | s.order.state = Free then
      s.reason := UnknownOrder;
    elsif s.order.state = CancelSent then
      s.reason := OrderClosing;
    else
      s.writesRecord := true;
      s.recordWrite := s.order;
      s.recordWrite.state := CancelSent;
    endif;

  case Fill, CancelAck:
    if s.order.state = Free then
      s.reason := EvUnknown;
    elsif s.order.generation != s.generation then
      s.reason := EvStale;
    elsif s.kind = Fill & s.fill < s.order.leaves then
      s.writesRecord := true;
      s.recordWrite := s.order;
      s.recordWrite.leaves := s.order.leaves - s.fill;
      s.recordWrite.state := (s.order.state = Sent ? Working : s.order.state);
      s.writesExposure := true;
      s.exposureWrite.open := s.exposure.open - s.fill;
      s.exposureWrite.working := s.exposure.working;
    else
      CloseWrites(s);
    endif;
  endswitch;
end;

function UsesIndex(k : OpKind) : boolean;
begin
  return k = NewOrder | k = Cancel;
end;

function UsesExposure(k : OpKind) : boolean;
begin
  return k != Cancel;
end;

-- Table reads and writes

function SameRecord(a : OrderRecord; b : OrderRecord) : boolean;
begin
  if a.state != b.state | a.generation != b.generation then
    return false;
  endif;
  return a.state = Free | (a.leaves = b.leaves & a.way = b.way);
end;

function SameEntry(a : Entry; b : Entry) : boolean;
begin
  return a.valid = b.valid & (!a.valid | a.key = b.key);
end;

function SameTables(a : Tables; b : Tables) : boolean;
begin
  return (forall w : Way do SameEntry(a.bucket[w], b.bucket[w]) endforall) &
         (forall k : Key do SameRecord(a.orders[k], b.orders[k]) endforall) &
         a.exposure.open = b.exposure.open & a.exposure.working = b.exposure.working;
end;

procedure Write(var t : Tables; s : Slot);
begin
  if s.writesIndex then t.bucket[s.indexWay] := s.indexEntry; endif;
  if s.writesRecord then t.orders[s.key] := s.recordWrite; endif;
  if s.writesExposure then t.exposure := s.exposureWrite; endif;
end;

-- Merge the writes of an operation ahead into the snapshot of a later one
procedure Merge(var s : Slot; ahead : Slot; index : boolean; records : boolean; exposure : boolean);
begin
  if index & UsesIndex(s.kind) & ahead.writesIndex &
     (ahead.indexEntry.valid | ForwardIndexRemovals) then
    s.bucket[ahead.indexWay] := ahead.indexEntry;
  endif;
  if records & ahead.writesRecord & ahead.key = s.key then
    s.order := ahead.recordWrite;
  endif;
  if exposure & UsesExposure(s.kind) & ahead.writesExposure then
    s.exposure := ahead.exposureWrite;
  endif;
end;

-- Serial effect of the operations in flight, for the token of a new event
function SerialGeneration(k : Key) : Generation;
var t : Tables;
    s : Slot;
begin
  t := shadow;
  for i : Stage do
    if Depth - 1 - i <= CommitStage & Depth - 1 - i > 0 then
      if pipe[Depth - 1 - i].busy then
        s := pipe[Depth - 1 - i];
        s.bucket := t.bucket;
        s.order := t.orders[s.key];
        s.exposure := t.exposure;
        Decide(s);
        Write(t, s);
      endif;
    endif;
  endfor;
  return t.orders[k].generation;
end;

-- One clock

procedure Clock(op : Slot; rise : boolean);
var s : Slot;
    reader : -1..ForwardStage;
begin
  -- reads, as the tables stood before this cycle's commit
  if pipe[IndexRead].busy & UsesIndex(pipe[IndexRead].kind) then
    pipe[IndexRead].bucket := tables.bucket;
  endif;
  if pipe[RecordRead].busy then
    pipe[RecordRead].order := tables.orders[pipe[RecordRead].key];
  endif;
  if pipe[ExposureRead].busy & UsesExposure(pipe[ExposureRead].kind) then
    pipe[ExposureRead].exposure := tables.exposure;
  endif;

  -- late correction for the operation committing next
  if pipe[DecideStage].busy & pipe[CommitStage].busy then
    Merge(pipe[DecideStage], pipe[CommitStage], true, true, true);
  endif;

  -- forwarding from the operations that read too early to see
  if pipe[ForwardStage].busy then
    for i : Stage do
      if Depth - 1 - i > CommitStage then
        alias ahead : pipe[Depth - 1 - i] do
          if ahead.busy then
            Merge(pipe[ForwardStage], ahead,
                  Depth - 1 - i <= ForwardStage + IndexWindow,
                  Depth - 1 - i <= ForwardStage + RecordWindow,
                  Depth - 1 - i <= ForwardStage + ExposureWindow);
          endif;
        endalias;
      endif;
    endfor;
    if pipe[CommitStage].busy then
      Merge(pipe[ForwardStage], pipe[CommitStage], true, true, true);
    endif;
  endif;

  -- decision
  if pipe[DecideStage].busy then
    Decide(pipe[DecideStage]);
    undefine pipe[DecideStage].bucket;
    undefine pipe[DecideStage].order;
    undefine pipe[DecideStage].exposure;
  endif;

  -- commit, checked against the serial shadow
  if pipe[CommitStage].busy then
    s := pipe[CommitStage];
    s.bucket := shadow.bucket;
    s.order := shadow.orders[s.key];
    s.exposure := shadow.exposure;
    Decide(s);
    assert s.reason = pipe[CommitStage].reason "verdict differs from serial execution";
    Write(shadow, s);
    Write(tables, pipe[CommitStage]);
    assert SameTables(tables, shadow) "table update lost or duplicated";
    undefine pipe[CommitStage].reason;
  endif;

  -- a buffer at its mark must see no more launches than the late entries allow
  if full & op.busy then
    lateLaunches := lateLaunches + 1;
    assert lateLaunches <= LateLaunches "launch after the stall took effect";
  endif;

  -- advance
  for i : Stage do
    if Depth - 1 - i > 0 then
      pipe[Depth - 1 - i] := pipe[Depth - 2 - i];
    endif;
  endfor;
  undefine pipe[0];
  pipe[0].busy := false;
  if op.busy then
    pipe[0] := op;
    if op.kind = Fill | op.kind = CancelAck then
      pipe[0].generation := SerialGeneration(op.key);
    endif;
    ClearWrites(pipe[0]);
    launched := launched + 1;
  endif;

  -- retire writes that no later operation can still forward
  reader := -1;
  for j : Stage do
    if j <= ForwardStage & pipe[j].busy then reader := j; endif;
  endfor;
  for i : Stage do
    if i > CommitStage then
      alias old : pipe[i] do
        if old.busy then
          if reader < i - IndexWindow then
            old.writesIndex := false;
            undefine old.indexWay;
            undefine old.indexEntry;
          endif;
          if reader < i - RecordWindow then
            old.writesRecord := false;
            undefine old.recordWrite;
          endif;
          if reader < i - ExposureWindow then
            old.writesExposure := false;
            undefine old.exposureWrite;
          endif;
          if !old.writesIndex & !old.writesRecord & !old.writesExposure then
            undefine old;
            old.busy := false;
          endif;
        endif;
      endalias;
    endif;
  endfor;

  -- write buffer mark, registered into the stall
  if rise then
    full := true;
    lateLaunches := 0;
    stallCycles := 0;
  elsif full then
    stallCycles := stallCycles + 1;
    assert stallCycles <= IdleWithin "banks still read late into a stall";

    -- every bank idle, so the buffer drains below its mark
    if !(exists j : Stage do j <= ExposureRead & pipe[j].busy endexists) then
      full := false;
      undefine lateLaunches;
      undefine stallCycles;
    endif;
  endif;
  stallBefore[2] := stallBefore[1];
  stallBefore[1] := stall;
  stall := full;

  if op.busy & (op.kind = NewOrder | op.kind = Cancel) then
    sinceOrder := 0;
  elsif sinceOrder < 2 then
    sinceOrder := sinceOrder + 1;
  endif;
end;

function OrderMayLaunch() : boolean;
begin
  -- the last beat was accepted two cycles ago, while order ingress was ready
  return sinceOrder >= 1 & !stallBefore[2];
end;

function EventMayLaunch() : boolean;
begin
  return !stall;
end;

startstate
begin
  for i : Stage do
    undefine pipe[i];
    pipe[i].busy := false;
  endfor;
  for w : Way do
    undefine tables.bucket[w];
    tables.bucket[w].valid := false;
  endfor;
  for k : Key do
    undefine tables.orders[k];
    tables.orders[k].state := Free;
    tables.orders[k].generation := 0;
  endfor;
  tables.exposure.open := 0;
  tables.exposure.working := 0;
  shadow := tables;
  launched := 0;
  sinceOrder := 2;
  stall := false;
  stallBefore[1] := false;
  stallBefore[2] := false;
  full := false;
  undefine lateLaunches;
  undefine stallCycles;
end;

-- One cycle without a launch, in which a write buffer may reach its mark
ruleset rise : boolean do
  rule "idle"
    !rise | (Stalls & !full)
  ==>
  var op : Slot;
  begin
    undefine op;
    op.busy := false;
    Clock(op, rise);
  end;
endruleset;

ruleset k : Key; kind : OpKind; q : 1..Shares do
  rule "launch"
    launched < Operations &
    (kind = Fill | q = 1) &
    ((kind = NewOrder | kind = Cancel) ? OrderMayLaunch() : EventMayLaunch())
  ==>
  var op : Slot;
  begin
    undefine op;
    op.busy := true;
    op.kind := kind;
    op.key := k;
    if kind = Fill then op.fill := q; endif;
    Clock(op, false);
  end;
endruleset;
