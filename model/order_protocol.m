-- Order protocol between the gate and the exchange side, one account and one symbol

const
  Handles : 3;
  Sessions : 1;
  Generations : 3;
  Shares : 2;
  Prices : 2;
  Requests : 4;
  Trades : 3;
  VerdictDepth : 2;
  CancelDepth : 4;
  CancelsPerOrder : 2;
  LinkDepth : 2;
  DropDepth : 3;

  -- The exchange side marks the answers to gate cancels, and the gate acts on the mark.
  CancelRejectTagged : true;

type
  Handle : 0..Handles-1;
  Session : 0..Sessions-1;
  Generation : 0..Generations-1;
  Quantity : 0..Shares;
  Price : 1..Prices;
  Notional : 0..Handles*Shares*Prices;
  OpenShares : 0..Handles*Shares;
  Count : 0..Handles;
  Side : enum { Buy, Sell };
  OrderState : enum { Free, Sent, Working, CancelSent, ReplaceSent };

  Token : record
    handle : Handle;
    generation : Generation;
  end;

  -- The wash slot of an order is part of its record, because one group and one symbol give
  -- every live order exactly one slot. The last three fields are not gate state. They say
  -- what the exchange side really has outstanding for the order, for the checks.
  OrderRecord : record
    state : OrderState;
    replacement : boolean;
    generation : Generation;
    session : Session;
    side : Side;
    price : Price;
    leaves : Quantity;
    link : Handle;
    pending : boolean;
    cancelOut : boolean;
    gateCancelOut : boolean;
    replaceOut : boolean;
  end;

  MessageKind : enum { NewOrder, Cancel, Replace, GateCancel };

  Message : record
    kind : MessageKind;
    session : Session;
    token : Token;
    replacement : Token;
  end;

  EventKind : enum { Ack, Fill, CancelAck, ReplaceAck, ReplaceReject, CancelReject,
                     ExchReject, UnsolCancel };

  -- gateCancel tells which cancel a cancel answer belongs to. The gate sees it only when
  -- CancelRejectTagged is set.
  Event : record
    kind : EventKind;
    token : Token;
    token2 : Token;
    leaves : Quantity;
    fill : Quantity;
    gateCancel : boolean;
    firstDone : boolean;
  end;

  Alarm : enum { Applied, EvUnknown, EvStale, EvMismatch, EvLeaves, EvState };

  ExchangeOrder : record
    generation : Generation;
    live : boolean;
    side : Side;
    price : Price;
    leaves : Quantity;
  end;

var
  orders : array [Handle] of OrderRecord;
  freeList : array [0..Handles-1] of Handle;
  freeCount : 0..Handles;
  openBuy : Notional;
  openSell : Notional;
  working : Count;
  positionBuy : OpenShares;
  positionSell : OpenShares;

  verdicts : array [0..VerdictDepth-1] of Message;
  verdictCount : 0..VerdictDepth;
  cancels : array [0..CancelDepth-1] of Message;
  cancelCount : 0..CancelDepth;
  links : array [Session] of array [0..LinkDepth-1] of Message;
  linkCount : array [Session] of 0..LinkDepth;
  drop : array [0..DropDepth-1] of Event;
  dropCount : 0..DropDepth;

  exchange : array [Handle] of ExchangeOrder;
  requests : 0..Requests;
  trades : 0..Trades;
  aliased : boolean;

-- Helpers

function Live(h : Handle) : boolean;
begin
  return orders[h].state != Free;
end;

function Crosses(side : Side; price : Price; h : Handle) : boolean;
begin
  if !Live(h) | orders[h].side = side then
    return false;
  endif;
  if side = Buy then
    return orders[h].price <= price;
  else
    return orders[h].price >= price;
  endif;
end;

function AnyCross(side : Side; price : Price) : boolean;
begin
  return exists h : Handle do Crosses(side, price, h) endexists;
end;

function PendingCross(side : Side; price : Price) : boolean;
begin
  return exists h : Handle do Crosses(side, price, h) & orders[h].pending endexists;
end;

function Credits() : boolean;
begin
  return verdictCount < VerdictDepth & cancelCount + CancelsPerOrder <= CancelDepth;
end;

function SameToken(a : Token; b : Token) : boolean;
begin
  return a.handle = b.handle & a.generation = b.generation;
end;

function TokenOf(h : Handle) : Token;
var t : Token;
begin
  t.handle := h;
  t.generation := orders[h].generation;
  return t;
end;

