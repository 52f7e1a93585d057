-- Naturalist-HN request pipeline

const
  NumSets: 2;
  NumWays: 1;
  LinesPerSet: 2;
  NumLines: 4;
  LinesPerPage: 2;
  NumTrackers: 4;
  NumPorts: 2;
  Reserve: 1;
  SeqShare: 1;
  MaxRequests: 4;

type
  Trk: scalarset(NumTrackers);
  Port: scalarset(NumPorts);
  Line: 0..NumLines-1;
  SetIdx: 0..NumSets-1;
  Way: 0..NumWays-1;
  Page: 0..NumLines/LinesPerPage-1;
  TrkCount: 0..NumTrackers;

  -- Filter effect of a request: a caching read needs an entry, a WriteBack,
  -- Evict or WriteUnique removes it. A removal that misses stands for a
  -- ReadOnce, an active tracker without a way
  Kind: enum {Alloc, Remove};

  Stage: enum {StR, StE, StC, StD};
  Decision: enum {DecHit, DecNone, DecFree, DecVictim, DecPark};

  Op: record
    valid: boolean;
    trk: Trk;
    line: Line;
    kind: Kind;
    hit: Trk;
    dec: Decision;
    way: Way;
  end;

  TrkPhase: enum {Free, Pipe, Waiting, Woken, Parked, Active};

  Tracker: record
    phase: TrkPhase;
    line: Line;
    kind: Kind;
    cam: boolean;
    hasWay: boolean;
    way: Way;
    victim: boolean;
    seq: boolean;
    kick: boolean;
  end;

  PortPhase: enum {Idle, Pending, Retried, Granted};

  PortState: record
    phase: PortPhase;
    line: Line;
    kind: Kind;
    granted: boolean;
  end;

  Entry: record
    valid: boolean;
    line: Line;
  end;

  PickKind: enum {PickNone, PickWoken, PickPort};

var
  trk: array[Trk] of Tracker;
  waitN: array[Line] of TrkCount;
  waitQ: array[Line] of array[0..NumTrackers-1] of Trk;
  sf: array[SetIdx] of array[Way] of Entry;
  stg: array[Stage] of Op;
  port: array[Port] of PortState;
  retryN: 0..NumPorts;
  retryQ: array[0..NumPorts-1] of Port;
  grants: TrkCount;
  locked: boolean;
  lockPage: Page;
  seqLeft: 0..LinesPerPage;
  budget: 0..MaxRequests;
  idle: boolean;
  retiredBefore: boolean;

------------------------------------------------------------------------------
-- Address map

function SetOf(l: Line): SetIdx;
begin
  return l % NumSets;
end;

function PageOf(l: Line): Page;
begin
  return l / LinesPerPage;
end;

function OnLockedPage(l: Line): boolean;
begin
  return locked & PageOf(l) = lockPage;
end;

------------------------------------------------------------------------------
-- Tracker supply

function FreeCount(): TrkCount;
var n: TrkCount;
begin
  n := 0;
  for t: Trk do
    if trk[t].phase = Free then
      n := n + 1;
    end;
  end;
  return n;
end;

function SeqActive(): TrkCount;
var n: TrkCount;
begin
  n := 0;
  for t: Trk do
    if trk[t].phase = Active & trk[t].seq then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Trackers the sequencer still claims ahead of grants and new requests
function SeqNeed(): TrkCount;
var n: TrkCount;
begin
  if !locked then
    return 0;
  end;
  n := SeqShare - SeqActive();
  if seqLeft < n then
    n := seqLeft;
  end;
  return n;
end;

function NewAllowed(): boolean;
begin
  return retryN = 0 & FreeCount() > Reserve + SeqNeed() + grants;
end;

function TakeFree(): Trk;
begin
  for t: Trk do
    if trk[t].phase = Free then
      return t;
    end;
  end;
  error "no free tracker";
end;

procedure Release(t: Trk);
begin
  undefine trk[t];
  trk[t].phase := Free;
end;

------------------------------------------------------------------------------
-- Line CAM

function CamHolder(l: Line): Trk;
begin
  for t: Trk do
    if trk[t].phase != Free & trk[t].cam then
      if trk[t].line = l then
        return t;
      end;
    end;
  end;
  error "no CAM holder";
