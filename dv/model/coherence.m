-- Naturalist-HN coherence messages

const
  NumCores: 3;
  MaxInFlight: 2;
  MaxRequests: 5;
  MaxTimeouts: 0;
  MaxMutes: 0;
  Recovery: false;
  LostEntries: false;
  MaxInits: 0;

  -- Budgets of a second start state, searched in the same run unless
  -- SecondRequests is zero
  SecondRequests: 0;
  SecondTimeouts: 0;
  SecondMutes: 0;
  SecondInits: 0;

  NumLines: 2;
  NumTrackers: 3;
  Reserve: 1;
  FilterWays: 1;
  TableSize: 1;
  ChanDepth: 3;
  SnpCredits: 1;
  RetryDepth: 6;

  -- Cover points that a run must reach
  CoverTimeouts: false;
  CoverLate: false;
  CoverInit: false;
  CoverRecovery: false;

type
  Core: scalarset(NumCores);
  Line: scalarset(NumLines);
  Trk: scalarset(NumTrackers);
  -- Ways of the set, then the slots of the poisoned-line table
  Way: 0..FilterWays+TableSize-1;
  Slot: 0..ChanDepth-1;
  Fill: 0..ChanDepth;
  TrkCount: 0..NumTrackers;

  -- A tracker keeps at most one abandoned generation per core, so one more
  -- value than cores always leaves a free one
  Gen: 0..NumCores;

  CacheState: enum {I, S, E, M};

  ReqOp: enum {
    ReadShared, ReadUnique, CleanUnique, ReadOnce, WriteUnique, WriteBack, Evict
  };

  MsgOp: enum {
    Request,
    SnpShared, SnpUnique, SnpOnce, SnpInvalidate, SnpCleanInvalid, SnpFlushAll,
    Comp, WriteGo, Retry, CreditGrant,
    CompData,
    SnpResp, CompAck, FlushDone,
    WriteData, SnpData
  };

  -- Fields that a message kind does not use stay undefined
  Msg: record
    op: MsgOp;
    req: ReqOp;
    line: Line;
    trk: Trk;
    gen: Gen;
    granted: boolean;
    state: CacheState;
    dirty: boolean;
    fwd: boolean;
    poison: boolean;
    valid: boolean;
    fresh: boolean;
    late: boolean;
  end;

  Chan: record
    n: Fill;
    q: array[Slot] of Msg;
  end;

  ReqPhase: enum {Sent, Retried, WaitComp};
  WbState: enum {WbDirty, WbTaken};

  CoreLine: record
    state: CacheState;
    fresh: boolean;
    busy: boolean;
    op: ReqOp;
    phase: ReqPhase;
    wb: WbState;
    wbFresh: boolean;
  end;

  Entry: record
    valid: boolean;
    line: Line;
    unique: boolean;
    pres: array[Core] of boolean;
  end;

  TrkPhase: enum {Free, Waiting, Ready, Parked, Suspended, Busy};

  Tracker: record
    phase: TrkPhase;
    victim: boolean;
    flush: boolean;
    core: Core;
    line: Line;
    op: ReqOp;
    kick: boolean;
    hasWay: boolean;
    way: Way;
    pend: array[Core] of boolean;
    owner: Core;
    ownerSent: boolean;
    dataIn: boolean;
    dataFresh: boolean;
    fwd: boolean;
    replied: boolean;
    ack: boolean;
    wdata: boolean;
    poison: boolean;
    before: Entry;
    repair: boolean;
    silent: array[Core] of boolean;
    bypass: boolean;
    unlist: boolean;
    gen: Gen;
    sop: MsgOp;
    purge: boolean;
    refused: boolean;
    dropData: boolean;
    heldUnique: boolean;
  end;

  -- An abandoned snoop whose answers a core still owes: its generation, its
  -- line, and whether the SnpResp and the SnpData are still owed
  Kept: record
    valid: boolean;
    gen: Gen;
    line: Line;
    resp: boolean;
    data: boolean;
  end;

  InitPhase: enum {InitIdle, InitWait, InitPurge};

  -- Why a core was fenced, kept for the cover points
  FenceCause: enum {Trusted, ByFlush, ByInit, ByTable, BySecond};

  HomeMode: enum {Normal, Drain, Flush};

var
  cache: array[Core] of array[Line] of CoreLine;
  coreGrants: array[Core] of TrkCount;
  coreFlush: array[Core] of boolean;
  reqCh: array[Core] of Chan;
  snpCh: array[Core] of Chan;
  hrspCh: array[Core] of Chan;
  hdatCh: array[Core] of Chan;
  arspCh: array[Core] of Chan;
  adatCh: array[Core] of Chan;
  mem: array[Line] of boolean;
  poisoned: array[Line] of boolean;
  sf: array[Way] of Entry;
  setPoison: boolean;
  trk: array[Trk] of Tracker;
  cam: array[Line] of Trk;
  waitN: array[Line] of TrkCount;
  waitQ: array[Line] of array[0..NumTrackers-1] of Trk;
  retryN: 0..RetryDepth;
  retryQ: array[0..RetryDepth-1] of Core;
  grantsOut: TrkCount;
  mode: HomeMode;
  flushWait: array[Core] of boolean;
  timeoutsLeft: 0..MaxTimeouts+SecondTimeouts;
  kept: array[Trk] of array[Core] of Kept;
  fence: array[Core] of FenceCause;
  mute: array[Core] of boolean;
  mutesLeft: 0..MaxMutes+SecondMutes;
  locked: array[Line] of boolean;
  initPhase: InitPhase;
  initLine: Line;
  initsLeft: 0..MaxInits+SecondInits;
  idle: boolean;
  budget: 0..MaxRequests+SecondRequests;

------------------------------------------------------------------------------
-- Channels

procedure Push(var ch: Chan; m: Msg);
begin
  assert ch.n < ChanDepth "channel overflow";
  ch.q[ch.n] := m;
  ch.n := ch.n + 1;
end;

procedure Pop(var ch: Chan);
begin
  for i: 0..ChanDepth-2 do
    if i + 1 < ch.n then
      ch.q[i] := ch.q[i + 1];
    end;
  end;
  ch.n := ch.n - 1;
  undefine ch.q[ch.n];
end;

function Room(ch: Chan): boolean;
begin
  return ch.n < ChanDepth;
end;

-- Stage D waits while a snoop queue is full. The first SnpCredits snoops of
-- a queue have their credits and are on the link, the rest wait
function SnoopRoom(): boolean;
begin
  for c: Core do
    if !Room(snpCh[c]) then
      return false;
    end;
  end;
  return true;
end;

------------------------------------------------------------------------------
-- Data freshness

-- Write memory. Nothing reads a poisoned line's memory, so it is left
-- undefined until a WriteBack clears the poison
procedure SetMem(l: Line; v: boolean);
begin
  if poisoned[l] then
    undefine mem[l];
  else
    mem[l] := v;
  end;
end;

-- Mark every copy of a line stale, ahead of a new write
procedure StaleAll(l: Line);
begin
  SetMem(l, false);
  for c: Core do
    if cache[c][l].state != I then
      cache[c][l].fresh := false;
    end;
    if cache[c][l].busy & cache[c][l].op = WriteBack & cache[c][l].wb = WbDirty then
      cache[c][l].wbFresh := false;
    end;
    for i: Slot do
      if i < hdatCh[c].n & hdatCh[c].q[i].line = l & !isundefined(hdatCh[c].q[i].fresh) then
        hdatCh[c].q[i].fresh := false;
      end;
      if i < adatCh[c].n & adatCh[c].q[i].line = l & !isundefined(adatCh[c].q[i].fresh) then
        adatCh[c].q[i].fresh := false;
      end;
    end;
  end;
  for t: Trk do
    if trk[t].phase = Busy & trk[t].line = l & !isundefined(trk[t].dataIn) then
      if trk[t].dataIn then
        trk[t].dataFresh := false;
      end;
    end;
  end;
end;

------------------------------------------------------------------------------
-- Snoop filter

function InSet(w: Way): boolean;
begin
  return w < FilterWays;
end;

function Lookup(l: Line): boolean;
begin
  for w: Way do
    if sf[w].valid & sf[w].line = l then
      return true;
    end;
  end;
  return false;
end;

function WayOf(l: Line): Way;
begin
  for w: Way do
    if sf[w].valid & sf[w].line = l then
      return w;
    end;
  end;
  error "no entry";
end;

function WayBusy(w: Way): boolean;
begin
  for t: Trk do
    if trk[t].phase != Free & trk[t].hasWay & trk[t].way = w then
      return true;
    end;
  end;
  return false;
end;

-- A tracker may reuse the way it holds itself
function WayBusyFor(w: Way; t: Trk): boolean;
begin
  for u: Trk do
    if u != t & trk[u].phase != Free & trk[u].hasWay & trk[u].way = w then
      return true;
    end;
  end;
  return false;
end;

procedure ClearEntry(w: Way);
begin
  undefine sf[w];
  sf[w].valid := false;
end;

function PresEmpty(w: Way): boolean;
begin
  for c: Core do
    if sf[w].pres[c] then
      return false;
    end;
  end;
  return true;
