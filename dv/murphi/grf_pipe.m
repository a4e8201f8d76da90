-- ============================================================================
-- grf_pipe.m
-- Maintenance pipe and drain path, cycle by cycle
-- ============================================================================

const
  LINE_COUNT          : 3;
  WAY_COUNT           : 3;
  STORE_COUNT         : 3;
  SNOOP_COUNT         : 2;
  SIDE_COUNT          : 1;
  RRB_ENTRIES         : 2;
  RRB_GROUP           : 2;
  ANSWER_BOUND        : 8;
  TIMER_MAX           : ANSWER_BOUND + 1;
  RSP_CREDITS         : 2;
  DAT_CREDITS         : 2;
  NEED_MAX            : SNOOP_COUNT + LINE_COUNT + 3;

  -- Rule switches (false brings back the failure each one fixes)
  HINT_WRITE_SEES_CLEAR   : true;
  LOAD_ENTRY_INTERLOCK    : true;
  VICTIM_INTERLOCK        : true;
  PARK_ON_WRITING_DRAIN   : true;
  D1_RECHECKS_ENTRY       : true;
  RELEASED_LINE_HELD      : true;
  BOUNDARY_HOLDS_OLDER    : true;

type
  Line        : 0..LINE_COUNT-1;
  Way         : 0..WAY_COUNT-1;
  StoreId     : 0..STORE_COUNT-1;
  StoreCount  : 0..STORE_COUNT;
  SnoopId     : 0..SNOOP_COUNT-1;
  SnoopCount  : 0..SNOOP_COUNT;
  SideCount   : 0..SIDE_COUNT;
  EntryCount  : 0..LINE_COUNT;
  GroupCount  : 0..RRB_GROUP;
  GroupLimit  : 1..RRB_GROUP;
  Timer       : 0..TIMER_MAX;
  RspCount    : 0..RSP_CREDITS;
  DatCount    : 0..DAT_CREDITS;

  CacheState  : enum {CacheI, CacheS, CacheE, CacheM};
  MaintKind   : enum {MaintNone, MaintSnoop, MaintFill, MaintVictim, MaintProbe};
  StoreState  : enum {StUnused, StWaiting, StDraining, StWritten, StDone};
  SnoopState  : enum {SnUnused, SnQueued, SnPipe, SnParked, SnReleased, SnAnswer, SnDone};
  MshrState   : enum {MshrIdle, MshrWaiting, MshrFill, MshrPipe, MshrAck};

  MaintOp : record
    kind      : MaintKind;
    line      : Line;
    way       : Way;
    snoop     : SnoopId;
    released  : boolean;
    hit       : boolean;
  end;

  DrainOp : record
    valid     : boolean;
    store     : StoreId;
    way       : Way;
    bypass    : boolean;
  end;

  Store : record
    state     : StoreState;
    line      : Line;
    hint      : boolean;
    hintWay   : Way;
    boundary  : boolean;
  end;

  Snoop : record
    state     : SnoopState;
    unique    : boolean;
    line      : Line;
    timing    : boolean;
    timer     : Timer;
    held      : boolean;
    dirty     : boolean;
  end;

  -- One entry per line at most, so entries are indexed by line
  RrbEntry : record
    valid     : boolean;
    isStore   : boolean;
    pointer   : StoreId;
    way       : Way;
    parked    : boolean;
    homeSnoop : SnoopId;
    replSlot  : boolean;
    released  : boolean;
    inOpen    : boolean;
  end;

  InputKind   : enum {InNone, InStore, InSnoop, InLoad, InEvict, InFill};
  InputChoice : 0..18;

var
  -- tables
  cacheState  : array [Way] of CacheState;
  cacheTag    : array [Way] of Line;
  store       : array [StoreId] of Store;
  snoop       : array [SnoopId] of Snoop;
  rrb         : array [Line] of RrbEntry;
  mshr        : array [Line] of MshrState;
  victimReq   : array [Line] of boolean;
  probeReq    : array [Line] of boolean;
  groupCount  : GroupCount;
  groupLimit  : GroupLimit;
  snoopLimit  : SnoopCount;
  sideLimit   : SideCount;

  -- RSP-out and DAT-out credits in hand, and a WriteBack waiting for DAT out
  rspCredit   : RspCount;
  datCredit   : DatCount;
  wbPending   : boolean;

  -- pipe stages
  m0          : MaintOp;
  m1          : MaintOp;
  m2          : MaintOp;
  m3          : MaintOp;
  d0          : DrainOp;
  d1          : DrainOp;
  d2          : DrainOp;

  -- budgets
  storesUsed  : StoreCount;
  snoopsUsed  : SnoopCount;
  sidesUsed   : SideCount;

  -- ghost state
  writtenLine : array [Line] of array [StoreId] of boolean;
  idle        : boolean;

  -- derived each clock, to keep the clock guards cheap
  pickable    : array [StoreId] of boolean;
  anyPickable : boolean;
  inputOk     : array [InputChoice] of boolean;

-- ============================================================================
-- Queries
-- ============================================================================

function WayOf(l: Line): Way;
begin
  for w: Way do
    if cacheState[w] != CacheI then
      if cacheTag[w] = l then
        return w;
      end;
    end;
  end;
  error "line not in the cache";
end;

function Present(l: Line): boolean;
begin
  for w: Way do
    if cacheState[w] != CacheI then
      if cacheTag[w] = l then
        return true;
      end;
    end;
  end;
  return false;