-- True while the NEW or REPLACE that created the order of t has not reached the exchange.
function CreatorInFlight(t : Token) : boolean;
begin
  if exists i : 0..VerdictDepth-1 do
       i < verdictCount &
       ((verdicts[i].kind = NewOrder & SameToken(verdicts[i].token, t)) |
        (verdicts[i].kind = Replace & SameToken(verdicts[i].replacement, t)))
     endexists then
    return true;
  endif;
  return exists s : Session do exists i : 0..LinkDepth-1 do
           i < linkCount[s] &
           ((links[s][i].kind = NewOrder & SameToken(links[s][i].token, t)) |
            (links[s][i].kind = Replace & SameToken(links[s][i].replacement, t)))
         endexists endexists;
end;

-- True when a token of handle h with generation g is still in a queue, a link or the drop copy.
function TokenInFlight(h : Handle; g : Generation) : boolean;
var t : Token;
begin
  t.handle := h;
  t.generation := g;
  if exists i : 0..VerdictDepth-1 do
       i < verdictCount & (SameToken(verdicts[i].token, t) |
                           (verdicts[i].kind = Replace & SameToken(verdicts[i].replacement, t)))
     endexists then
    return true;
  endif;
  if exists i : 0..CancelDepth-1 do i < cancelCount & SameToken(cancels[i].token, t) endexists then
    return true;
  endif;
  if exists s : Session do exists i : 0..LinkDepth-1 do
       i < linkCount[s] & (SameToken(links[s][i].token, t) |
                           (links[s][i].kind = Replace & SameToken(links[s][i].replacement, t)))
     endexists endexists then
    return true;
  endif;
  return exists i : 0..DropDepth-1 do
           i < dropCount & (SameToken(drop[i].token, t) |
                            (drop[i].kind = ReplaceAck & SameToken(drop[i].token2, t)))
         endexists;
end;

function Quiet() : boolean;
begin
  return verdictCount = 0 & cancelCount = 0 & dropCount = 0 &
         forall s : Session do linkCount[s] = 0 endforall;
end;

-- Exposure

procedure Reserve(h : Handle);
begin
  alias o : orders[h] do
    if o.side = Buy then
      openBuy := openBuy + o.leaves * o.price;
      positionBuy := positionBuy + o.leaves;
    else
      openSell := openSell + o.leaves * o.price;
      positionSell := positionSell + o.leaves;
    endif;
  endalias;
  working := working + 1;
end;

procedure Release(h : Handle; q : Quantity);
begin
  alias o : orders[h] do
    if o.side = Buy then
      openBuy := openBuy - q * o.price;
      positionBuy := positionBuy - q;
    else
      openSell := openSell - q * o.price;
      positionSell := positionSell - q;
    endif;
    o.leaves := o.leaves - q;
  endalias;
end;

procedure CloseOrder(h : Handle);
var g : Generation;
begin
  Release(h, orders[h].leaves);
  working := working - 1;
  g := (orders[h].generation + 1) % Generations;
  undefine orders[h];
  orders[h].state := Free;
  orders[h].generation := g;
  freeList[freeCount] := h;
  freeCount := freeCount + 1;

  -- Real generations are 17 bits wide. A reuse that meets a token still in flight cannot
  -- happen at that width, so such states are dropped.
  if TokenInFlight(h, g) then
    aliased := true;
  endif;
end;

function TakeHandle() : Handle;
var h : Handle;
begin
  h := freeList[0];
  for i : 0..Handles-2 do
    if i + 1 < freeCount then
      freeList[i] := freeList[i + 1];
    endif;
  endfor;
  freeCount := freeCount - 1;
  undefine freeList[freeCount];
  return h;
end;

procedure OpenOrder(h : Handle; s : Session; side : Side; price : Price);
begin
  alias o : orders[h] do
    o.state := Sent;
    o.replacement := false;
    o.session := s;
    o.side := side;
    o.price := price;
    o.leaves := Shares;
    o.pending := false;
    o.cancelOut := false;
    o.gateCancelOut := false;
    o.replaceOut := false;
    undefine o.link;
  endalias;
  Reserve(h);
end;

-- Queues

procedure PushVerdict(m : Message);
begin
  verdicts[verdictCount] := m;
  verdictCount := verdictCount + 1;
end;

procedure PushCancel(m : Message);
begin
  cancels[cancelCount] := m;
  cancelCount := cancelCount + 1;
end;