end;

function Initializing(l: Line): boolean;
begin
  return initPhase != InitIdle & initLine = l;
end;

-- Lines in the poisoned-line table: slots that list cores, and marks of
-- lines without an entry. A locked or initializing region keeps no mark
function TableCount(): 0..NumLines+TableSize;
var n: 0..NumLines+TableSize;
begin
  n := 0;
  for w: Way do
    if !InSet(w) & sf[w].valid then
      n := n + 1;
    end;
  end;
  for l: Line do
    if poisoned[l] & !locked[l] & !Initializing(l) & !Lookup(l) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- A line that cannot enter a full table locks its region
procedure TableCheck(l: Line);
begin
  if TableCount() > TableSize then
    locked[l] := true;
  end;
end;

procedure MarkPoison(l: Line);
begin
  if locked[l] | Initializing(l) then
    return;
  end;
  poisoned[l] := true;
  undefine mem[l];
  TableCheck(l);
end;

procedure RemoveEntry(w: Way);
var l: Line;
begin
  l := sf[w].line;
  ClearEntry(w);
  TableCheck(l);
end;

-- Write the set's poison flag, which lies outside the entries' code words:
-- the OR of the poison flags of the set's valid entries. During recovery an
-- uncorrectable entry stays in its way, so the earlier value is kept too.
-- Only a clear that loses an entry reads the flag, so it stays undefined
-- in runs without LostEntries
procedure WriteSet();
var flagged: boolean;
begin
  if !LostEntries then
    return;
  end;
  flagged := exists w: Way do InSet(w) & sf[w].valid & poisoned[sf[w].line] end;
  setPoison := flagged | (mode != Normal & setPoison);
end;

-- Drop the fenced cores of an entry as cores that lost the line without
-- answering. A fenced Unique holder may have held dirty data
procedure Scrub(w: Way);
var l: Line;
    lost: boolean;
begin
  l := sf[w].line;
  lost := false;
  for c: Core do
    if (fence[c] != Trusted) & sf[w].pres[c] then
      sf[w].pres[c] := false;
      if sf[w].unique then
        lost := true;
      end;
    end;
  end;
  if lost then
    MarkPoison(l);
  end;
  if PresEmpty(w) then
    RemoveEntry(w);
  end;
end;

------------------------------------------------------------------------------
-- Messages from the home node

-- Queue a snoop. A fenced core is never snooped, and its snoop counts as
-- unanswered at the timeout
procedure SendSnoop(c: Core; op: MsgOp; t: Trk; l: Line);
var m: Msg;
begin
  trk[t].sop := op;
  if fence[c] != Trusted then
    return;
  end;
  undefine m;
  m.op := op;
  m.trk := t;
  m.gen := trk[t].gen;
  m.line := l;
  m.late := false;
  Push(snpCh[c], m);
end;

procedure SendComp(c: Core; l: Line; t: Trk; st: CacheState; err: boolean);
var m: Msg;
begin
  undefine m;
  m.op := Comp;
  m.line := l;
  m.trk := t;
  m.state := st;
  m.poison := err;
  Push(hrspCh[c], m);
end;

procedure SendWriteGo(c: Core; l: Line; t: Trk);
var m: Msg;
begin
  undefine m;
  m.op := WriteGo;
  m.line := l;
  m.trk := t;
  Push(hrspCh[c], m);
end;

procedure SendRetry(c: Core; l: Line);
var m: Msg;
begin
  undefine m;
  m.op := Retry;
  m.line := l;
  Push(hrspCh[c], m);
end;

procedure SendGrant(c: Core);
var m: Msg;
begin
  undefine m;
  m.op := CreditGrant;
  Push(hrspCh[c], m);
end;

-- Send CompData, checking a ReadOnce result where it is taken
procedure SendData(t: Trk; st: CacheState; poison: boolean; fresh: boolean);
var m: Msg;
begin
  undefine m;
  m.op := CompData;
  m.line := trk[t].line;
  m.trk := t;
  m.state := st;
  m.poison := poison;
  if trk[t].op = ReadOnce then
    assert poison | fresh "ReadOnce returns stale data";
  else
    m.fresh := fresh;
  end;
  Push(hdatCh[trk[t].core], m);
  trk[t].replied := true;

  trk[t].unlist := poison & trk[t].op != ReadOnce & !trk[t].heldUnique;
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

function TakeFree(): Trk;
begin
  for t: Trk do
    if trk[t].phase = Free then
      return t;
    end;
  end;
  error "no free tracker";
end;

-- Skip every generation the tracker keeps for a core. The lowest free value
-- stands for the hardware's next one, since only equality is compared
function NewGen(t: Trk): Gen;
begin
  for g: Gen do
    if forall c: Core do !(kept[t][c].valid & kept[t][c].gen = g) end then
      return g;
    end;
  end;
  error "no free generation";
end;

procedure Release(t: Trk);
begin
  undefine trk[t];
  trk[t].phase := Free;
end;

procedure RetryPush(c: Core);
begin
  assert retryN < RetryDepth "retry queue overflow";
  retryQ[retryN] := c;
  retryN := retryN + 1;
end;

------------------------------------------------------------------------------
-- Line CAM and wait lists

procedure WaitPush(l: Line; t: Trk);
begin
  assert waitN[l] < NumTrackers "wait list overflow";
  waitQ[l][waitN[l]] := t;
  waitN[l] := waitN[l] + 1;
  trk[t].phase := Waiting;
end;

-- Retire an active tracker, hand its CAM entry and way to the head waiter
procedure Retire(t: Trk);
var l: Line;
    h: Trk;
begin
  l := trk[t].line;
  if trk[t].bypass then
    Release(t);
    return;
  end;
  assert cam[l] = t "retiring tracker is not in the CAM";
  if waitN[l] > 0 then
    h := waitQ[l][0];
    for i: 0..NumTrackers-2 do
      if i + 1 < waitN[l] then
        waitQ[l][i] := waitQ[l][i + 1];
      end;
    end;
    waitN[l] := waitN[l] - 1;
    undefine waitQ[l][waitN[l]];
    cam[l] := h;
    trk[h].phase := Ready;
    trk[h].hasWay := trk[t].hasWay;
    if trk[t].hasWay then
      trk[h].way := trk[t].way;
    end;
  else
    undefine cam[l];
  end;
  Release(t);
  for p: Trk do
    if trk[p].phase = Parked then
      trk[p].kick := true;
    end;
  end;
end;

------------------------------------------------------------------------------
-- Tracker progress

function SnoopsDone(t: Trk): boolean;
begin
  for c: Core do
    if trk[t].pend[c] then
      return false;
    end;
  end;
  return !(trk[t].ownerSent & !trk[t].dataIn);
end;

-- The requester was the line's Unique holder at the decision and still
-- owes the SnpResp of an abandoned snoop of the line. Its own read can
-- overtake that SnpResp, so memory may be older than its last store
function OwesOwnLine(t: Trk): boolean;
begin
  return trk[t].heldUnique &
    exists u: Trk do
      kept[u][trk[t].core].valid & kept[u][trk[t].core].line = trk[t].line &
      kept[u][trk[t].core].resp
    end;
end;

-- Read memory into the tracker's slot. A read owed to its own requester
-- gets poison and leaves the requester listed
procedure ReadMem(t: Trk);
begin
  trk[t].dataIn := true;
  if OwesOwnLine(t) then
    trk[t].poison := true;
    trk[t].dataFresh := false;
    return;
  end;
  trk[t].heldUnique := false;
  if poisoned[trk[t].line] then
    trk[t].poison := true;
    trk[t].dataFresh := false;
  else
    trk[t].dataFresh := mem[trk[t].line];
  end;
end;

-- Send what is ready and retire when nothing is left
procedure Advance(t: Trk);
var l: Line;
    base: boolean;
begin
  l := trk[t].line;
  if !SnoopsDone(t) then
    return;
  end;

  -- Replies that wait for every snoop response
  if !trk[t].replied & !trk[t].victim then
    switch trk[t].op
    case ReadShared, ReadUnique, ReadOnce:
      if !trk[t].dataIn then
        ReadMem(t);
      end;
      if trk[t].op = ReadShared then
        SendData(t, S, trk[t].poison, trk[t].dataFresh);
      elsif trk[t].op = ReadUnique then
        SendData(t, E, trk[t].poison, trk[t].dataFresh);
      else
        SendData(t, I, trk[t].poison, trk[t].dataFresh);
      end;
      if trk[t].op != ReadOnce then
        trk[t].ack := true;
      end;
    case CleanUnique:
      SendComp(trk[t].core, l, t, E, false);
      trk[t].replied := true;
      trk[t].ack := true;
    case WriteUnique:
      if trk[t].wdata then
        return;
      end;
      -- Merge the partial write over the current line. A write whose snoop
      -- timed out is dropped and answered with an error Comp, and so is one
      -- whose memory read is owed to its requester, which marks the line
      -- because the entry is already removed
      if !trk[t].poison & !trk[t].dataIn & OwesOwnLine(t) then
        trk[t].poison := true;
        MarkPoison(l);
      end;
      if !trk[t].poison then
        if trk[t].dataIn then
          base := trk[t].dataFresh;
        else
          base := !poisoned[l] & mem[l];
        end;
        StaleAll(l);
        SetMem(l, base);
      end;
      SendComp(trk[t].core, l, t, I, trk[t].poison);
      trk[t].replied := true;
    else
      error "tracker has no reply to send";
    end;
  end;

  -- Drop what is no longer read, so that equal states meet
  if trk[t].ack | trk[t].wdata | trk[t].repair then
    if !trk[t].repair then
      undefine trk[t].before;
    end;
    undefine trk[t].owner;
    undefine trk[t].fwd;
    trk[t].ownerSent := false;
    if trk[t].replied then
      undefine trk[t].dataIn;
      undefine trk[t].dataFresh;
      undefine trk[t].poison;
      undefine trk[t].heldUnique;
    end;
    return;
  end;
  Retire(t);