end;

function Owned(l: Line): boolean;
begin
  for w: Way do
    if cacheState[w] = CacheE | cacheState[w] = CacheM then
      if cacheTag[w] = l then
        return true;
      end;
    end;
  end;
  return false;
end;

function StoreIncomplete(s: StoreId): boolean;
begin
  return store[s].state = StWaiting | store[s].state = StDraining;
end;

function OlderIncomplete(s: StoreId): boolean;
begin
  for t: StoreId do
    if t < s & StoreIncomplete(t) then
      return true;
    end;
  end;
  return false;
end;

-- Address rule against every older incomplete store
function AboveIncomplete(l: Line; s: StoreCount): boolean;
begin
  for t: StoreId do
    if t < s & StoreIncomplete(t) then
      if !(store[t].line < l) then
        return false;
      end;
    end;
  end;
  return true;
end;

function ReportedUpTo(p: StoreId): boolean;
begin
  for t: StoreId do
    if t <= p & store[t].state != StDone then
      return false;
    end;
  end;
  return true;
end;

function Written(s: StoreId): boolean;
begin
  return store[s].state = StWritten | store[s].state = StDone;
end;

function WrittenUpTo(p: StoreId): boolean;
begin
  for t: StoreId do
    if t <= p & !Written(t) then
      return false;
    end;
  end;
  return true;
end;

function EntryCountOf(): EntryCount;
var
  count : EntryCount;
begin
  count := 0;
  for l: Line do
    if rrb[l].valid then
      count := count + 1;
    end;
  end;
  return count;
end;

-- A held entry makes the operation wait in order
function EntryJoinable(l: Line): boolean;
begin
  return rrb[l].valid & !rrb[l].parked & !rrb[l].replSlot & !rrb[l].released;
end;

function EntryFree(): boolean;
begin
  return EntryCountOf() < RRB_ENTRIES & groupCount < groupLimit;
end;

-- A join that moves the pointer of an entry of an older group forward
-- moves the entry into the open group and counts there
function EntryRoom(l: Line; pointer: StoreId): boolean;
begin
  if rrb[l].valid then
    return EntryJoinable(l) &
           (rrb[l].inOpen | pointer <= rrb[l].pointer | groupCount < groupLimit);
  end;
  return EntryFree();
end;

-- Marked and not yet written
function OlderThanOpenBoundary(s: StoreCount): boolean;
begin
  for t: StoreId do
    if s < t & store[t].boundary then
      return true;
    end;
  end;
  return false;
end;

function AfterEveryPointer(s: StoreId): boolean;
begin
  for l: Line do
    if rrb[l].valid & !(rrb[l].pointer < s) then
      return false;
    end;
  end;
  return true;
end;

-- A released snoop is answered when it leaves m3, and its entry goes in m2
function ReleasedPending(): boolean;
begin
  for l: Line do
    if rrb[l].valid & rrb[l].released then
      return true;
    end;
  end;
  for n: SnoopId do
    if snoop[n].state = SnAnswer & snoop[n].held then
      return true;
    end;
  end;
  return m3.kind = MaintSnoop & m3.released;
end;

function SnoopHolds(op: MaintOp; l: Line): boolean;
begin
  return op.kind = MaintSnoop & op.line = l;
end;

function VictimHolds(op: MaintOp; l: Line): boolean;
begin
  return op.kind = MaintVictim & op.line = l;
end;

function ProbeInFlight(l: Line): boolean;
begin
  return (m0.kind = MaintProbe & m0.line = l) | (m1.kind = MaintProbe & m1.line = l) |
         (m2.kind = MaintProbe & m2.line = l);
end;

function FillTargets(op: MaintOp; w: Way): boolean;
begin
  return op.kind = MaintFill & op.way = w;
end;

-- Lines held against a drain in d0
function DrainHeld(l: Line): boolean;
begin
  if SnoopHolds(m1, l) | SnoopHolds(m2, l) then
    return true;
  end;
  if RELEASED_LINE_HELD & SnoopHolds(m0, l) & m0.released then
    return true;
  end;
  return false;
end;

function InOrderReady(s: StoreId): boolean;
begin
  return !OlderIncomplete(s) & (!store[s].boundary | !ReleasedPending());
end;

function BypassReady(s: StoreId): boolean;
var
  l : Line;
begin
  l := store[s].line;
  return OlderIncomplete(s) & !store[s].boundary & AboveIncomplete(l, s) &
         !(BOUNDARY_HOLDS_OLDER & OlderThanOpenBoundary(s)) & EntryRoom(l, s - 1);
end;

-- ============================================================================
-- Credit reservation for parked answers
-- ============================================================================

-- No closed group has an unreleased entry, so a new entry is in the next
-- group
function OpenGroupNext(): boolean;
begin
  for x: Line do
    if rrb[x].valid & !rrb[x].inOpen & !rrb[x].released then
      return false;
    end;
  end;
  return true;
end;

-- Entries of a closed group are released before any entry of the open one
function InNextGroup(l: Line): boolean;
begin
  return !rrb[l].inOpen | OpenGroupNext();
end;

-- Every store up to the pointer is written or in the store pipe, counting
-- store extra as taken (STORE_COUNT for none)
function WaitsNoneUpTo(pointer: StoreId; extra: StoreCount): boolean;
begin
  for t: StoreId do
    if t <= pointer & t != extra & store[t].state = StWaiting then
      return false;
    end;
  end;
  return true;
end;