end;

function HasHolder(l: Line): boolean;
begin
  for t: Trk do
    if trk[t].phase != Free & trk[t].cam then
      if trk[t].line = l then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Busy-way mask for an operation, which may reuse the way of its own tracker
function WayBusyFor(s: SetIdx; w: Way; self: Trk): boolean;
begin
  for t: Trk do
    if t != self & trk[t].phase != Free & trk[t].hasWay then
      if SetOf(trk[t].line) = s & trk[t].way = w then
        return true;
      end;
    end;
  end;
  return false;
end;

function WayBusy(s: SetIdx; w: Way): boolean;
begin
  for t: Trk do
    if trk[t].phase != Free & trk[t].hasWay then
      if SetOf(trk[t].line) = s & trk[t].way = w then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A tracker on the locked page waits for its counter until the unlock
function CanRetire(t: Trk): boolean;
begin
  if trk[t].phase != Active then
    return false;
  end;
  if trk[t].seq then
    return true;
  end;
  return !OnLockedPage(trk[t].line);
end;

------------------------------------------------------------------------------
-- Stage A

function SetInFlight(s: SetIdx): boolean;
begin
  for g: Stage do
    if stg[g].valid then
      if SetOf(stg[g].line) = s then
        return true;
      end;
    end;
  end;
  return false;
end;

function WokenReady(t: Trk): boolean;
begin
  return (trk[t].phase = Woken | (trk[t].phase = Parked & trk[t].kick)) &
         !SetInFlight(SetOf(trk[t].line));
end;

function PortReady(p: Port): boolean;
begin
  return port[p].phase = Pending & !SetInFlight(SetOf(port[p].line)) &
         ((port[p].granted & grants > 0) | (!port[p].granted & NewAllowed()));
end;

function AnyWokenReady(): boolean;
begin
  for t: Trk do
    if WokenReady(t) then
      return true;
    end;
  end;
  return false;
end;

function AnyPortReady(): boolean;
begin
  for p: Port do
    if PortReady(p) then
      return true;
    end;
  end;
  return false;
end;

-- A write in D and a read in R of one bank stall R and A; both sets share
-- one bank at this size
function DWrites(): boolean;
begin
  return stg[StD].valid & (stg[StD].kind = Alloc | stg[StD].dec = DecHit);
end;

function Stalled(): boolean;
begin
  return DWrites() & stg[StR].valid;
end;

------------------------------------------------------------------------------
-- Stage C

procedure Choose(var o: Op);
var s: SetIdx;
    done: boolean;
begin
  s := SetOf(o.line);
  undefine o.way;
  for w: Way do
    if sf[s][w].valid then
      if sf[s][w].line = o.line then
        o.dec := DecHit;
        o.way := w;
        return;
      end;
    end;
  end;
  if o.kind != Alloc then
    o.dec := DecNone;
    return;
  end;
  for w: Way do
    if !sf[s][w].valid & !WayBusyFor(s, w, o.trk) then
      o.dec := DecFree;
      o.way := w;
      return;
    end;
  end;
  for w: Way do
    if sf[s][w].valid & !WayBusy(s, w) then
      if !OnLockedPage(sf[s][w].line) then
        o.dec := DecVictim;
        o.way := w;
        return;
      end;
    end;
  end;
  o.dec := DecPark;
end;

------------------------------------------------------------------------------
-- Stage D

procedure WaitPush(l: Line; t: Trk);
begin
  assert waitN[l] < NumTrackers "wait list overflow";
  waitQ[l][waitN[l]] := t;
  waitN[l] := waitN[l] + 1;
  trk[t].phase := Waiting;
  trk[t].cam := false;
end;

-- C took its busy-way mask a cycle earlier, so a retirement in that cycle
-- wakes the parked request too. A woken waiter keeps its CAM entry and way
-- while parked, so that its line's waiters stay behind it
procedure Park(t: Trk; holder: boolean);
begin
  trk[t].phase := Parked;
  trk[t].kick := retiredBefore;
  if !holder then
    trk[t].cam := false;
    trk[t].hasWay := false;
    undefine trk[t].way;
  end;
end;