end;

------------------------------------------------------------------------------
-- Decision

procedure Suspend(t: Trk);
begin
  trk[t].phase := Suspended;
end;

procedure FlushServe(t: Trk);
begin
  trk[t].phase := Busy;
  if isundefined(trk[t].bypass) then
    trk[t].bypass := false;
  end;
  trk[t].repair := false;
  trk[t].victim := false;
  trk[t].ownerSent := false;
  trk[t].dataIn := false;
  trk[t].ack := false;
  trk[t].wdata := false;
  for c: Core do
    trk[t].pend[c] := false;
  end;
  trk[t].flush := true;
  trk[t].replied := true;
  trk[t].refused := false;
  trk[t].dropData := (fence[trk[t].core] != Trusted);
  trk[t].purge := false;
  if trk[t].op = WriteBack then
    SendWriteGo(trk[t].core, trk[t].line, t);
    trk[t].wdata := true;
  else
    SendComp(trk[t].core, trk[t].line, t, I, false);
    Retire(t);
  end;
end;

procedure StartRecovery();
begin
  mode := Drain;
end;

function TableFree(): boolean;
begin
  for w: Way do
    if !InSet(w) & !sf[w].valid & !WayBusy(w) then
      return true;
    end;
  end;
  return false;
end;

-- Put a timed-out victim's line into the poisoned-line table
procedure TableAlloc(t: Trk);
begin
  for w: Way do
    if !InSet(w) & !sf[w].valid & !WayBusy(w) then
      undefine sf[w];
      sf[w].valid := true;
      sf[w].line := trk[t].line;
      sf[w].unique := false;
      for c: Core do
        sf[w].pres[c] := false;
      end;
      trk[t].hasWay := true;
      trk[t].way := w;
      return;
    end;
  end;
  error "poisoned-line table full";
end;

-- Give a caching miss a way: a free one, or a victim moved to a reserve tracker
function AllocWay(t: Trk): boolean;
var v: Trk;
    vl: Line;
    lost: boolean;
begin
  for w: Way do
    if InSet(w) & !sf[w].valid & !WayBusyFor(w, t) then
      undefine sf[w];
      sf[w].valid := true;
      sf[w].line := trk[t].line;
      sf[w].unique := false;
      for c: Core do
        sf[w].pres[c] := false;
      end;
      trk[t].hasWay := true;
      trk[t].way := w;
      return true;
    end;
  end;
  for w: Way do
    if InSet(w) & sf[w].valid & !WayBusy(w) & FreeCount() > grantsOut then
      vl := sf[w].line;
      assert isundefined(cam[vl]) "victim line already has an active tracker";
      v := TakeFree();
      undefine trk[v];
      trk[v].gen := NewGen(v);
      trk[v].phase := Busy;
      trk[v].bypass := false;
      trk[v].purge := false;
      trk[v].refused := false;
      trk[v].dropData := false;
      trk[v].victim := true;
      trk[v].flush := false;
      trk[v].line := vl;
      trk[v].hasWay := false;
      trk[v].ownerSent := false;
      trk[v].dataIn := false;
      trk[v].replied := true;
      trk[v].ack := false;
      trk[v].wdata := false;
      trk[v].poison := false;
      trk[v].repair := false;
      cam[vl] := v;

      -- A fenced holder is not snooped, and a fenced Unique holder poisons
      -- the victim's line
      lost := false;
      for c: Core do
        if (fence[c] != Trusted) & sf[w].pres[c] then
          sf[w].pres[c] := false;
          lost := lost | sf[w].unique;
        end;
      end;
      trk[v].before := sf[w];
      for c: Core do
        trk[v].pend[c] := sf[w].pres[c];
        if sf[w].pres[c] then
          SendSnoop(c, SnpCleanInvalid, v, vl);
          if sf[w].unique then
            trk[v].owner := c;
          end;
        end;
      end;
      sf[w].line := trk[t].line;
      sf[w].unique := false;
      for c: Core do
        sf[w].pres[c] := false;
      end;
      trk[t].hasWay := true;
      trk[t].way := w;
      if lost then
        MarkPoison(vl);
      else
        TableCheck(vl);
      end;
      Advance(v);
      return true;
    end;
  end;
  return false;
end;

-- A woken waiter keeps its CAM entry and way while parked, so that its
-- line's waiters stay behind it
procedure Park(t: Trk; holder: boolean);
var l: Line;
begin
  l := trk[t].line;
  assert cam[l] = t;
  trk[t].phase := Parked;
  trk[t].kick := false;
  if !holder then
    undefine cam[l];
  end;
end;

-- Snoop every listed core except the requester
procedure SnoopOthers(t: Trk; w: Way; op: MsgOp);
begin
  for c: Core do
    if sf[w].pres[c] & c != trk[t].core then
      trk[t].pend[c] := true;
      SendSnoop(c, op, t, trk[t].line);
    end;
  end;
end;

function Others(t: Trk; w: Way): boolean;
begin
  for c: Core do
    if sf[w].pres[c] & c != trk[t].core then
      return true;
    end;
  end;
  return false;
end;

function UniqueOther(t: Trk; w: Way): boolean;
begin
  return sf[w].unique & Others(t, w);
end;

function OtherCore(t: Trk; w: Way): Core;
begin
  for c: Core do
    if sf[w].pres[c] & c != trk[t].core then
      return c;
    end;
  end;
  error "no other core";
end;

procedure SetOnly(w: Way; c: Core; unique: boolean);
begin
  for d: Core do
    sf[w].pres[d] := d = c;
  end;
  sf[w].unique := unique;
end;

-- Decide the outcome of an active tracker in stage D
procedure Decide(t: Trk; ue: boolean; holder: boolean);
var l: Line;
    r: Core;
    w: Way;
    hit: boolean;
    o: Core;