function ReleaseComing(l: Line; extra: StoreCount): boolean;
begin
  return WaitsNoneUpTo(rrb[l].pointer, extra);
end;

-- An out-of-order drain in d0 or d1 makes its entry in d1, in the open group.
-- A snoop may park on it from then, so it counts as an entry already.
function NewEntryComing(op: DrainOp; extra: StoreCount): boolean;
begin
  if !op.valid then
    return false;
  end;
  if !op.bypass | op.store = 0 then
    return false;
  end;
  if rrb[store[op.store].line].valid | !OpenGroupNext() then
    return false;
  end;
  return WaitsNoneUpTo(op.store - 1, extra);
end;

-- A parked or released snoop whose answer is still to use RSP out
function Reserved(n: SnoopId): boolean;
begin
  if !snoop[n].held | snoop[n].state = SnDone then
    return false;
  end;
  if snoop[n].state = SnParked then
    return InNextGroup(snoop[n].line);
  end;
  return true;
end;

-- An entry of the next group without a parked snoop whose release is
-- coming. A snoop may still park in it up to its release.
function MayPark(l: Line; extra: StoreCount): boolean;
begin
  return rrb[l].valid & !rrb[l].parked & !rrb[l].released & InNextGroup(l) &
         ReleaseComing(l, extra);
end;

-- Dirty once its m2 has read an M line, or while the line is in M or has a
-- store that may still make it M
function AnswerDirty(n: SnoopId): boolean;
var
  l : Line;
begin
  if snoop[n].dirty then
    return true;
  end;
  if snoop[n].state = SnAnswer then
    return false;
  end;
  l := snoop[n].line;
  for w: Way do
    if cacheState[w] = CacheM & cacheTag[w] = l then
      return true;
    end;
  end;
  for s: StoreId do
    if StoreIncomplete(s) & store[s].line = l then
      return true;
    end;
  end;
  return false;
end;

-- Answers reserved on RSP out, and on DAT out in pairs of beats, one pair a
-- dirty line. A snoop that may still park is counted as dirty.
function Need(extra: StoreCount; plus: 0..1; dirtyOnly: boolean): 0..NEED_MAX;
var
  count : 0..NEED_MAX;
begin
  count := plus;
  for n: SnoopId do
    if Reserved(n) & (!dirtyOnly | AnswerDirty(n)) then
      count := count + 1;
    end;
  end;
  for l: Line do
    if MayPark(l, extra) then
      count := count + 1;
    end;
  end;
  if NewEntryComing(d0, extra) then
    count := count + 1;
  end;
  if NewEntryComing(d1, extra) then
    count := count + 1;
  end;
  return count;
end;

function NeedRsp(extra: StoreCount; plus: 0..1): 0..NEED_MAX;
begin
  return Need(extra, plus, false);
end;

function NeedDat(extra: StoreCount; plus: 0..1): 0..NEED_MAX;
begin
  return Need(extra, plus, true);
end;

-- A new entry for a request with this pointer may take a parked snoop just
-- before its release
function NewEntryNeeds(l: Line; pointer: StoreId; extra: StoreCount): 0..1;
begin
  if !rrb[l].valid & OpenGroupNext() & WaitsNoneUpTo(pointer, extra) then
    return 1;
  end;
  return 0;
end;

-- Picked out of order, s makes an entry that may take a parked snoop
function PickNeeds(s: StoreId): 0..1;
begin
  if s = 0 | InOrderReady(s) then
    return 0;
  end;
  return NewEntryNeeds(store[s].line, s - 1, s);
end;

-- Writing s may complete the last older store of an RRB entry
function ReleasesEntry(s: StoreId): boolean;
begin
  for l: Line do
    if rrb[l].valid & !rrb[l].released & s <= rrb[l].pointer then
      if ReleaseComing(l, s) then
        return true;
      end;
    end;
  end;
  return NewEntryComing(d0, s) & s < d0.store | NewEntryComing(d1, s) & s < d1.store;
end;

function ReservationHeld(s: StoreId): boolean;
begin
  return rspCredit >= NeedRsp(s, PickNeeds(s)) & datCredit >= NeedDat(s, PickNeeds(s));
end;

function PickableByRules(s: StoreId): boolean;
begin
  return store[s].state = StWaiting & store[s].hint &
         (InOrderReady(s) | BypassReady(s));
end;

function Pickable(s: StoreId): boolean;
begin
  return PickableByRules(s) & (!ReleasesEntry(s) & PickNeeds(s) = 0 | ReservationHeld(s));
end;

function SnoopOutstanding(l: Line): boolean;
begin
  for n: SnoopId do
    if snoop[n].state != SnUnused & snoop[n].state != SnDone then
      if snoop[n].line = l then
        return true;
      end;
    end;
  end;
  return false;
end;

function AllDone(): boolean;
begin
  for s: StoreId do
    if store[s].state != StUnused & store[s].state != StDone then
      return false;
    end;
  end;
  for n: SnoopId do
    if snoop[n].state != SnUnused & snoop[n].state != SnDone then
      return false;
    end;
  end;
  for l: Line do
    if rrb[l].valid | mshr[l] != MshrIdle | victimReq[l] | probeReq[l] then
      return false;
    end;
  end;
  return m0.kind = MaintNone & m1.kind = MaintNone & m2.kind = MaintNone &
         m3.kind = MaintNone & !d0.valid & !d1.valid & !d2.valid & !wbPending;
end;