procedure PushLink(m : Message);
begin
  links[m.session][linkCount[m.session]] := m;
  linkCount[m.session] := linkCount[m.session] + 1;
end;

procedure PopVerdict();
begin
  for i : 0..VerdictDepth-2 do
    if i + 1 < verdictCount then verdicts[i] := verdicts[i + 1]; endif;
  endfor;
  verdictCount := verdictCount - 1;
  undefine verdicts[verdictCount];
end;

procedure PopCancel();
begin
  for i : 0..CancelDepth-2 do
    if i + 1 < cancelCount then cancels[i] := cancels[i + 1]; endif;
  endfor;
  cancelCount := cancelCount - 1;
  undefine cancels[cancelCount];
end;

procedure PopLink(s : Session);
begin
  for i : 0..LinkDepth-2 do
    if i + 1 < linkCount[s] then links[s][i] := links[s][i + 1]; endif;
  endfor;
  linkCount[s] := linkCount[s] - 1;
  undefine links[s][linkCount[s]];
end;

procedure PushEvent(e : Event);
begin
  drop[dropCount] := e;
  dropCount := dropCount + 1;
end;

procedure PopEvent();
begin
  for i : 0..DropDepth-2 do
    if i + 1 < dropCount then drop[i] := drop[i + 1]; endif;
  endfor;
  dropCount := dropCount - 1;
  undefine drop[dropCount];
end;

-- Gate cancels for every resting order the request crosses

procedure CancelCrossing(side : Side; price : Price);
var m : Message;
begin
  for h : Handle do
    if Crosses(side, price, h) then
      orders[h].pending := true;
      orders[h].gateCancelOut := true;
      undefine m;
      m.kind := GateCancel;
      m.session := orders[h].session;
      m.token := TokenOf(h);
      PushCancel(m);
    endif;
  endfor;
end;

-- Exchange side

procedure Answer(k : EventKind; t : Token; leaves : Quantity);
var e : Event;
begin
  undefine e;
  e.kind := k;
  e.token := t;
  e.leaves := leaves;
  PushEvent(e);
end;

function ExchangeLive(t : Token) : boolean;
begin
  return exchange[t.handle].live & exchange[t.handle].generation = t.generation;
end;

procedure ExchangeOpen(t : Token; side : Side; price : Price; leaves : Quantity);
begin
  -- no forwarded order meets a live crossing order of its group
  for h : Handle do
    if exchange[h].live & exchange[h].side != side then
      if side = Buy then
        assert exchange[h].price > price "forwarded buy crosses a live sell at the exchange";
      else
        assert exchange[h].price < price "forwarded sell crosses a live buy at the exchange";
      endif;
    endif;
  endfor;

  undefine exchange[t.handle];
  exchange[t.handle].generation := t.generation;
  exchange[t.handle].live := leaves > 0;
  if leaves > 0 then
    exchange[t.handle].side := side;
    exchange[t.handle].price := price;
    exchange[t.handle].leaves := leaves;
  endif;
end;

procedure ExchangeClose(h : Handle);
var g : Generation;
begin
  g := exchange[h].generation;
  undefine exchange[h];
  exchange[h].generation := g;
  exchange[h].live := false;
end;

-- Gate event operations, in the priority of the event checks

function LeavesOk(e : Event; o : OrderRecord) : boolean;
begin
  switch e.kind
  case Ack, CancelReject:
    return e.leaves = o.leaves;
  case Fill:
    return e.fill > o.leaves | e.leaves = o.leaves - e.fill;
  case CancelAck, UnsolCancel, ExchReject:
    return e.leaves = 0;
  else
    return true;
  endswitch;
end;

function StateOk(e : Event; o : OrderRecord) : boolean;
begin
  switch e.kind
  case Ack:
    return o.state != Working & !(o.state = Sent & o.replacement);
  case Fill, CancelAck, UnsolCancel, ExchReject:
    return !(o.state = Sent & o.replacement);
  case CancelReject:
    return true;
  case ReplaceReject:
    return o.state = Sent & o.replacement;
  else
    return false;
  endswitch;
end;

function Check(t : Token) : Alarm;
begin
  if !Live(t.handle) then
    return EvUnknown;
  endif;
  if orders[t.handle].generation != t.generation then
    return EvStale;
  endif;
  return Applied;
end;