begin
  l := trk[t].line;
  r := trk[t].core;
  assert cam[l] = t "deciding tracker is not in the CAM";

  -- Recovery
  if mode = Normal & ue & Recovery then
    StartRecovery();
  end;
  if mode != Normal then
    if trk[t].op = WriteBack | trk[t].op = Evict then
      FlushServe(t);
    else
      Suspend(t);
    end;
    return;
  end;

  trk[t].phase := Busy;
  trk[t].bypass := false;
  trk[t].flush := false;
  trk[t].victim := false;
  trk[t].ownerSent := false;
  trk[t].dataIn := false;
  trk[t].replied := false;
  trk[t].ack := false;
  trk[t].wdata := false;
  trk[t].poison := false;
  trk[t].fwd := false;
  trk[t].repair := false;
  trk[t].unlist := false;
  trk[t].purge := false;
  trk[t].refused := false;
  trk[t].dropData := false;
  trk[t].heldUnique := false;
  for c: Core do
    trk[t].pend[c] := false;
  end;

  -- Refuse a fenced core, and requests to a locked or initializing region
  -- but WriteBack and Evict, whose data is dropped
  if (fence[r] != Trusted) | ((locked[l] | Initializing(l)) & trk[t].op != WriteBack & trk[t].op != Evict) then
    trk[t].refused := true;
    trk[t].replied := true;
    undefine trk[t].before;
    switch trk[t].op
    case ReadShared, ReadUnique, ReadOnce:
      SendData(t, I, true, false);
      trk[t].unlist := false;
      trk[t].ack := trk[t].op != ReadOnce;
    case CleanUnique:
      SendComp(r, l, t, I, true);
      trk[t].ack := true;
    case WriteUnique:
      SendComp(r, l, t, I, true);
    case WriteBack:
      SendWriteGo(r, l, t);
      trk[t].wdata := true;
      trk[t].dropData := true;
    case Evict:
      SendComp(r, l, t, I, false);
    end;
    Advance(t);
    return;
  end;
  trk[t].dropData := locked[l] | Initializing(l);

  hit := Lookup(l);
  if hit then
    Scrub(WayOf(l));
    hit := Lookup(l);
  end;
  if hit then
    w := WayOf(l);
    trk[t].hasWay := true;
    trk[t].way := w;
    trk[t].before := sf[w];
    trk[t].heldUnique := sf[w].unique & sf[w].pres[r];
  else
    undefine trk[t].before;
    trk[t].before.valid := false;
  end;

  -- CleanUnique from a core that lost its copy is served as ReadUnique. A
  -- repair may list a core that already lost its copy, so a poisoned line
  -- is served the same way
  if trk[t].op = CleanUnique then
    if !hit | poisoned[l] then
      trk[t].op := ReadUnique;
    elsif !sf[w].pres[r] then
      trk[t].op := ReadUnique;
    end;
  end;

  switch trk[t].op
  case ReadShared:
    if hit & UniqueOther(t, w) then
      o := OtherCore(t, w);
      trk[t].owner := o;
      trk[t].fwd := true;
      trk[t].pend[o] := true;
      SendSnoop(o, SnpShared, t, l);
      sf[w].unique := false;
      sf[w].pres[r] := true;
    elsif hit & Others(t, w) then
      ReadMem(t);
      sf[w].pres[r] := true;
      sf[w].unique := false;
    elsif hit then
      ReadMem(t);
      SetOnly(w, r, true);
    elsif AllocWay(t) then
      ReadMem(t);
      SetOnly(trk[t].way, r, true);
    else
      Park(t, holder);
      return;
    end;
    if !trk[t].fwd then
      if Lookup(l) & !sf[WayOf(l)].unique then
        SendData(t, S, trk[t].poison, trk[t].dataFresh);
      else
        SendData(t, E, trk[t].poison, trk[t].dataFresh);
      end;
      trk[t].ack := true;
    end;

  case ReadUnique:
    if hit & UniqueOther(t, w) then
      o := OtherCore(t, w);
      trk[t].owner := o;
      trk[t].fwd := true;
      trk[t].pend[o] := true;
      SendSnoop(o, SnpUnique, t, l);
      SetOnly(w, r, true);
    elsif hit & Others(t, w) then
      SnoopOthers(t, w, SnpInvalidate);
      ReadMem(t);
      SetOnly(w, r, true);
    elsif hit then
      ReadMem(t);
      SetOnly(w, r, true);
    elsif AllocWay(t) then
      ReadMem(t);
      SetOnly(trk[t].way, r, true);
    else
      Park(t, holder);
      return;
    end;

  case CleanUnique:
    SnoopOthers(t, w, SnpInvalidate);
    SetOnly(w, r, true);

  case ReadOnce:
    if hit & UniqueOther(t, w) then
      o := OtherCore(t, w);
      trk[t].owner := o;
      trk[t].fwd := true;
      trk[t].pend[o] := true;
      SendSnoop(o, SnpOnce, t, l);
    end;

  case WriteUnique:
    if hit then
      if UniqueOther(t, w) then
        o := OtherCore(t, w);
        trk[t].owner := o;
        trk[t].pend[o] := true;
        SendSnoop(o, SnpCleanInvalid, t, l);
      else
        SnoopOthers(t, w, SnpInvalidate);
      end;
      RemoveEntry(w);
    end;
    SendWriteGo(r, l, t);
    trk[t].wdata := true;

  case WriteBack:
    if hit & sf[w].unique & sf[w].pres[r] then
      RemoveEntry(w);
      SendWriteGo(r, l, t);
      trk[t].wdata := true;
    else
      if hit then
        sf[w].pres[r] := false;
        if PresEmpty(w) then
          RemoveEntry(w);
        end;
      end;
      SendComp(r, l, t, I, false);
    end;
    trk[t].replied := true;

  case Evict:
    if hit then
      sf[w].pres[r] := false;
      if PresEmpty(w) then
        RemoveEntry(w);
      end;
    end;
    SendComp(r, l, t, I, false);
    trk[t].replied := true;
  end;

  Advance(t);
end;

-- Take a tracker into stage A: CAM compare, then wait or decide
procedure Enter(t: Trk; ue: boolean);
var l: Line;
begin
  l := trk[t].line;
  if isundefined(cam[l]) then
    cam[l] := t;

    -- Record the hit way at once, so that it stays busy even if the
    -- operation is suspended
    trk[t].hasWay := Lookup(l);
    if trk[t].hasWay then
      trk[t].way := WayOf(l);
    else
      undefine trk[t].way;
    end;
    Decide(t, ue, false);
  elsif cam[l] = t then
    Decide(t, ue, true);
  elsif mode != Normal & (trk[t].op = WriteBack | trk[t].op = Evict) &
        trk[cam[l]].phase = Suspended then
    trk[t].hasWay := false;
    undefine trk[t].way;
    trk[t].bypass := true;
    FlushServe(t);
  else
    WaitPush(l, t);
  end;
  WriteSet();
end;

-- Take a tracker out of the middle of its line's wait list
procedure WaitRemove(l: Line; t: Trk);
var j: 0..NumTrackers;
begin
  j := 0;
  for i: 0..NumTrackers-1 do
    if i < waitN[l] then
      if waitQ[l][i] != t then
        waitQ[l][j] := waitQ[l][i];
        j := j + 1;
      end;
    end;
  end;
  assert j + 1 = waitN[l] "tracker not in the wait list";
  waitN[l] := j;
  undefine waitQ[l][j];
end;

------------------------------------------------------------------------------
-- Filter repair after a snoop timeout

procedure Repair(t: Trk; silent: array[Core] of boolean);
var l: Line;
    w: Way;
    had: Entry;
    n: 0..NumCores;
    uniq: boolean;
begin
  l := trk[t].line;
  if Lookup(l) then
    w := WayOf(l);
    had := sf[w];
  elsif trk[t].hasWay then
    w := trk[t].way;
    undefine had;
    had.valid := false;
  else
    error "filter repair has no way";
  end;
  undefine sf[w];
  sf[w].valid := true;
  sf[w].line := l;
  n := 0;
  uniq := false;

  -- Silent cores as before the snoop, answered cores as written in D, and
  -- the requester removed, since poison or an error Comp leaves it nothing.
  -- A fenced core is never listed
  for c: Core do
    if fence[c] != Trusted then
      sf[w].pres[c] := false;
    elsif silent[c] then
      sf[w].pres[c] := trk[t].before.valid & trk[t].before.pres[c];
    elsif !trk[t].victim & c = trk[t].core then
      sf[w].pres[c] := false;
    else
      sf[w].pres[c] := had.valid & had.pres[c];
    end;
    if sf[w].pres[c] then
      n := n + 1;
      if (trk[t].before.valid & trk[t].before.unique & trk[t].before.pres[c]) |
         (had.valid & had.unique & had.pres[c]) then
        uniq := true;
      end;
    end;
  end;
  sf[w].unique := uniq & n = 1;
  if n = 0 then
    RemoveEntry(w);
  end;
end;

-- Cores with a request of their own outstanding
function InFlight(): 0..NumCores;
var n: 0..NumCores;
begin
  n := 0;
  for c: Core do
    if exists l: Line do cache[c][l].busy end then
      n := n + 1;
    end;
  end;
  return n;
end;

------------------------------------------------------------------------------
-- Fences and abandoned snoops

procedure DropKept(t: Trk; c: Core);
begin
  undefine kept[t][c];
  kept[t][c].valid := false;
end;

-- Fence a core until reset. Its queued snoops are never sent, and its
-- answers are dropped from now on, so its kept generations are not needed
procedure Fence(c: Core; cause: FenceCause);
begin
  if fence[c] = Trusted then
    fence[c] := cause;
  end;
  for i: Slot do
    if i >= SnpCredits & i < snpCh[c].n then
      undefine snpCh[c].q[i];
    end;
  end;
  if snpCh[c].n > SnpCredits then
    snpCh[c].n := SnpCredits;
  end;
  for t: Trk do
    DropKept(t, c);
  end;
  flushWait[c] := false;
end;

-- Take a tracker's snoop out of a core's queue, if it is still there
function Unqueue(c: Core; t: Trk): boolean;
var found: boolean;
    j: Fill;
begin
  found := false;
  j := 0;
  for i: Slot do
    if i < snpCh[c].n then
      if i >= SnpCredits & snpCh[c].q[i].op != SnpFlushAll &
         snpCh[c].q[i].trk = t & snpCh[c].q[i].gen = trk[t].gen then
        found := true;
      else
        snpCh[c].q[j] := snpCh[c].q[i];
        j := j + 1;
      end;
    end;
  end;
  for i: Slot do
    if i >= j then
      undefine snpCh[c].q[i];
    end;
  end;
  snpCh[c].n := j;
  return found;
end;

-- A timeout that no fault budget pays for: a snoop to a fenced or mute core
-- is never answered
function ForcedTimeout(t: Trk): boolean;
begin
  return (exists c: Core do trk[t].pend[c] & ((fence[c] != Trusted) | mute[c]) end) |
         (trk[t].ownerSent & !trk[t].dataIn & (fence[trk[t].owner] != Trusted));
end;

------------------------------------------------------------------------------
-- Start state