procedure Activate(t: Trk);
begin
  trk[t].phase := Active;
  trk[t].cam := true;
end;

procedure Decide(o: Op; freeAtStart: TrkCount);
var q: Trk;
    s: SetIdx;
    v: Trk;
    vl: Line;
    holder: boolean;
begin
  q := o.trk;
  s := SetOf(o.line);
  holder := trk[q].cam;

  -- A hit on another tracker joins that line's wait list
  if !isundefined(o.hit) then
    if o.hit != q then
      assert trk[o.hit].cam & trk[o.hit].line = o.line "wait list of a tracker that is not active";
      WaitPush(o.line, q);
      return;
    end;
  end;

  switch o.dec
  case DecHit:
    if trk[q].hasWay then
      assert trk[q].way = o.way "inherited way differs from the hit way";
    end;
    trk[q].hasWay := true;
    trk[q].way := o.way;
    if o.kind = Remove then
      undefine sf[s][o.way];
      sf[s][o.way].valid := false;
    end;
    Activate(q);
  case DecNone:
    Activate(q);
  case DecFree:
    assert !sf[s][o.way].valid & !WayBusyFor(s, o.way, q) "free way taken";
    sf[s][o.way].valid := true;
    sf[s][o.way].line := o.line;
    trk[q].hasWay := true;
    trk[q].way := o.way;
    Activate(q);
  case DecVictim:
    if freeAtStart > grants then
      vl := sf[s][o.way].line;
      assert !HasHolder(vl) "victim line has an active tracker";
      v := TakeFree();
      undefine trk[v];
      trk[v].line := vl;
      trk[v].kind := Remove;
      trk[v].victim := true;
      trk[v].seq := false;
      trk[v].hasWay := false;
      Activate(v);
      sf[s][o.way].line := o.line;
      trk[q].hasWay := true;
      trk[q].way := o.way;
      Activate(q);
    else
      Park(q, holder);
    end;
  case DecPark:
    Park(q, holder);
  end;
end;

------------------------------------------------------------------------------
-- Start state

startstate
begin
  for t: Trk do
    Release(t);
  end;
  for l: Line do
    waitN[l] := 0;
  end;
  undefine waitQ;
  for s: SetIdx do
    for w: Way do
      undefine sf[s][w];
      sf[s][w].valid := false;
    end;
  end;
  for g: Stage do
    undefine stg[g];
    stg[g].valid := false;
  end;
  for p: Port do
    undefine port[p];
    port[p].phase := Idle;
  end;
  retryN := 0;
  undefine retryQ;
  grants := 0;
  locked := false;
  undefine lockPage;
  seqLeft := 0;
  budget := MaxRequests;
  idle := false;
  retiredBefore := false;
end;

------------------------------------------------------------------------------
-- Agents and the tracker supply

ruleset p: Port; l: Line; k: Kind do

  -- Present a new request
  rule "port presents request"
    port[p].phase = Idle & budget > 0
  ==>
  begin
    budget := budget - 1;
    port[p].phase := Pending;
    port[p].line := l;
    port[p].kind := k;
    port[p].granted := false;
  end;

  -- Send a retried request again with its grant
  rule "port resends with grant"
    port[p].phase = Granted
  ==>
  begin
    port[p].phase := Pending;
    port[p].line := l;
    port[p].kind := k;
    port[p].granted := true;
  end;

end;

ruleset p: Port do

  -- Answer Retry at the port when no tracker can be given
  rule "port answers Retry"
    port[p].phase = Pending & !port[p].granted & !NewAllowed()
  ==>
  begin
    undefine port[p];
    port[p].phase := Retried;
    retryQ[retryN] := p;
    retryN := retryN + 1;
  end;

  -- Reserve a tracker for the head of the retry queue
  rule "supply grants credit"
    retryN > 0 & retryQ[0] = p & FreeCount() > Reserve + SeqNeed() + grants
  ==>
  begin
    for i: 0..NumPorts-2 do
      if i + 1 < retryN then
        retryQ[i] := retryQ[i + 1];
      end;
    end;
    retryN := retryN - 1;
    undefine retryQ[retryN];
    grants := grants + 1;
    port[p].phase := Granted;
  end;

end;

------------------------------------------------------------------------------
-- Counters and the page lock