-- An alarm is the right answer only for an order the gate has already closed, and only a
-- cancel reject can arrive for one.
procedure ExpectAlarm(k : EventKind; t : Token; a : Alarm);
begin
  if a != Applied then
    assert !ExchangeLive(t) & !(Live(t.handle) & orders[t.handle].generation = t.generation)
      "an event for a live order raised an alarm";
    assert k = CancelReject "an event other than a cancel reject found its order closed";
  endif;
end;

procedure ApplyEvent(e : Event);
var a : Alarm;
    h : Handle;
    r : Handle;
begin
  h := e.token.handle;
  a := Check(e.token);
  if a = Applied & !LeavesOk(e, orders[h]) then a := EvLeaves; endif;
  if a = Applied & !StateOk(e, orders[h]) then a := EvState; endif;
  ExpectAlarm(e.kind, e.token, a);
  cover "client cancel too late" (a = EvStale | a = EvUnknown) & !e.gateCancel;
  cover "gate cancel too late" (a = EvStale | a = EvUnknown) & e.gateCancel;
  cover "gate cancel rejected" a = Applied & e.kind = CancelReject & e.gateCancel;

  if a = Applied then
    alias o : orders[h] do
      switch e.kind
      case Ack:
        if o.state = Sent then o.state := Working; endif;

      case Fill:
        if e.fill >= o.leaves then
          CloseOrder(h);
        else
          Release(h, e.fill);
          if o.state = Sent then o.state := Working; endif;
        endif;

      case CancelAck, UnsolCancel, ExchReject:
        CloseOrder(h);

      case CancelReject:
        if CancelRejectTagged then
          if e.gateCancel then
            o.pending := false;
            o.gateCancelOut := false;
          else
            if o.state = CancelSent then o.state := Working; endif;
            o.cancelOut := false;
          endif;
        else
          if o.state = CancelSent then
            assert !e.gateCancel "the reject of a gate cancel ended the client's cancel";
            o.state := Working;
          endif;
          if o.pending then
            assert e.gateCancel | !o.gateCancelOut
              "the reject of a client cancel cleared the mark of a gate cancel in flight";
            o.pending := false;
          endif;
          if e.gateCancel then o.gateCancelOut := false; else o.cancelOut := false; endif;
        endif;

      case ReplaceReject:
        r := o.link;
        CloseOrder(h);
        if orders[r].state = ReplaceSent & orders[r].link = h then
          cover "replace rejected, original working again" true;
          orders[r].state := Working;
          orders[r].replaceOut := false;
        endif;
      endswitch;
    endalias;
  endif;
end;

procedure ApplyReplaceFirst(e : Event);
var a : Alarm;
    h : Handle;
begin
  h := e.token.handle;
  a := Check(e.token);
  if a = Applied & (isundefined(orders[h].link) | orders[h].link != e.token2.handle) then
    a := EvMismatch;
  endif;
  if a = Applied & orders[h].state != ReplaceSent then a := EvState; endif;
  ExpectAlarm(e.kind, e.token, a);
  if a = Applied then
    CloseOrder(h);
  endif;
end;

procedure ApplyReplaceSecond(e : Event);
var a : Alarm;
    h : Handle;
begin
  h := e.token2.handle;
  a := Check(e.token2);
  if a = Applied & e.leaves > orders[h].leaves then a := EvLeaves; endif;
  if a = Applied & !(orders[h].state = Sent & orders[h].replacement) then a := EvState; endif;
  ExpectAlarm(e.kind, e.token2, a);
  cover "fill meets replace" a = Applied & e.leaves < orders[h].leaves;
  if a = Applied then
    alias o : orders[h] do
      Release(h, o.leaves - e.leaves);
      o.replacement := false;
      o.state := Working;
      if o.leaves = 0 then
        CloseOrder(h);
      endif;
    endalias;
  endif;
end;

-- Start

startstate
begin
  for h : Handle do
    undefine orders[h];
    orders[h].state := Free;
    orders[h].generation := 0;
    freeList[h] := h;
    undefine exchange[h];
    exchange[h].live := false;
  endfor;
  freeCount := Handles;
  openBuy := 0;
  openSell := 0;
  working := 0;
  positionBuy := 0;
  positionSell := 0;
  undefine verdicts;
  verdictCount := 0;
  undefine cancels;
  cancelCount := 0;
  undefine links;
  for s : Session do linkCount[s] := 0; endfor;
  undefine drop;
  dropCount := 0;
  requests := 0;
  trades := 0;
  aliased := false;
end;

-- Client requests