ruleset second: boolean do
startstate
begin
  undefine cache;
  for c: Core do
    for l: Line do
      cache[c][l].state := I;
      cache[c][l].busy := false;
    end;
    coreGrants[c] := 0;
    coreFlush[c] := false;
    flushWait[c] := false;
    fence[c] := Trusted;
    mute[c] := false;
    undefine reqCh[c];
    reqCh[c].n := 0;
    undefine snpCh[c];
    snpCh[c].n := 0;
    undefine hrspCh[c];
    hrspCh[c].n := 0;
    undefine hdatCh[c];
    hdatCh[c].n := 0;
    undefine arspCh[c];
    arspCh[c].n := 0;
    undefine adatCh[c];
    adatCh[c].n := 0;
  end;
  for l: Line do
    mem[l] := true;
    poisoned[l] := false;
    locked[l] := false;
    undefine cam[l];
    waitN[l] := 0;
    undefine waitQ[l];
  end;
  for w: Way do
    ClearEntry(w);
  end;
  for t: Trk do
    Release(t);
    for c: Core do
      DropKept(t, c);
    end;
  end;
  initPhase := InitIdle;
  undefine initLine;
  retryN := 0;
  undefine retryQ;
  grantsOut := 0;
  mode := Normal;
  idle := false;
  undefine setPoison;
  WriteSet();

  -- Set the fault budgets of this start state
  if second & SecondRequests > 0 then
    budget := SecondRequests;
    timeoutsLeft := SecondTimeouts;
    mutesLeft := SecondMutes;
    initsLeft := SecondInits;
  else
    budget := MaxRequests;
    timeoutsLeft := MaxTimeouts;
    mutesLeft := MaxMutes;
    initsLeft := MaxInits;
  end;
end;
end;

------------------------------------------------------------------------------
-- Cores

ruleset c: Core; l: Line do

  -- Issue a request
  ruleset op: ReqOp do
    rule "core issues request"
      forall k: Line do !cache[c][k].busy end & Room(reqCh[c]) & !coreFlush[c] &
      InFlight() < MaxInFlight & budget > 0 &
      (((op = ReadShared | op = ReadUnique | op = ReadOnce | op = WriteUnique) &
        cache[c][l].state = I) |
       (op = CleanUnique & cache[c][l].state = S) |
       (op = WriteBack & cache[c][l].state = M) |
       (op = Evict & (cache[c][l].state = S | cache[c][l].state = E)))
    ==>
    var m: Msg;
    begin
      budget := budget - 1;
      if op = WriteBack then
        cache[c][l].wb := WbDirty;
        cache[c][l].wbFresh := cache[c][l].fresh;
      end;
      if op = WriteBack | op = Evict then
        cache[c][l].state := I;
        undefine cache[c][l].fresh;
      end;
      cache[c][l].busy := true;
      cache[c][l].op := op;
      cache[c][l].phase := Sent;
      undefine m;
      m.op := Request;
      m.req := op;
      m.line := l;
      m.granted := false;
      Push(reqCh[c], m);
    end;
  end;

  -- Resend a retried request with its credit
  rule "core resends with grant"
    cache[c][l].busy & cache[c][l].phase = Retried & coreGrants[c] > 0 & Room(reqCh[c])
  ==>
  var m: Msg;
  begin
    coreGrants[c] := coreGrants[c] - 1;
    cache[c][l].phase := Sent;
    undefine m;
    m.op := Request;
    m.req := cache[c][l].op;
    m.line := l;
    m.granted := true;
    Push(reqCh[c], m);
  end;

end;

ruleset c: Core do

  -- Take a home response, storing at once after an upgrade or never
  ruleset store: boolean do
  rule "core takes response"
    hrspCh[c].n > 0 & Room(arspCh[c]) & Room(adatCh[c]) &
    (!store | (hrspCh[c].q[0].op = Comp & !hrspCh[c].q[0].poison &
               cache[c][hrspCh[c].q[0].line].busy &
               cache[c][hrspCh[c].q[0].line].op = CleanUnique))
  ==>
  var m: Msg;
      l: Line;
      d: Msg;
  begin
    m := hrspCh[c].q[0];
    Pop(hrspCh[c]);
    if m.op = CreditGrant then
      coreGrants[c] := coreGrants[c] + 1;
    else
      l := m.line;
      assert cache[c][l].busy & cache[c][l].phase != Retried "response without a request";
      switch m.op
      case Retry:
        assert cache[c][l].phase = Sent "Retry in wrong phase";
        cache[c][l].phase := Retried;
      case WriteGo:
        assert cache[c][l].phase = Sent "WriteGo in wrong phase";
        undefine d;
        d.op := WriteData;
        d.line := l;
        d.trk := m.trk;
        switch cache[c][l].op
        case WriteBack:
          d.valid := cache[c][l].wb = WbDirty;
          if d.valid then
            d.fresh := cache[c][l].wbFresh;
          end;
          cache[c][l].busy := false;
          undefine cache[c][l].op;
          undefine cache[c][l].phase;
          undefine cache[c][l].wb;
          undefine cache[c][l].wbFresh;
        case WriteUnique:
          d.valid := true;
          d.fresh := true;
          cache[c][l].phase := WaitComp;
        else
          error "WriteGo for a request without data";
        end;
        Push(adatCh[c], d);
      case Comp:
        switch cache[c][l].op
        case CleanUnique:
          assert cache[c][l].phase = Sent "Comp in wrong phase";
          assert cache[c][l].state = S | m.poison "CleanUnique completes without a copy";
          if m.poison then
            cache[c][l].state := I;
            undefine cache[c][l].fresh;
          else
            cache[c][l].state := E;
            if store then
              StaleAll(l);
              cache[c][l].state := M;
              cache[c][l].fresh := true;
            end;
          end;
          undefine d;
          d.op := CompAck;
          d.trk := m.trk;
          Push(arspCh[c], d);
        case WriteUnique:
          assert cache[c][l].phase = WaitComp | (cache[c][l].phase = Sent & m.poison)
            "Comp before WriteData";
        case WriteBack:
          assert cache[c][l].phase = Sent "Comp in wrong phase";
          assert cache[c][l].wb = WbTaken "WriteBack dropped with dirty data";
        case Evict:
          assert cache[c][l].phase = Sent "Comp in wrong phase";
        else
          error "Comp for a read";
        end;
        cache[c][l].busy := false;
        undefine cache[c][l].op;
        undefine cache[c][l].phase;
        undefine cache[c][l].wb;
        undefine cache[c][l].wbFresh;
      else
        error "unexpected message on the response channel";
      end;
    end;
  end;
  end;

  -- Take read data, and store to an owned line at once or never
  ruleset store: boolean do
  rule "core takes CompData"
    hdatCh[c].n > 0 & Room(arspCh[c]) &
    (!store | (!hdatCh[c].q[0].poison & (hdatCh[c].q[0].state = E | hdatCh[c].q[0].state = M)))
  ==>
  var m: Msg;
      l: Line;
      d: Msg;
  begin
    m := hdatCh[c].q[0];
    Pop(hdatCh[c]);
    l := m.line;
    assert cache[c][l].busy & cache[c][l].phase = Sent "CompData without a read";
    switch cache[c][l].op
    case ReadOnce:
    case ReadShared, ReadUnique, CleanUnique:
      assert cache[c][l].state = I | cache[c][l].op = CleanUnique "CompData for a line already held";
      if m.poison then
        cache[c][l].state := I;
        undefine cache[c][l].fresh;
      else
        assert m.fresh "read returns stale data";
        cache[c][l].state := m.state;
        cache[c][l].fresh := m.fresh;
        if store then
          StaleAll(l);
          cache[c][l].state := M;
          cache[c][l].fresh := m.fresh;
        end;
      end;
      undefine d;
      d.op := CompAck;
      d.trk := m.trk;
      Push(arspCh[c], d);
    else
      error "CompData for a write";
    end;
    cache[c][l].busy := false;
    undefine cache[c][l].op;
    undefine cache[c][l].phase;
  end;
  end;

  -- Answer a snoop. A mute core never does
  rule "core takes snoop"
    snpCh[c].n > 0 & !mute[c] & Room(arspCh[c]) & Room(adatCh[c]) &
    (snpCh[c].q[0].op != SnpFlushAll | reqCh[c].n + NumLines <= ChanDepth)
  ==>
  var m: Msg;
      l: Line;
      r: Msg;
      d: Msg;
      st: CacheState;
      wbHeld: boolean;
      send: boolean;
      dirty: boolean;
      fresh: boolean;
      fin: CacheState;
  begin
    m := snpCh[c].q[0];
    Pop(snpCh[c]);

    -- Flush of the whole cache
    if m.op = SnpFlushAll then
      for k: Line do
        if cache[c][k].state = M then
          assert !cache[c][k].busy;
          cache[c][k].wb := WbDirty;
          cache[c][k].wbFresh := cache[c][k].fresh;
          cache[c][k].busy := true;
          cache[c][k].op := WriteBack;
          cache[c][k].phase := Sent;
          undefine r;
          r.op := Request;
          r.req := WriteBack;
          r.line := k;
          r.granted := false;
          Push(reqCh[c], r);
        end;
        -- A clean line with its own request outstanding goes without an
        -- Evict, and that request later finds the core absent
        if (cache[c][k].state = S | cache[c][k].state = E) & !cache[c][k].busy then
          cache[c][k].busy := true;
          cache[c][k].op := Evict;
          cache[c][k].phase := Sent;
          undefine r;
          r.op := Request;
          r.req := Evict;
          r.line := k;
          r.granted := false;
          Push(reqCh[c], r);
        end;
        if cache[c][k].state != I then
          cache[c][k].state := I;
          undefine cache[c][k].fresh;
        end;
      end;
      coreFlush[c] := true;
      return;
    end;

    l := m.line;
    st := cache[c][l].state;
    wbHeld := cache[c][l].busy & cache[c][l].op = WriteBack & cache[c][l].wb = WbDirty;
    send := false;
    dirty := false;
    fin := I;

    switch m.op
    case SnpShared, SnpUnique, SnpOnce:
      if st = E | st = M then
        send := true;
        dirty := st = M;
        fresh := cache[c][l].fresh;
        if m.op = SnpShared then
          fin := S;
        elsif m.op = SnpOnce then
          fin := st;
        end;
      elsif wbHeld then
        send := true;
        dirty := true;
        fresh := cache[c][l].wbFresh;

        -- SnpOnce leaves the buffer entry, whose WriteData stays valid
        if m.op = SnpOnce then
          fin := M;
        else
          cache[c][l].wb := WbTaken;
          undefine cache[c][l].wbFresh;
        end;
      elsif st = S & m.op != SnpUnique then
        fin := S;
      end;
    case SnpCleanInvalid:
      if st = M then
        send := true;
        dirty := true;
        fresh := cache[c][l].fresh;
      elsif wbHeld then
        send := true;
        dirty := true;
        fresh := cache[c][l].wbFresh;
        cache[c][l].wb := WbTaken;
        undefine cache[c][l].wbFresh;
      end;
    case SnpInvalidate:
      assert st != M & !wbHeld "SnpInvalidate drops dirty data";
    else
      error "unexpected snoop";
    end;

    if fin = I & st != I then
      cache[c][l].state := I;
      undefine cache[c][l].fresh;
    elsif fin = S then
      if st != I then
        cache[c][l].state := S;
      end;
    end;

    -- Data first, then the response, on separate channels
    if send then
      undefine d;
      d.op := SnpData;
      d.line := l;
      d.trk := m.trk;
      d.gen := m.gen;
      d.dirty := dirty;
      d.late := m.late;

      -- A SnpOnce forward is ordered at the snoop, so check it here
      if m.op = SnpOnce then
        assert fresh | m.late | (fence[c] != Trusted) "SnpOnce forwards stale data";
      else
        d.fresh := fresh;
      end;
      Push(adatCh[c], d);
    end;
    undefine r;
    r.op := SnpResp;
    r.trk := m.trk;
    r.gen := m.gen;
    r.fwd := send;
    r.dirty := dirty;
    r.late := m.late;
    Push(arspCh[c], r);
  end;

  -- Finish a flush
  rule "core sends FlushDone"
    coreFlush[c] & Room(arspCh[c]) &
    forall l: Line do !(cache[c][l].busy & (cache[c][l].op = WriteBack | cache[c][l].op = Evict)) end
  ==>
  var m: Msg;
  begin
    coreFlush[c] := false;
    undefine m;
    m.op := FlushDone;
    Push(arspCh[c], m);
  end;