-- ============================================================================
-- Procedures
-- ============================================================================

procedure ClearMaint(var op: MaintOp);
begin
  op.kind := MaintNone;
  undefine op.line;
  undefine op.way;
  undefine op.snoop;
  undefine op.released;
  undefine op.hit;
end;

procedure ClearDrain(var op: DrainOp);
begin
  op.valid := false;
  undefine op.store;
  undefine op.way;
  undefine op.bypass;
end;

-- Environment inputs, at most one per cycle. A run has one load completion
-- or one eviction, and the run with single-entry release groups has neither.
function InKind(c: InputChoice): InputKind;
begin
  if c = 0 then
    return InNone;
  elsif c <= 3 then
    return InStore;
  elsif c <= 9 then
    return InSnoop;
  elsif c <= 12 then
    return InFill;
  elsif c <= 15 then
    return InLoad;
  else
    return InEvict;
  end;
end;

function InLine(c: InputChoice): Line;
begin
  if c = 0 then
    return 0;
  elsif c <= 3 then
    return c - 1;
  elsif c <= 9 then
    return (c - 4) / 2;
  elsif c <= 12 then
    return c - 10;
  elsif c <= 15 then
    return c - 13;
  else
    return c - 16;
  end;
end;

function InUnique(c: InputChoice): boolean;
begin
  return c >= 4 & c <= 9 & (c - 4) % 2 = 1;
end;

function InputAllowed(kind: InputKind; l: Line; unique: boolean): boolean;
begin
  switch kind
  case InNone:
    return true;
  case InStore:
    return storesUsed < STORE_COUNT;
  case InSnoop:
    return snoopsUsed < snoopLimit & !SnoopOutstanding(l) &
           mshr[l] != MshrFill & mshr[l] != MshrPipe & mshr[l] != MshrAck;
  case InFill:
    return mshr[l] = MshrWaiting & !SnoopOutstanding(l);
  case InLoad:
    return sidesUsed < sideLimit;
  case InEvict:
    return sidesUsed < sideLimit & Present(l);
  end;
  return false;
end;

procedure FreeEntry(l: Line);
begin
  rrb[l].valid := false;
  undefine rrb[l].isStore;
  undefine rrb[l].pointer;
  undefine rrb[l].way;
  rrb[l].parked := false;
  undefine rrb[l].homeSnoop;
  rrb[l].replSlot := false;
  rrb[l].released := false;
  undefine rrb[l].inOpen;
end;

procedure ClearHints(l: Line);
begin
  for s: StoreId do
    if store[s].state = StWaiting & store[s].line = l then
      store[s].hint := false;
      undefine store[s].hintWay;
    end;
  end;
end;

procedure SetHints(l: Line; w: Way);
begin
  for s: StoreId do
    if store[s].state = StWaiting & store[s].line = l then
      store[s].hint := true;
      store[s].hintWay := w;
    end;
  end;
end;

-- Data leaving the cache holds no store that bypassed an incomplete one
procedure CheckDataOut(l: Line);
begin
  for s: StoreId do
    if writtenLine[l][s] then
      for t: StoreId do
        if t < s then
          assert "data leaves with a store that bypassed an incomplete store" Written(t);
        end;
      end;
    end;
  end;
end;

procedure LineGone(l: Line);
begin
  assert "line lost under a live RRB entry" !rrb[l].valid;
  for s: StoreId do
    writtenLine[l][s] := false;
  end;
end;

procedure MakeEntry(l: Line; w: Way; pointer: StoreId; isStore: boolean);
begin
  if rrb[l].valid then
    cover "operation joins an existing entry" true;
    if rrb[l].pointer < pointer then
      rrb[l].pointer := pointer;
      if !rrb[l].inOpen then
        assert "group overflow" groupCount < groupLimit;
        groupCount := groupCount + 1;
        rrb[l].inOpen := true;
      end;
    end;
    rrb[l].isStore := rrb[l].isStore | isStore;
  else
    assert "RRB overflow" EntryCountOf() < RRB_ENTRIES;
    assert "group overflow" groupCount < groupLimit;
    groupCount := groupCount + 1;
    rrb[l].valid := true;
    rrb[l].inOpen := true;
    rrb[l].isStore := isStore;
    rrb[l].pointer := pointer;
    rrb[l].way := w;
    rrb[l].parked := false;
    rrb[l].replSlot := false;
    rrb[l].released := false;
  end;
end;

procedure RequestOwnership(l: Line);
begin
  if mshr[l] = MshrIdle then
    mshr[l] := MshrWaiting;
  end;
end;

procedure UpdateGuards();
begin
  anyPickable := false;
  for x: StoreId do
    pickable[x] := Pickable(x);
    anyPickable := anyPickable | pickable[x];
    cover "releasing drain waits for the reservation" PickableByRules(x) & !pickable[x];
  end;
  for c: InputChoice do
    inputOk[c] := InputAllowed(InKind(c), InLine(c), InUnique(c));
  end;
end;

procedure SendAnswer(n: SnoopId);
begin
  if snoop[n].timing then
    assert "parked snoop answered past the bound" snoop[n].timer <= ANSWER_BOUND;
  end;
  rspCredit := rspCredit - 1;
  if snoop[n].dirty then
    datCredit := datCredit - 1;
  end;
  snoop[n].state := SnDone;
  undefine snoop[n].unique;
  undefine snoop[n].line;
  snoop[n].timing := false;
  undefine snoop[n].timer;
  snoop[n].held := false;
  snoop[n].dirty := false;