ruleset s : Session; side : Side; p : Price do
  rule "new order accepted"
    requests < Requests & freeCount > 0 & Credits() & !AnyCross(side, p)
  ==>
  var h : Handle;
      m : Message;
  begin
    requests := requests + 1;
    h := TakeHandle();
    OpenOrder(h, s, side, p);
    undefine m;
    m.kind := NewOrder;
    m.session := s;
    m.token := TokenOf(h);
    PushVerdict(m);
  end;

  rule "new order crosses, resting orders cancelled"
    requests < Requests & freeCount > 0 & Credits() & AnyCross(side, p) &
    !PendingCross(side, p)
  ==>
  begin
    requests := requests + 1;
    CancelCrossing(side, p);
  end;
endruleset;

ruleset h : Handle do
  rule "cancel accepted"
    requests < Requests & Credits() & (orders[h].state = Sent | orders[h].state = Working) &
    !orders[h].replacement
  ==>
  var m : Message;
  begin
    requests := requests + 1;
    orders[h].state := CancelSent;
    orders[h].cancelOut := true;
    undefine m;
    m.kind := Cancel;
    m.session := orders[h].session;
    m.token := TokenOf(h);
    PushVerdict(m);
  end;
endruleset;

ruleset h : Handle; p : Price do
  rule "replace accepted"
    requests < Requests & freeCount > 0 & Credits() &
    (orders[h].state = Sent | orders[h].state = Working) & !orders[h].replacement &
    !AnyCross(orders[h].side, p)
  ==>
  var r : Handle;
      m : Message;
  begin
    requests := requests + 1;
    r := TakeHandle();
    OpenOrder(r, orders[h].session, orders[h].side, p);
    orders[r].replacement := true;
    orders[r].link := h;
    orders[h].state := ReplaceSent;
    orders[h].link := r;
    orders[h].replaceOut := true;
    undefine m;
    m.kind := Replace;
    m.session := orders[h].session;
    m.token := TokenOf(h);
    m.replacement := TokenOf(r);
    PushVerdict(m);
  end;

  rule "replace crosses, resting orders cancelled"
    requests < Requests & freeCount > 0 & Credits() &
    (orders[h].state = Sent | orders[h].state = Working) & !orders[h].replacement &
    AnyCross(orders[h].side, p) & !PendingCross(orders[h].side, p)
  ==>
  begin
    requests := requests + 1;
    CancelCrossing(orders[h].side, p);
  end;
endruleset;

-- Egress: verdicts first, gate cancels in the free cycles

rule "egress verdict"
  verdictCount > 0 & linkCount[verdicts[0].session] < LinkDepth
==>
begin
  cover "replace overtakes a gate cancel" verdicts[0].kind = Replace & cancelCount > 0;
  PushLink(verdicts[0]);
  PopVerdict();
end;

rule "egress gate cancel"
  verdictCount = 0 & cancelCount > 0 & linkCount[cancels[0].session] < LinkDepth
==>
begin
  PushLink(cancels[0]);
  PopCancel();
end;

-- Exchange side

ruleset s : Session; accept : boolean do
  rule "exchange takes a message"
    linkCount[s] > 0 & dropCount < DropDepth
  ==>
  var e : Event;
      m : Message;
      o : Handle;
  begin
    m := links[s][0];
    PopLink(s);
    switch m.kind
    case NewOrder:
      if accept then
        ExchangeOpen(m.token, orders[m.token.handle].side, orders[m.token.handle].price, Shares);
        Answer(Ack, m.token, Shares);
      else
        ExchangeOpen(m.token, orders[m.token.handle].side, orders[m.token.handle].price, 0);
        Answer(ExchReject, m.token, 0);
      endif;

    case Cancel, GateCancel:
      assert !CreatorInFlight(m.token) "a cancel reached the exchange before its order";
      undefine e;
      e.token := m.token;
      e.gateCancel := m.kind = GateCancel;
      if ExchangeLive(m.token) & accept then
        ExchangeClose(m.token.handle);
        e.kind := CancelAck;
        e.leaves := 0;
      else
        e.kind := CancelReject;
        if ExchangeLive(m.token) then
          e.leaves := exchange[m.token.handle].leaves;
        else
          e.leaves := 0;
        endif;
      endif;
      PushEvent(e);

    case Replace:
      o := m.token.handle;
      if ExchangeLive(m.token) & accept then
        undefine e;
        e.kind := ReplaceAck;
        e.token := m.token;
        e.token2 := m.replacement;
        e.leaves := exchange[o].leaves;
        e.firstDone := false;
        ExchangeClose(o);
        ExchangeOpen(m.replacement, orders[m.replacement.handle].side,
                     orders[m.replacement.handle].price, e.leaves);
        PushEvent(e);
      else
        Answer(ReplaceReject, m.replacement, 0);
      endif;
    endswitch;
  end;