end;

------------------------------------------------------------------------------
-- Home node

ruleset c: Core do

  -- Take a request from the port
  ruleset ue: boolean do
    rule "home takes request"
      reqCh[c].n > 0 & SnoopRoom() &
      (reqCh[c].q[0].granted |
       !(reqCh[c].q[0].req = WriteBack | reqCh[c].q[0].req = Evict) |
       (mode = Normal & FreeCount() > Reserve + grantsOut) |
       (mode != Normal & FreeCount() > grantsOut))
    ==>
    var m: Msg;
        t: Trk;
        take: boolean;
    begin
      m := reqCh[c].q[0];
      Pop(reqCh[c]);
      take := false;
      if m.granted then
        assert grantsOut > 0 & FreeCount() > 0 "granted request finds no tracker";
        grantsOut := grantsOut - 1;
        take := true;
      elsif m.req = WriteBack | m.req = Evict then

        -- WriteBack and Evict wait at the port for a tracker and are never
        -- retried, so that a flush never waits for a grant
        take := true;
      elsif mode != Normal then
        take := false;
      else
        take := retryN = 0 & FreeCount() > Reserve + grantsOut;
      end;
      if take then
        t := TakeFree();
        undefine trk[t];
        trk[t].gen := NewGen(t);
        trk[t].core := c;
        trk[t].line := m.line;
        trk[t].op := m.req;
        trk[t].hasWay := false;
        Enter(t, ue);
      else
        SendRetry(c, m.line);
        RetryPush(c);
      end;
    end;
  end;

  -- Grant a credit to the head of the retry queue
  rule "home grants credit"
    mode = Normal & retryN > 0 & retryQ[0] = c & FreeCount() > Reserve + grantsOut & Room(hrspCh[c])
  ==>
  begin
    for i: 0..RetryDepth-2 do
      if i + 1 < retryN then
        retryQ[i] := retryQ[i + 1];
      end;
    end;
    retryN := retryN - 1;
    undefine retryQ[retryN];
    grantsOut := grantsOut + 1;
    SendGrant(c);
  end;

  -- Take an agent response
  rule "home takes response"
    arspCh[c].n > 0
  ==>
  var m: Msg;
      t: Trk;
      w: Way;
  begin
    m := arspCh[c].q[0];
    Pop(arspCh[c]);
    switch m.op
    case FlushDone:
      if fence[c] = Trusted then
        assert mode = Flush & flushWait[c] "unexpected FlushDone";
        flushWait[c] := false;
      end;
    case CompAck:
      t := m.trk;
      assert trk[t].phase = Busy & trk[t].core = c & trk[t].ack "unexpected CompAck";
      trk[t].ack := false;

      -- Take a poisoned reader out of the entry once it has dropped the line
      if trk[t].unlist & Lookup(trk[t].line) then
        w := WayOf(trk[t].line);
        sf[w].pres[c] := false;
        if PresEmpty(w) then
          RemoveEntry(w);
        end;
      end;
      Advance(t);
    case SnpResp:
      t := m.trk;
      if fence[c] != Trusted then

      -- A late answer of a kept generation is dropped, and a dirty one marks
      -- its line poisoned, since it may have taken a newer copy
      elsif kept[t][c].valid & kept[t][c].gen = m.gen then
        assert m.late "a current SnpResp is taken as late";
        if m.dirty then
          MarkPoison(kept[t][c].line);
        end;
        kept[t][c].resp := false;
        if !m.fwd then
          kept[t][c].data := false;
        end;
        if !kept[t][c].data then
          DropKept(t, c);
        end;
      else
        assert !m.late "a late SnpResp is taken as current";
        assert trk[t].phase = Busy & trk[t].gen = m.gen & trk[t].pend[c] "unexpected SnpResp";
        trk[t].pend[c] := false;
        if m.fwd then
          assert !isundefined(trk[t].owner) & trk[t].owner = c "data from a core that is not the owner";
          trk[t].ownerSent := true;
        end;
        Advance(t);
      end;
    else
      error "unexpected message on the agent response channel";
    end;
    WriteSet();
  end;

  -- Take agent data
  rule "home takes data"
    adatCh[c].n > 0
  ==>
  var m: Msg;
      t: Trk;
      l: Line;
  begin
    m := adatCh[c].q[0];
    Pop(adatCh[c]);
    t := m.trk;
    switch m.op
    case WriteData:
      assert trk[t].phase = Busy & trk[t].core = c & trk[t].wdata "unexpected WriteData";
      l := trk[t].line;
      trk[t].wdata := false;
      if trk[t].op = WriteBack then
        if m.valid & !trk[t].dropData & !locked[l] then
          poisoned[l] := false;
          mem[l] := m.fresh;
        end;

        -- Only an abandoned snoop can have taken the holder's line out of
        -- its writeback buffer, and its dirty data is dropped
        if !m.valid & !trk[t].flush & fence[c] = Trusted then
          MarkPoison(l);
        end;
      else
        assert m.valid "WriteUnique data flagged invalid";
      end;
      Advance(t);
    case SnpData:
      if fence[c] != Trusted then

      -- Late data is never written
      elsif kept[t][c].valid & kept[t][c].gen = m.gen then
        assert m.late "a current SnpData is taken as late";
        assert kept[t][c].data "SnpData that is not owed";
        kept[t][c].data := false;
        if !kept[t][c].resp then
          DropKept(t, c);
        end;
      else
        assert !m.late "a late SnpData is taken as current";
        assert trk[t].phase = Busy & trk[t].gen = m.gen & !isundefined(trk[t].owner) &
          trk[t].owner = c & !trk[t].dataIn "unexpected SnpData";
        l := trk[t].line;
        trk[t].dataIn := true;
        if !isundefined(m.fresh) then
          trk[t].dataFresh := m.fresh;
        else
          trk[t].dataFresh := true;
        end;
        if trk[t].victim then
          if m.dirty & !locked[l] & !Initializing(l) then
            SetMem(l, m.fresh);
          end;
        elsif trk[t].fwd then
          switch trk[t].op
          case ReadShared:
            if m.dirty & !locked[l] then
              SetMem(l, m.fresh);
            end;
            SendData(t, S, false, m.fresh);
            trk[t].ack := true;
          case ReadUnique:
            if m.dirty then
              SendData(t, M, false, m.fresh);
            else
              SendData(t, E, false, m.fresh);
            end;
            trk[t].ack := true;
          case ReadOnce:
            SendData(t, I, false, true);
          else
            error "forward for a request without data";
          end;
        end;
        Advance(t);
      end;
    else
      error "unexpected message on the agent data channel";
    end;
    WriteSet();
  end;