end;

-- ============================================================================
-- Clock
-- ============================================================================

procedure Clock(pick: StoreCount; inKind: InputKind; inLine: Line; inUnique: boolean);
var
  oldM0      : MaintOp;
  oldM1      : MaintOp;
  oldM2      : MaintOp;
  oldM3      : MaintOp;
  oldD0      : DrainOp;
  oldD1      : DrainOp;
  oldD2      : DrainOp;
  advanceM1  : boolean;
  drainWrite : boolean;
  drainRetry : boolean;
  drainLine  : Line;
  parkOnD1   : boolean;
  replOnD1   : boolean;
  parkSnoop  : SnoopId;
  recircNext : boolean;
  recircOp   : MaintOp;
  l          : Line;
  w          : Way;
  s          : StoreId;
  n          : SnoopId;
  chosen     : boolean;
  marked     : boolean;
  releases   : SnoopCount;
  snapState  : array [Way] of CacheState;
  snapTag    : array [Way] of Line;
  needRsp    : 0..NEED_MAX;
  needDat    : 0..NEED_MAX;
  rspSent    : boolean;
  datSent    : boolean;
begin
  -- d0: SB pick by ownership hint
  if pick < STORE_COUNT then
    s := pick;
    d0.valid := true;
    d0.store := s;
    d0.way := store[s].hintWay;
    d0.bypass := !InOrderReady(s);
    store[s].state := StDraining;
  end;

  oldM0 := m0;
  oldM1 := m1;
  oldM2 := m2;
  oldM3 := m3;
  oldD0 := d0;
  oldD1 := d1;
  oldD2 := d2;
  for x: Way do
    snapState[x] := cacheState[x];
    if cacheState[x] != CacheI then
      snapTag[x] := cacheTag[x];
    else
      undefine snapTag[x];
    end;
  end;
  parkOnD1 := false;
  replOnD1 := false;
  undefine parkSnoop;
  recircNext := false;
  ClearMaint(recircOp);

  -- bound timers
  for x: SnoopId do
    if snoop[x].timing then
      if snoop[x].timer < TIMER_MAX then
        snoop[x].timer := snoop[x].timer + 1;
      end;
    end;
  end;

  -- release, from completions reported in earlier cycles
  releases := 0;
  for x: Line do
    if rrb[x].valid & !rrb[x].released then
      if ReportedUpTo(rrb[x].pointer) then
        if rrb[x].parked then
          snoop[rrb[x].homeSnoop].state := SnReleased;
          rrb[x].released := true;
          releases := releases + 1;
        else
          if rrb[x].replSlot then
            victimReq[x] := true;
          end;
          FreeEntry(x);
        end;
      end;
    end;
  end;
  assert "one completion releases more requests than a group holds" releases <= groupLimit;

  -- m3: response handed to the agent, CompAck due
  if oldM3.kind = MaintSnoop then
    n := oldM3.snoop;
    assert "snoop answered twice" snoop[n].state = SnPipe;
    snoop[n].state := SnAnswer;
  end;
  if oldM3.kind = MaintFill then
    mshr[oldM3.line] := MshrAck;
  end;
  ClearMaint(m3);

  -- RSP out and DAT out. Plain answers, CompAcks and WriteBacks use only the
  -- credits above the reservation of the next group's answers.
  needRsp := NeedRsp(STORE_COUNT, 0);
  needDat := NeedDat(STORE_COUNT, 0);
  rspSent := false;
  datSent := false;
  for x: SnoopId do
    if !rspSent & snoop[x].state = SnAnswer & snoop[x].held then
      if rspCredit >= 1 & (!snoop[x].dirty | datCredit >= 1) then
        datSent := snoop[x].dirty;
        rspSent := true;
        SendAnswer(x);
      end;
    end;
  end;
  for x: SnoopId do
    if !rspSent & snoop[x].state = SnAnswer & !snoop[x].held then
      if rspCredit > needRsp & (!snoop[x].dirty | datCredit > needDat) then
        datSent := snoop[x].dirty;
        rspSent := true;
        SendAnswer(x);
      else
        cover "plain answer held back" needRsp > 0 & rspCredit >= 1;
      end;
    end;
  end;
  for x: Line do
    if !rspSent & mshr[x] = MshrAck then
      if rspCredit > needRsp then
        rspCredit := rspCredit - 1;
        mshr[x] := MshrIdle;
        rspSent := true;
      else
        cover "CompAck held back" needRsp > 0 & rspCredit >= 1;
      end;
    end;
  end;
  if !datSent & wbPending then
    if datCredit > needDat then
      datCredit := datCredit - 1;
      wbPending := false;
    end;
  end;

  -- m2: state update and data access
  switch oldM2.kind
  case MaintSnoop:
    n := oldM2.snoop;
    l := oldM2.line;
    if oldM2.hit then
      w := oldM2.way;
      assert "snoop way lost its line" cacheState[w] != CacheI & cacheTag[w] = l;
      if oldM2.released then
        if rrb[l].replSlot then
          victimReq[l] := true;
        end;
        FreeEntry(l);
      end;
      if cacheState[w] = CacheM then
        CheckDataOut(l);
        snoop[n].dirty := true;
      end;
      if snoop[n].unique then
        LineGone(l);
        cacheState[w] := CacheI;
        undefine cacheTag[w];
      else
        assert "downgrade of a line under a store entry" !(rrb[l].valid & rrb[l].isStore);
        cacheState[w] := CacheS;
      end;
      ClearHints(l);
    end;
    undefine snoop[n].unique;
    m3 := oldM2;
    undefine m3.line;
    undefine m3.way;
    undefine m3.hit;
  case MaintVictim:
    l := oldM2.line;
    w := oldM2.way;
    if cacheState[w] != CacheI & cacheTag[w] = l then
      if cacheState[w] = CacheM then
        CheckDataOut(l);
        assert "second WriteBack" !wbPending;
        wbPending := true;
      end;
      LineGone(l);
      cacheState[w] := CacheI;
      undefine cacheTag[w];
      ClearHints(l);
    end;
  case MaintFill:
    l := oldM2.line;
    w := oldM2.way;
    cacheState[w] := CacheE;
    cacheTag[w] := l;
    SetHints(l, w);
    m3 := oldM2;
    undefine m3.way;
  case MaintProbe:
    l := oldM2.line;
    if Owned(l) then
      SetHints(l, WayOf(l));
    else
      RequestOwnership(l);
    end;
  end;

  -- d1: state check of the hinted way, with the m2 update already applied
  drainWrite := false;
  drainRetry := false;
  undefine drainLine;
  if oldD1.valid then
    s := oldD1.store;
    drainLine := store[s].line;
    w := oldD1.way;
    drainWrite := cacheState[w] = CacheE | cacheState[w] = CacheM;
    if drainWrite & oldD1.bypass & D1_RECHECKS_ENTRY then
      if BOUNDARY_HOLDS_OLDER & OlderThanOpenBoundary(s) then
        drainRetry := true;
      elsif rrb[drainLine].valid then
        drainRetry := !EntryRoom(drainLine, s - 1);
        cover "drain retried on a held entry" drainRetry;
      else
        drainRetry := !EntryFree();
        cover "drain retried on a full RRB or group" drainRetry;
      end;
      if drainRetry then
        drainWrite := false;
      end;
    end;
  end;

  -- m1: tag and state read, RRB match against entries and the drain in d1
  advanceM1 := true;
  switch oldM1.kind
  case MaintSnoop:
    n := oldM1.snoop;
    l := oldM1.line;
    if oldM1.released then
      oldM1.hit := true;
      oldM1.way := rrb[l].way;
      if oldD1.valid & drainLine = l & drainWrite then
        assert "out-of-order drain meets a released snoop" !oldD1.bypass;
        assert "released snoop recirculates" !RELEASED_LINE_HELD;
        recircNext := true;
      end;
    elsif rrb[l].valid & (snoop[n].unique | rrb[l].isStore) then
      assert "second snoop for a parked line" !rrb[l].parked;
      cover "SnpUnique parks on a load entry" snoop[n].unique & !rrb[l].isStore;
      cover "SnpShared parks on a store entry" !snoop[n].unique;
      rrb[l].parked := true;
      rrb[l].homeSnoop := n;
      snoop[n].state := SnParked;
      snoop[n].held := true;
      advanceM1 := false;
      -- parked after the write of its last older store, before the release
      if WrittenUpTo(rrb[l].pointer) then
        cover "snoop parks after the releasing write" true;
        snoop[n].timing := true;
        snoop[n].timer := 1;
      end;
    elsif oldD1.valid & drainLine = l & (drainWrite | !PARK_ON_WRITING_DRAIN) then
      if oldD1.bypass then
        assert "snoop counts a cancelled drain as a store entry" drainWrite;
        cover "snoop parks on a drain in d1" true;
        parkOnD1 := true;
        parkSnoop := n;
        snoop[n].state := SnParked;
        snoop[n].held := true;
        advanceM1 := false;
      else
        cover "snoop recirculates on an in-order drain" true;
        recircNext := true;
      end;
    else
      cover "SnpShared passes a load entry" rrb[l].valid;
      oldM1.hit := Present(l);
      if oldM1.hit then
        oldM1.way := WayOf(l);
      end;
    end;
    if recircNext then
      advanceM1 := false;
      recircOp := oldM1;
      if !recircOp.released then
        undefine recircOp.way;
        undefine recircOp.hit;
      end;
    end;
  case MaintVictim:
    l := oldM1.line;
    if VICTIM_INTERLOCK then
      if rrb[l].valid then
        cover "victim parks in m1" true;
        rrb[l].replSlot := true;
        advanceM1 := false;
      elsif oldD1.valid & drainLine = l & oldD1.bypass & drainWrite then
        cover "victim parks on a drain in d1" true;
        replOnD1 := true;
        advanceM1 := false;
      end;
    end;
  end;

  -- d2: completion reported
  if oldD2.valid then
    s := oldD2.store;
    store[s].state := StDone;
    undefine store[s].line;
    store[s].hint := false;
    undefine store[s].hintWay;
  end;
  ClearDrain(d2);

  -- d1: write, entry update, or cancel
  if oldD1.valid then
    s := oldD1.store;
    l := drainLine;
    w := oldD1.way;
    if drainWrite then
      assert "store written into another line" cacheTag[w] = l;
      assert "store written twice" !Written(s);
      cacheState[w] := CacheM;
      writtenLine[l][s] := OlderIncomplete(s);
      store[s].state := StWritten;
      store[s].boundary := false;
      undefine store[s].line;
      store[s].hint := false;
      undefine store[s].hintWay;
      if oldD1.bypass then
        cover "store drains past an older store" true;
        MakeEntry(l, w, s - 1, true);
        if parkOnD1 then
          rrb[l].parked := true;
          rrb[l].homeSnoop := parkSnoop;
        end;
        if replOnD1 then
          rrb[l].replSlot := true;
        end;
      end;

      -- start the bound for parked snoops whose older stores are now written
      for x: Line do
        if rrb[x].valid & rrb[x].parked & !rrb[x].released then
          if WrittenUpTo(rrb[x].pointer) & !snoop[rrb[x].homeSnoop].timing then
            snoop[rrb[x].homeSnoop].timing := true;
            snoop[rrb[x].homeSnoop].timer := 0;
          end;
        end;
      end;
      d2 := oldD1;
    elsif drainRetry then
      store[s].state := StWaiting;
    else
      cover "drain cancelled" true;
      store[s].state := StWaiting;
      store[s].hint := false;
      undefine store[s].hintWay;
    end;
  end;
  ClearDrain(d1);

  -- d0: advance unless the line is held
  if oldD0.valid then
    if DrainHeld(store[oldD0.store].line) then
      cover "drain waits in d0" true;
    else
      d1 := oldD0;
      ClearDrain(d0);
    end;
  end;

  -- maintenance pipe shift
  if advanceM1 & oldM1.kind != MaintNone then
    m2 := oldM1;
  else
    ClearMaint(m2);
  end;
  m1 := oldM0;
  if m1.kind = MaintSnoop & m1.released then
    snoop[m1.snoop].state := SnPipe;
  end;

  -- m0 selection by priority
  ClearMaint(m0);
  chosen := false;
  if recircNext then
    m0 := recircOp;
    chosen := true;
  end;
  for x: SnoopId do
    if !chosen & snoop[x].state = SnReleased then
      if !(m1.kind = MaintSnoop & m1.snoop = x) then
        m0.kind := MaintSnoop;
        m0.line := snoop[x].line;
        m0.snoop := x;
        m0.released := true;
        chosen := true;
      end;
    end;
  end;
  for x: Line do
    if !chosen & mshr[x] = MshrFill then
      if Present(x) then
        w := WayOf(x);
        chosen := true;
      else
        for y: Way do
          if !chosen & cacheState[y] = CacheI & !FillTargets(m1, y) & !FillTargets(m2, y) then
            w := y;
            chosen := true;
          end;
        end;
      end;
      if chosen then
        m0.kind := MaintFill;
        m0.line := x;
        m0.way := w;
        m0.released := false;
        mshr[x] := MshrPipe;
      end;
    end;
  end;
  for x: SnoopId do
    if !chosen & snoop[x].state = SnQueued then
      m0.kind := MaintSnoop;
      m0.line := snoop[x].line;
      m0.snoop := x;
      m0.released := false;
      snoop[x].state := SnPipe;
      chosen := true;
    end;
  end;
  for x: Line do
    if !chosen & victimReq[x] then
      victimReq[x] := false;
      if Present(x) then
        if rrb[x].valid then
          cover "victim parks at selection" true;
          rrb[x].replSlot := true;
        else
          m0.kind := MaintVictim;
          m0.line := x;
          m0.way := WayOf(x);
          m0.released := false;
          chosen := true;
        end;
      end;
    end;
  end;
  for x: Line do
    if !chosen & probeReq[x] then
      probeReq[x] := false;
      m0.kind := MaintProbe;
      m0.line := x;
      m0.released := false;
      chosen := true;
    end;
  end;

  -- ownership probes for entries without a hint
  for x: StoreId do
    if store[x].state = StWaiting & !store[x].hint then
      if mshr[store[x].line] = MshrIdle & !ProbeInFlight(store[x].line) then
        probeReq[store[x].line] := true;
      end;
    end;
  end;

  -- boundary of the full group, and the next group opens at once
  marked := false;
  if groupCount = groupLimit then
    for x: StoreId do
      if !marked & store[x].state = StWaiting & !store[x].boundary & OlderIncomplete(x) then
        if AboveIncomplete(store[x].line, x) & AfterEveryPointer(x) &
           !OlderThanOpenBoundary(x) then
          cover "store marked as a release boundary" true;
          cover "boundary marked while an older group is live" EntryCountOf() > 0;
          store[x].boundary := true;
          marked := true;
          groupCount := 0;
          for y: Line do
            if rrb[y].valid then
              rrb[y].inOpen := false;
            end;
          end;
        end;
      end;
    end;
  end;

  -- environment input
  l := inLine;
  switch inKind
  case InStore:
    s := storesUsed;
    store[s].state := StWaiting;
    store[s].line := l;
    store[s].boundary := false;
    -- The store pipe lookup read the state flops at the start of the cycle.
    store[s].hint := false;
    undefine store[s].hintWay;
    for x: Way do
      if (snapState[x] = CacheE | snapState[x] = CacheM) & snapTag[x] = l then
        store[s].hint := true;
        store[s].hintWay := x;
      end;
    end;
    if HINT_WRITE_SEES_CLEAR & store[s].hint then
      if !(cacheState[store[s].hintWay] = CacheE | cacheState[store[s].hintWay] = CacheM) then
        store[s].hint := false;
        undefine store[s].hintWay;
      end;
    end;
    storesUsed := storesUsed + 1;

  case InSnoop:
    n := snoopsUsed;
    snoop[n].state := SnQueued;
    snoop[n].unique := inUnique;
    snoop[n].line := l;
    snoop[n].timing := false;
    snoop[n].held := false;
    snoop[n].dirty := false;
    snoopsUsed := snoopsUsed + 1;

  case InLoad:
    sidesUsed := sidesUsed + 1;
    -- A load completing past older stores checks its line in the flops at
    -- the start of the cycle.
    if (exists x: Way do snapState[x] != CacheI & snapTag[x] = l end) &
       (exists x: StoreId do StoreIncomplete(x) end) &
       AboveIncomplete(l, storesUsed) & EntryRoom(l, storesUsed - 1) &
       rspCredit >= NeedRsp(STORE_COUNT, NewEntryNeeds(l, storesUsed - 1, STORE_COUNT)) &
       datCredit >= NeedDat(STORE_COUNT, NewEntryNeeds(l, storesUsed - 1, STORE_COUNT)) &
       (!LOAD_ENTRY_INTERLOCK | !(SnoopHolds(oldM1, l) | SnoopHolds(oldM2, l) |
                                  VictimHolds(oldM1, l) | VictimHolds(oldM2, l))) then
      if !Present(l) then
        error "load entry made for a line lost in the same cycle";
      end;
      cover "load completes through the RRB" true;
      MakeEntry(l, WayOf(l), storesUsed - 1, false);
    end;

  case InEvict:
    sidesUsed := sidesUsed + 1;
    victimReq[l] := true;

  case InFill:
    mshr[l] := MshrFill;
  end;

  -- a bypassing store stops mattering once its older stores are written
  for x: Line do
    for y: StoreId do
      if writtenLine[x][y] & !OlderIncomplete(y) then
        writtenLine[x][y] := false;
      end;
    end;
  end;