endruleset;

ruleset h : Handle; q : 1..Shares do
  rule "exchange fills"
    trades < Trades & exchange[h].live & q <= exchange[h].leaves & dropCount < DropDepth
  ==>
  var e : Event;
  begin
    trades := trades + 1;
    exchange[h].leaves := exchange[h].leaves - q;
    undefine e;
    e.kind := Fill;
    e.token.handle := h;
    e.token.generation := exchange[h].generation;
    e.leaves := exchange[h].leaves;
    e.fill := q;
    if exchange[h].leaves = 0 then
      ExchangeClose(h);
    endif;
    PushEvent(e);
  end;
endruleset;

ruleset h : Handle do
  rule "exchange cancels on its own"
    trades < Trades & exchange[h].live & dropCount < DropDepth
  ==>
  var t : Token;
  begin
    trades := trades + 1;
    t.handle := h;
    t.generation := exchange[h].generation;
    ExchangeClose(h);
    Answer(UnsolCancel, t, 0);
  end;
endruleset;

-- Gate event operations

rule "gate applies an event"
  dropCount > 0 & drop[0].kind != ReplaceAck
==>
begin
  ApplyEvent(drop[0]);
  PopEvent();
end;

rule "gate applies replace ack on the original"
  dropCount > 0 & drop[0].kind = ReplaceAck & !drop[0].firstDone
==>
begin
  ApplyReplaceFirst(drop[0]);
  drop[0].firstDone := true;
end;

rule "gate applies replace ack on the replacement"
  dropCount > 0 & drop[0].kind = ReplaceAck & drop[0].firstDone
==>
begin
  ApplyReplaceSecond(drop[0]);
  PopEvent();
end;

-- Nothing in flight
rule "quiet"
  Quiet()
==>
begin
end;

-- Properties

function OpenNotional(side : Side) : Notional;
var n : Notional;
begin
  n := 0;
  for h : Handle do
    if Live(h) & orders[h].side = side then
      n := n + orders[h].leaves * orders[h].price;
    endif;
  endfor;
  return n;
end;

function OpenLeaves(side : Side) : OpenShares;
var n : OpenShares;
begin
  n := 0;
  for h : Handle do
    if Live(h) & orders[h].side = side then
      n := n + orders[h].leaves;
    endif;
  endfor;
  return n;
end;

function LiveCount() : Count;
var n : Count;
begin
  n := 0;
  for h : Handle do
    if Live(h) then n := n + 1; endif;
  endfor;
  return n;
end;

assume "generations do not wrap onto a token in flight"
  !aliased;

invariant "reserved exposure equals leaves times price"
  openBuy = OpenNotional(Buy) & openSell = OpenNotional(Sell);

invariant "open position equals the leaves"
  positionBuy = OpenLeaves(Buy) & positionSell = OpenLeaves(Sell);

invariant "working count and free list agree with the records"
  working = LiveCount() & freeCount + working = Handles;

invariant "cancel sent exactly while a client cancel is outstanding"
  forall h : Handle do
    Live(h) -> ((orders[h].state = CancelSent) = orders[h].cancelOut)
  endforall;

invariant "replace sent exactly while a replace is outstanding"
  forall h : Handle do
    Live(h) -> ((orders[h].state = ReplaceSent) = orders[h].replaceOut)
  endforall;

invariant "cancel pending exactly while a gate cancel is outstanding"
  forall h : Handle do
    Live(h) -> (orders[h].pending = orders[h].gateCancelOut)
  endforall;

invariant "every order live at the exchange is live at the gate with no fewer leaves"
  forall h : Handle do
    exchange[h].live ->
      (Live(h) & orders[h].generation = exchange[h].generation &
       orders[h].side = exchange[h].side & orders[h].price = exchange[h].price &
       orders[h].leaves >= exchange[h].leaves)
  endforall;

invariant "gate and exchange agree when nothing is in flight"
  Quiet() ->
    forall h : Handle do
      (Live(h) = exchange[h].live) &
      (Live(h) -> (orders[h].generation = exchange[h].generation &
                   orders[h].leaves = exchange[h].leaves &
                   orders[h].state = Working & !orders[h].replacement & !orders[h].pending))
    endforall;