end;

ruleset t: Trk do

  -- Re-enter stage A: a woken waiter, a parked request or a replayed one
  ruleset ue: boolean do
    rule "home re-enters tracker"
      (trk[t].phase = Ready | (trk[t].phase = Parked & trk[t].kick)) & SnoopRoom()
    ==>
    begin
      Enter(t, ue);
    end;
  end;

  -- Time out a tracker's snoops. The timer starts when the snoops are
  -- queued, so a snoop still waiting for its credit is never sent
  rule "home times out snoop"
    trk[t].phase = Busy & !SnoopsDone(t) & (timeoutsLeft > 0 | ForcedTimeout(t))
  ==>
  var silent: array[Core] of boolean;
      l: Line;
      anySilent: boolean;
      lost: boolean;
      sent: boolean;
      owesResp: boolean;
      owesData: boolean;
      purge: boolean;
  begin
    l := trk[t].line;
    if !ForcedTimeout(t) then
      timeoutsLeft := timeoutsLeft - 1;
    end;
    purge := trk[t].victim & Initializing(l);

    -- A core has answered once its SnpResp or its SnpData has arrived
    anySilent := false;
    for c: Core do
      silent[c] := trk[t].pend[c] & !(!isundefined(trk[t].owner) & trk[t].owner = c & trk[t].dataIn);
      if silent[c] then
        anySilent := true;
      end;
    end;
    lost := trk[t].ownerSent & !trk[t].dataIn;

    for c: Core do

      -- Mark what is still on its way for this generation, for the checks
      for i: Slot do
        if i < snpCh[c].n & snpCh[c].q[i].op != SnpFlushAll then
          if snpCh[c].q[i].trk = t & snpCh[c].q[i].gen = trk[t].gen then
            snpCh[c].q[i].late := true;
          end;
        end;
        if i < arspCh[c].n & arspCh[c].q[i].op = SnpResp then
          if arspCh[c].q[i].trk = t & arspCh[c].q[i].gen = trk[t].gen then
            arspCh[c].q[i].late := true;
          end;
        end;
        if i < adatCh[c].n & adatCh[c].q[i].op = SnpData then
          if adatCh[c].q[i].trk = t & adatCh[c].q[i].gen = trk[t].gen then
            adatCh[c].q[i].late := true;
          end;
        end;
      end;

      -- A queued snoop is never sent, and its core owes nothing
      sent := true;
      if trk[t].pend[c] & fence[c] = Trusted then
        sent := !Unqueue(c, t);
      end;
      owesResp := trk[t].pend[c] & sent & fence[c] = Trusted;
      owesData := trk[t].sop != SnpInvalidate & fence[c] = Trusted & trk[t].pend[c] & sent;
      if trk[t].ownerSent & fence[c] = Trusted then
        if trk[t].owner = c then
          owesData := true;
        end;
      end;

      -- A silent core of a back-invalidation during an initialization is
      -- fenced, and so is a core that already owes this tracker an answer
      if purge & silent[c] then
        Fence(c, ByInit);
      elsif (owesResp | owesData) & kept[t][c].valid then
        Fence(c, BySecond);
      elsif owesResp | owesData then
        kept[t][c].valid := true;
        kept[t][c].gen := trk[t].gen;
        kept[t][c].line := l;
        kept[t][c].resp := owesResp;
        kept[t][c].data := owesData;
      end;
      trk[t].pend[c] := false;
    end;
    trk[t].ownerSent := false;

    if anySilent | lost then

      -- Repair the entry. A victim's way already holds another line, so its
      -- repair goes to the poisoned-line table
      if trk[t].victim then
        trk[t].repair := true;
        trk[t].silent := silent;
      else
        Repair(t, silent);
        MarkPoison(l);
      end;

      -- Poison the requester
      if !trk[t].victim & !trk[t].replied then
        switch trk[t].op
        case ReadShared, ReadUnique, ReadOnce:
          SendData(t, I, true, false);
          if trk[t].op != ReadOnce then
            trk[t].ack := true;
          end;
        case CleanUnique:
          SendComp(trk[t].core, l, t, I, true);
          trk[t].replied := true;
          trk[t].ack := true;
        case WriteUnique:
          trk[t].poison := true;
        else
          error "timeout on a request without snoops";
        end;
      end;
      trk[t].dataIn := true;
      trk[t].dataFresh := false;
    end;
    Advance(t);
    WriteSet();
  end;

end;

ruleset t: Trk do

  -- Let a flush-mode WriteBack or Evict pass a suspended holder of its line
  rule "home passes suspended holder"
    mode != Normal & trk[t].phase = Waiting &
    (trk[t].op = WriteBack | trk[t].op = Evict) &
    trk[cam[trk[t].line]].phase = Suspended
  ==>
  begin
    WaitRemove(trk[t].line, t);
    trk[t].hasWay := false;
    undefine trk[t].way;
    trk[t].bypass := true;
    FlushServe(t);
  end;

  -- Write a timed-out victim's repair into the poisoned-line table, because
  -- its way already holds another line. When the table is full, the region
  -- locks and every core the line would list is fenced
  rule "home writes victim repair"
    trk[t].phase = Busy & trk[t].repair
  ==>
  var l: Line;
      lists: boolean;
      counted: boolean;
  begin
    l := trk[t].line;
    lists := exists c: Core do
      trk[t].silent[c] & fence[c] = Trusted & trk[t].before.valid & trk[t].before.pres[c]
    end;
    counted := poisoned[l] & !locked[l] & !Initializing(l);
    if !lists then
      MarkPoison(l);
    elsif TableCount() + (counted ? 0 : 1) <= TableSize & TableFree() then
      TableAlloc(t);
      Repair(t, trk[t].silent);
      MarkPoison(l);
    else
      locked[l] := true;
      for c: Core do
        if trk[t].silent[c] & trk[t].before.valid & trk[t].before.pres[c] then
          Fence(c, ByTable);
        end;
      end;
    end;
    trk[t].repair := false;
    undefine trk[t].silent;
    Advance(t);
    WriteSet();
  end;

end;

ruleset c: Core do

  -- Stop taking snoops for good
  rule "core goes mute"
    mutesLeft > 0 & !mute[c]
  ==>
  begin
    mute[c] := true;
    mutesLeft := mutesLeft - 1;
  end;
end;

------------------------------------------------------------------------------
-- Region initialization: each line stands for its own region

function LineListed(l: Line): boolean;
begin
  return Lookup(l) & !PresEmpty(WayOf(l));
end;

ruleset l: Line do
  rule "software starts initialization"
    initsLeft > 0 & initPhase = InitIdle
  ==>
  begin
    initsLeft := initsLeft - 1;
    initLine := l;
    initPhase := InitWait;
  end;
end;

-- Purge once no transaction of the region is in flight
rule "home starts purge"
  initPhase = InitWait & isundefined(cam[initLine])
==>
begin
  initPhase := InitPurge;
end;

-- Back-invalidate the line from a reserve tracker, as a victim whose dirty
-- data is dropped
rule "home purges line"
  initPhase = InitPurge & mode = Normal & isundefined(cam[initLine]) &
  LineListed(initLine) & FreeCount() > grantsOut & SnoopRoom()
==>
var v: Trk;
    w: Way;
    l: Line;
begin
  l := initLine;
  w := WayOf(l);
  v := TakeFree();
  undefine trk[v];
  trk[v].gen := NewGen(v);
  trk[v].phase := Busy;
  trk[v].bypass := false;
  trk[v].purge := true;
  trk[v].refused := false;
  trk[v].dropData := true;
  trk[v].victim := true;
  trk[v].flush := false;
  trk[v].line := l;
  trk[v].hasWay := false;
  trk[v].ownerSent := false;
  trk[v].dataIn := false;
  trk[v].replied := true;
  trk[v].ack := false;
  trk[v].wdata := false;
  trk[v].poison := false;
  trk[v].repair := false;
  cam[l] := v;
  for c: Core do
    if fence[c] != Trusted then
      sf[w].pres[c] := false;
    end;
  end;
  trk[v].before := sf[w];
  for c: Core do
    trk[v].pend[c] := sf[w].pres[c];
    if sf[w].pres[c] then
      SendSnoop(c, SnpCleanInvalid, v, l);
      if sf[w].unique then
        trk[v].owner := c;
      end;
    end;
  end;
  ClearEntry(w);
  Advance(v);
  WriteSet();
end;