ruleset t: Trk do

  -- Lock the page of an active write whose minor counter overflows
  rule "page locks"
    !locked & trk[t].phase = Active & !trk[t].seq & !trk[t].victim
  ==>
  begin
    locked := true;
    lockPage := PageOf(trk[t].line);
    seqLeft := LinesPerPage - 1;
  end;

end;

-- Give the sequencer a tracker
rule "sequencer takes tracker"
  locked & seqLeft > 0 & SeqActive() < SeqShare & FreeCount() > grants
==>
var t: Trk;
begin
  t := TakeFree();
  undefine trk[t];
  trk[t].phase := Active;
  trk[t].seq := true;
  trk[t].victim := false;
  trk[t].cam := false;
  trk[t].hasWay := false;
  seqLeft := seqLeft - 1;
end;

rule "page unlocks"
  locked & seqLeft = 0 & SeqActive() = 0
==>
begin
  locked := false;
  undefine lockPage;
end;

------------------------------------------------------------------------------
-- One clock cycle

procedure Clock(doRetire: boolean; var rt: Trk; pick: PickKind; var pt: Trk; var pp: Port);
var h: Trk;
    l: Line;
    stalled: boolean;
    freeAtStart: TrkCount;
    o: Op;
    t: Trk;
begin
  stalled := Stalled();
  freeAtStart := FreeCount();
  undefine h;

  -- Pop the head waiter of a retiring active tracker
  if doRetire then
    if trk[rt].cam then
      l := trk[rt].line;
      if waitN[l] > 0 then
        h := waitQ[l][0];
        for i: 0..NumTrackers-2 do
          if i + 1 < waitN[l] then
            waitQ[l][i] := waitQ[l][i + 1];
          end;
        end;
        waitN[l] := waitN[l] - 1;
        undefine waitQ[l][waitN[l]];
      end;
    end;
  end;

  -- Compare the operation in R with the CAM
  if stg[StR].valid & !stalled then
    if HasHolder(stg[StR].line) then
      stg[StR].hit := CamHolder(stg[StR].line);
    else
      undefine stg[StR].hit;
    end;
  end;

  -- Move every carried hit on the retiring tracker
  if doRetire then
    for g: Stage do
      if stg[g].valid & !isundefined(stg[g].hit) then
        if stg[g].hit = rt then
          if isundefined(h) then
            undefine stg[g].hit;
          else
            stg[g].hit := h;
          end;
        end;
      end;
    end;
  end;

  -- Choose the way of the operation in C
  if stg[StC].valid then
    Choose(stg[StC]);
  end;

  -- Hand the CAM entry and the way to the head waiter
  if doRetire & !isundefined(h) then
    trk[h].cam := true;
    trk[h].phase := Woken;
    trk[h].hasWay := trk[rt].hasWay;
    if trk[rt].hasWay then
      trk[h].way := trk[rt].way;
    end;
  end;
  if doRetire then
    trk[rt].cam := false;
    trk[rt].hasWay := false;
    undefine trk[rt].way;
  end;

  -- Decide the operation in D
  if stg[StD].valid then
    Decide(stg[StD], freeAtStart);
  end;

  -- Free the retiring tracker and wake the parked ones
  retiredBefore := doRetire;
  if doRetire then
    Release(rt);
    for u: Trk do
      if trk[u].phase = Parked then
        trk[u].kick := true;
      end;
    end;
  end;

  -- Advance the stages
  stg[StD] := stg[StC];
  stg[StC] := stg[StE];
  if stalled then
    undefine stg[StE];
    stg[StE].valid := false;
  else
    stg[StE] := stg[StR];
    undefine o;
    o.valid := false;
    switch pick
    case PickWoken:
      trk[pt].phase := Pipe;
      o.valid := true;
      o.trk := pt;
      o.line := trk[pt].line;
      o.kind := trk[pt].kind;
    case PickPort:
      t := TakeFree();
      undefine trk[t];
      trk[t].phase := Pipe;
      trk[t].line := port[pp].line;
      trk[t].kind := port[pp].kind;
      trk[t].cam := false;
      trk[t].hasWay := false;
      trk[t].victim := false;
      trk[t].seq := false;
      if port[pp].granted then
        grants := grants - 1;
      end;
      undefine port[pp];
      port[pp].phase := Idle;
      o.valid := true;
      o.trk := t;
      o.line := trk[t].line;
      o.kind := trk[t].kind;
    else
    end;
    stg[StR] := o;
  end;