end;

-- ============================================================================
-- Start state
-- ============================================================================

-- Budgets of the three runs: release groups of 2 with two snoops, groups of 2
-- with one snoop and a load completion or an eviction, and groups of 1 with
-- two snoops
ruleset setup: 0..2 do
startstate "lines owned"
begin
  groupLimit := (setup = 2 ? 1 : 2);
  snoopLimit := (setup = 1 ? 1 : 2);
  sideLimit := (setup = 1 ? 1 : 0);
  idle := false;
  for w: Way do
    cacheState[w] := CacheE;
    cacheTag[w] := w;
  end;
  for s: StoreId do
    store[s].state := StUnused;
    undefine store[s].line;
    store[s].hint := false;
    undefine store[s].hintWay;
    store[s].boundary := false;
  end;
  for n: SnoopId do
    snoop[n].state := SnUnused;
    undefine snoop[n].unique;
    undefine snoop[n].line;
    snoop[n].timing := false;
    undefine snoop[n].timer;
    snoop[n].held := false;
    snoop[n].dirty := false;
  end;
  rspCredit := RSP_CREDITS;
  datCredit := DAT_CREDITS;
  wbPending := false;
  for l: Line do
    FreeEntry(l);
    mshr[l] := MshrIdle;
    victimReq[l] := false;
    probeReq[l] := false;
    for s: StoreId do
      writtenLine[l][s] := false;
    end;
  end;
  groupCount := 0;
  ClearMaint(m0);
  ClearMaint(m1);
  ClearMaint(m2);
  ClearMaint(m3);
  ClearDrain(d0);
  ClearDrain(d1);
  ClearDrain(d2);
  storesUsed := 0;
  snoopsUsed := 0;
  sidesUsed := 0;
  UpdateGuards();