-- End once the line is listed nowhere and nothing of the region is in
-- flight. The wipe is the line's latest write
rule "home ends initialization"
  initPhase = InitPurge & mode = Normal & isundefined(cam[initLine]) & !LineListed(initLine)
==>
var l: Line;
begin
  l := initLine;
  if Lookup(l) then
    ClearEntry(WayOf(l));
  end;
  poisoned[l] := false;
  StaleAll(l);
  mem[l] := true;
  locked[l] := false;
  initPhase := InitIdle;
  undefine initLine;
  WriteSet();
end;

-- Send SnpFlushAll once every active tracker has drained
rule "home starts flush"
  mode = Drain &
  forall t: Trk do
    trk[t].phase = Free | trk[t].phase = Waiting | trk[t].phase = Suspended |
    (trk[t].phase = Parked & !trk[t].kick) | (trk[t].phase = Busy & trk[t].flush)
  end &
  forall c: Core do Room(snpCh[c]) end
==>
var m: Msg;
begin
  mode := Flush;

  -- A fenced core gets no SnpFlushAll and counts as flushed
  for c: Core do
    if fence[c] = Trusted then
      undefine m;
      m.op := SnpFlushAll;
      Push(snpCh[c], m);
      flushWait[c] := true;
    end;
  end;
end;

-- Fence a core that misses its FlushDone. The timer starts when the
-- SnpFlushAlls are queued
ruleset c: Core do
  rule "home times out flush"
    mode = Flush & flushWait[c] & (timeoutsLeft > 0 | mute[c])
  ==>
  begin
    if !mute[c] then
      timeoutsLeft := timeoutsLeft - 1;
    end;
    Fence(c, ByFlush);
  end;
end;

-- Every FlushDone is in and every flush-mode WriteBack has retired, whose
-- WriteData can arrive after the FlushDone
function ClearReady(): boolean;
begin
  return mode = Flush & forall c: Core do !flushWait[c] end &
    forall t: Trk do !(trk[t].phase = Busy & trk[t].flush) end;
end;

-- Clear the filter, then replay the suspended requests. With LostEntries a
-- way of the set can read uncorrectable here (lost < FilterWays), and its
-- entry goes without a mark. Its line is not known, so while a core is
-- fenced, or when the set's poison flag is set, every line's region locks
-- down before the replay
ruleset lost: 0..FilterWays do
rule "home ends recovery"
  ClearReady() & (lost = FilterWays | (LostEntries & sf[lost].valid))
==>
var marks: array[Line] of boolean;
    l: Line;
begin
  assert forall c: Core do (fence[c] != Trusted) | forall l: Line do cache[c][l].state = I end end
    "a core holds a line when the filter is cleared";

  -- Mark every line whose Unique holder is fenced, since that core may
  -- hold it dirty. A poisoned entry keeps its mark as it is
  for k: Line do
    marks[k] := false;
  end;
  for w: Way do
    if sf[w].valid & sf[w].unique &
       exists c: Core do sf[w].pres[c] & (fence[c] != Trusted) end then
      marks[sf[w].line] := true;
    end;
  end;

  -- Drop the mark and poison flag of an uncorrectable entry, whose line is
  -- not known. Memory of a poisoned line is not tracked, so take it as stale
  if lost < FilterWays then
    l := sf[lost].line;
    marks[l] := false;
    if poisoned[l] then
      poisoned[l] := false;
      mem[l] := false;
    end;
  end;

  if lost < FilterWays & (setPoison | exists c: Core do fence[c] != Trusted end) then
    for k: Line do
      locked[k] := true;
    end;
  end;

  for w: Way do
    ClearEntry(w);
  end;
  for k: Line do
    if marks[k] then
      MarkPoison(k);
    end;
    TableCheck(k);
  end;
  for t: Trk do
    if trk[t].phase = Suspended then
      trk[t].phase := Ready;
    end;
  end;
  mode := Normal;
  WriteSet();
end;
end;

function Quiescent(): boolean;
begin
  return mode = Normal & retryN = 0 & grantsOut = 0 & initPhase = InitIdle &
    forall c: Core do
      reqCh[c].n = 0 & (snpCh[c].n = 0 | mute[c]) & hrspCh[c].n = 0 & hdatCh[c].n = 0 &
      arspCh[c].n = 0 & adatCh[c].n = 0 & coreGrants[c] = 0 &
      forall l: Line do !cache[c][l].busy end
    end &
    forall t: Trk do trk[t].phase = Free end;
end;

-- Let the end of a run step, so that the deadlock check flags only a state
-- with work outstanding and no step left
rule "system idles"
  budget = 0 & Quiescent()
==>
begin
  idle := !idle;
end;

------------------------------------------------------------------------------
-- Properties

-- A fenced core can neither read nor write through the home node, so what
-- it still holds is left out
invariant "one writer or many readers"
  forall l: Line do
    forall c: Core do
      (fence[c] = Trusted & (cache[c][l].state = E | cache[c][l].state = M)) ->
        forall d: Core do d = c | (fence[d] != Trusted) | cache[d][l].state = I end
    end
  end;

invariant "cached lines are fresh"
  forall l: Line do
    forall c: Core do
      (fence[c] = Trusted & cache[c][l].state != I) -> cache[c][l].fresh
    end
  end;

-- Stage D writes the final state at once, so a snooped core is listed by
-- the snooping tracker until it answers. A requester may be unlisted while
-- its own tracker still holds the line, because it drops a poisoned or
-- failed line before the CompAck. Recovery decides nothing from the filter
-- and clears it, so it is checked outside recovery only
invariant "every cached line is listed in the filter"
  mode = Normal ->
  forall l: Line do
    forall c: Core do
      (fence[c] = Trusted & cache[c][l].state != I) ->
        (exists w: Way do sf[w].valid & sf[w].line = l & sf[w].pres[c] end |
         exists t: Trk do
           trk[t].phase = Busy & trk[t].line = l &
           (trk[t].pend[c] | (trk[t].repair & trk[t].silent[c]) |
            (!trk[t].victim & !trk[t].flush & trk[t].core = c))
         end)
    end
  end;

invariant "one filter entry per line"
  forall v: Way do
    forall w: Way do
      (v != w & sf[v].valid & sf[w].valid) -> sf[v].line != sf[w].line
    end
  end;

invariant "the poisoned-line table holds its capacity"
  TableCount() <= TableSize;

-- Outside recovery no uncorrectable entry stays in a way, so every write of
-- the set has left its poison flag equal to the OR of its entries' flags
invariant "the set's poison flag follows its entries"
  (LostEntries & mode = Normal) ->
    (setPoison = exists w: Way do InSet(w) & sf[w].valid & poisoned[sf[w].line] end);

-- Every transaction and every initialization can end, whatever a mute core
-- does
liveness "work ends"
  mode = Normal & initPhase = InitIdle & forall t: Trk do trk[t].phase = Free end;

------------------------------------------------------------------------------
-- Cover points

cover "a snoop waits for the credit of a timed-out snoop"
  !CoverTimeouts |
  exists c: Core do
    snpCh[c].n > SnpCredits & snpCh[c].q[0].op != SnpFlushAll & snpCh[c].q[0].late &
    snpCh[c].q[SnpCredits].op != SnpFlushAll & !snpCh[c].q[SnpCredits].late
  end;

cover "a second abandonment fences a core"
  !CoverTimeouts | exists c: Core do fence[c] = BySecond end;

cover "a late snoop takes a newer dirty copy"
  !CoverLate |
  exists c: Core do exists i: Slot do
    i < adatCh[c].n & adatCh[c].q[i].op = SnpData & adatCh[c].q[i].late &
    adatCh[c].q[i].dirty & !isundefined(adatCh[c].q[i].fresh) & adatCh[c].q[i].fresh
  end end;

cover "a late dirty SnpResp is on its way"
  !CoverLate |
  exists c: Core do exists i: Slot do
    i < arspCh[c].n & arspCh[c].q[i].op = SnpResp & arspCh[c].q[i].late & arspCh[c].q[i].dirty
  end end;

cover "a silent core is fenced in an initialization"
  !CoverInit | exists c: Core do fence[c] = ByInit end;

cover "an initialization ends after a fence"
  !CoverInit | (initPhase = InitIdle & exists c: Core do fence[c] = ByInit end);

cover "a missed FlushDone fences a core"
  !CoverRecovery | exists c: Core do fence[c] = ByFlush end;

cover "an uncorrectable entry at the clear locks every region"
  !(CoverRecovery & LostEntries) |
  (mode = Normal & forall l: Line do locked[l] end &
   exists c: Core do fence[c] = ByFlush end);

cover "the clear can lose a poisoned entry with no core fenced"
  !(CoverRecovery & LostEntries) |
  (ClearReady() & setPoison & forall c: Core do fence[c] = Trusted end &
   exists w: Way do InSet(w) & sf[w].valid & poisoned[sf[w].line] end);

cover "the clear finds a fenced Unique holder"
  !CoverRecovery |
  (ClearReady() &
   exists w: Way do
     sf[w].valid & sf[w].unique & exists c: Core do sf[w].pres[c] & (fence[c] != Trusted) end
   end);