end;

function PickOk(pick: PickKind): boolean;
begin
  if Stalled() then
    return pick = PickNone;
  end;
  switch pick
  case PickNone:
    return !AnyWokenReady() & !AnyPortReady();
  case PickPort:
    return !AnyWokenReady();
  else
    return true;
  end;
end;

ruleset rt: Trk do
  rule "clock with a retirement"
    CanRetire(rt) & PickOk(PickNone)
  ==>
  var pt: Trk;
      pp: Port;
  begin
    Clock(true, rt, PickNone, pt, pp);
  end;
end;

rule "clock"
  PickOk(PickNone)
==>
var rt: Trk;
    pt: Trk;
    pp: Port;
begin
  Clock(false, rt, PickNone, pt, pp);
end;

ruleset pt: Trk do
  rule "clock picking a woken waiter"
    !Stalled() & WokenReady(pt)
  ==>
  var rt: Trk;
      pp: Port;
  begin
    Clock(false, rt, PickWoken, pt, pp);
  end;

  ruleset rt: Trk do
    rule "clock picking a woken waiter with a retirement"
      CanRetire(rt) & !Stalled() & WokenReady(pt)
    ==>
    var pp: Port;
    begin
      Clock(true, rt, PickWoken, pt, pp);
    end;
  end;
end;

ruleset pp: Port do
  rule "clock picking a port"
    !Stalled() & PickOk(PickPort) & PortReady(pp)
  ==>
  var rt: Trk;
      pt: Trk;
  begin
    Clock(false, rt, PickPort, pt, pp);
  end;

  ruleset rt: Trk do
    rule "clock picking a port with a retirement"
      CanRetire(rt) & !Stalled() & PickOk(PickPort) & PortReady(pp)
    ==>
    var pt: Trk;
    begin
      Clock(true, rt, PickPort, pt, pp);
    end;
  end;
end;

function Quiescent(): boolean;
begin
  return !locked & retryN = 0 & grants = 0 &
    forall t: Trk do trk[t].phase = Free end &
    forall g: Stage do !stg[g].valid end &
    forall p: Port do port[p].phase = Idle end;
end;

-- Let the end of a run step, so that the deadlock check flags a state that
-- has work outstanding but only clock cycles that change nothing
rule "pipeline idles"
  budget = 0 & Quiescent()
==>
begin
  idle := !idle;
end;

------------------------------------------------------------------------------
-- Properties

invariant "one active tracker per line"
  forall t: Trk do
    forall u: Trk do
      (t != u & trk[t].phase != Free & trk[u].phase != Free) ->
        !(trk[t].cam & trk[u].cam & trk[t].line = trk[u].line)
    end
  end;

invariant "two trackers never hold one way"
  forall t: Trk do
    forall u: Trk do
      (t != u & trk[t].phase != Free & trk[u].phase != Free) ->
        !(trk[t].hasWay & trk[u].hasWay & SetOf(trk[t].line) = SetOf(trk[u].line) &
          trk[t].way = trk[u].way)
    end
  end;

invariant "the CAM never misses a line in flight"
  forall g: Stage do
    (stg[g].valid & g != StR) ->
      (HasHolder(stg[g].line) ->
         (!isundefined(stg[g].hit) & stg[g].hit = CamHolder(stg[g].line))) &
      (!HasHolder(stg[g].line) -> isundefined(stg[g].hit))
  end;

invariant "every waiter waits behind an active tracker"
  forall t: Trk do
    trk[t].phase = Waiting ->
      (HasHolder(trk[t].line) &
       exists i: 0..NumTrackers-1 do i < waitN[trk[t].line] & waitQ[trk[t].line][i] = t end)
  end;

invariant "one filter entry per line"
  forall s: SetIdx do
    forall v: Way do
      forall w: Way do
        (v != w & sf[s][v].valid & sf[s][w].valid) -> sf[s][v].line != sf[s][w].line
      end
    end
  end;