end;
end;

-- ============================================================================
-- Clock, with at most one environment input per cycle
-- ============================================================================

-- Keeps the final state from counting as stuck. Any other state that no rule
-- can change is reported as a deadlock.
rule "idle"
  AllDone()
==>
begin
  idle := !idle;
end;

-- The park limit as a withdrawal between any two cycles. The fill takes
-- another way, so the victim request is dropped.
ruleset x: Line do
  rule "parked victim withdrawn"
    rrb[x].valid & rrb[x].replSlot
  ==>
  begin
    cover "parked victim withdrawn" true;
    rrb[x].replSlot := false;
    UpdateGuards();
  end;
end;

-- The home returns each credit after any delay and never waits on the unit
rule "home returns an RSP-out credit"
  rspCredit < RSP_CREDITS
==>
begin
  rspCredit := rspCredit + 1;
  UpdateGuards();
end;

rule "home returns a pair of DAT-out credits"
  datCredit < DAT_CREDITS
==>
begin
  datCredit := datCredit + 1;
  UpdateGuards();
end;

ruleset pick: StoreCount; c: InputChoice do
  rule "clock"
    ((pick < STORE_COUNT & !d0.valid & pickable[pick]) |
     (pick = STORE_COUNT & (d0.valid | !anyPickable))) &
    inputOk[c]
  ==>
  begin
    Clock(pick, InKind(c), InLine(c), InUnique(c));
    UpdateGuards();
  end;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "parked snoop answered within the bound"
  forall n: SnoopId do
    snoop[n].timing -> snoop[n].timer <= ANSWER_BOUND
  end;

invariant "entries only for lines in the cache"
  forall l: Line do
    rrb[l].valid -> (cacheState[rrb[l].way] != CacheI & cacheTag[rrb[l].way] = l)
  end;

invariant "single copy of each line"
  forall v: Way do
    forall x: Way do
      (v != x & cacheState[v] != CacheI & cacheState[x] != CacheI) ->
      cacheTag[v] != cacheTag[x]
    end
  end;

