-- ============================================================================
-- grf_l2msg.m
-- Coherence messages through private inclusive L2s
-- ============================================================================

const
  CORE_COUNT          : 2;
  LINE_COUNT          : 2;
  OP_COUNT            : 3;
  RRB_ENTRIES         : 1;
  VALUE_MAX           : 1;
  TEST_COUNT          : 2;
  EVICTIONS           : 1;

  -- Rule switches (false brings back the failure each one fixes)
  ENTRY_REQUEST_PINS      : true;
  MARKED_PARKS_ON_REQUEST : true;
  AT_ONCE_AS_PLAIN_SNOOP  : true;
  GRANT_AFTER_COMPACK     : true;
  MARK_WHERE_HELD         : true;

  -- The progress property needs rumur's liveness pass, which runs on one
  -- thread after the search.
  CHECK_PROGRESS          : true;

type
  Core        : 0..CORE_COUNT-1;
  Line        : 0..LINE_COUNT-1;
  OpIndex     : 0..OP_COUNT-1;
  Value       : 0..VALUE_MAX;
  Test        : 0..TEST_COUNT-1;
  EntryCount  : 0..LINE_COUNT;
  EvictCount  : 0..EVICTIONS;

  CacheState  : enum {CacheI, CacheS, CacheE, CacheM};
  HeldState   : enum {HeldI, HeldS, HeldE};
  OpKind      : enum {OpNop, OpLoad, OpStore, OpFence};
  OpState     : enum {OpWaiting, OpPerformed, OpDone};
  WbState     : enum {WbNone, WbQueued, WbTracked};
  MshrState   : enum {MshrIdle, MshrShared, MshrUnique};
  SnoopKind   : enum {SnpNone, SnpShared, SnpUnique};
  ReqKind     : enum {ReqNone, ReqShared, ReqUnique};
  RspKind     : enum {RspNone, RspInvalid, RspShared, RspInvalidData,
                      RspSharedData, RspInWriteBack};
  EntryState  : enum {EntryFree, EntryAsked, EntryLive};
  EntryKind   : enum {KindNone, KindLoad, KindStore};
  AnswerKind  : enum {AnswerNone, AnswerGrant, AnswerRefuse};
  DirState    : enum {DirI, DirS, DirE};

  Op : record
    kind      : OpKind;
    line      : Line;
    wdata     : Value;
    state     : OpState;
    rdata     : Value;
    lost      : boolean;
    asked     : boolean;
    refused   : boolean;
  end;

  CacheLine : record
    state     : CacheState;
    data      : Value;
  end;

  WbEntry : record
    state     : WbState;
    data      : Value;
  end;

  -- Entries only ever cover line 1 at this size, so they are indexed by line
  RrbEntry : record
    state     : EntryState;
    isStore   : boolean;
    pointer   : OpIndex;
    homeSlot  : SnoopKind;
    owner     : OpIndex;
  end;

  L1State : record
    op        : array [OpIndex] of Op;
    cache     : array [Line] of CacheLine;
    mshr      : array [Line] of MshrState;
    wb        : array [Line] of WbEntry;
    rrb       : array [Line] of RrbEntry;
  end;

  DataMsg : record
    valid     : boolean;
    data      : Value;
  end;

  L2Line : record
    state     : CacheState;
    data      : Value;
    held      : HeldState;
    upKind    : ReqKind;
    ackDue    : boolean;
    mshr      : MshrState;
    wb        : WbState;
    snoop     : SnoopKind;
    marked    : boolean;
    park      : DataMsg;
    freed     : boolean;
    recall    : boolean;
    down      : boolean;
    wbDue     : boolean;
    wbSeen    : boolean;
    mirror    : EntryKind;
  end;

  RspMsg : record
    kind      : RspKind;
    data      : Value;
  end;

  FillMsg : record
    valid     : boolean;
    grant     : CacheState;
    data      : Value;
  end;

  SnoopMsg : record
    kind      : SnoopKind;
    marked    : boolean;
  end;

  -- Channel slots. At most one message of a kind per core and line is in
  -- flight on either link, so a slot per kind models an unordered channel.
  InnerLink : record
    req       : ReqKind;
    wb        : DataMsg;
    ask       : EntryKind;
    free      : boolean;
    freeLast  : boolean;
    rsp       : RspMsg;
    ack       : boolean;
    snp       : SnoopMsg;
    fill      : FillMsg;
    wbAck     : boolean;
    answer    : AnswerKind;
  end;

  OuterLink : record
    req       : ReqKind;
    wb        : DataMsg;
    rsp       : RspMsg;
    snp       : SnoopKind;
    fill      : FillMsg;
    wbAck     : boolean;
  end;

  HomeLine : record
    dir       : DirState;
    present   : array [Core] of boolean;
    mem       : Value;
    busy      : boolean;
    requester : Core;
    kind      : ReqKind;
    snoopOut  : array [Core] of boolean;
    wbDue     : array [Core] of boolean;
    wbSeen    : array [Core] of boolean;
    ackDue    : boolean;
  end;

var
  test        : Test;
  l1          : array [Core] of L1State;
  l2          : array [Core] of array [Line] of L2Line;
  home        : array [Line] of HomeLine;
  inner       : array [Core] of array [Line] of InnerLink;
  outer       : array [Core] of array [Line] of OuterLink;

  latest      : array [Line] of Value;
  evictions   : EvictCount;
  idle        : boolean;

-- ============================================================================
-- Program queries
-- ============================================================================

function IsStore(c: Core; i: OpIndex): boolean;
begin
  return l1[c].op[i].kind = OpStore;
end;

function IsLoad(c: Core; i: OpIndex): boolean;
begin
  return l1[c].op[i].kind = OpLoad;
end;

function StoreIncomplete(c: Core; i: OpIndex): boolean;
begin
  return IsStore(c, i) & l1[c].op[i].state != OpDone;
end;

function FenceHeld(c: Core; i: OpIndex): boolean;
begin
  for f: OpIndex do
    if f < i & l1[c].op[f].kind = OpFence then
      for s: OpIndex do
        if s < f & StoreIncomplete(c, s) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function OlderLoadsPerformed(c: Core; i: OpIndex): boolean;
begin
  for j: OpIndex do
    if j < i & IsLoad(c, j) & l1[c].op[j].state = OpWaiting then
      return false;
    end;
  end;
  return true;
end;

function OlderStoresIncomplete(c: Core; i: OpIndex): boolean;
begin
  for s: OpIndex do
    if s < i & StoreIncomplete(c, s) then
      return true;
    end;
  end;
  return false;
end;

-- Address rule against every older incomplete store
function AboveOlderStores(c: Core; i: OpIndex): boolean;
begin
  for s: OpIndex do
    if s < i & StoreIncomplete(c, s) then
      if !(l1[c].op[s].line < l1[c].op[i].line) then
        return false;
      end;
    end;
  end;
  return true;
end;

function YoungestOlderStore(c: Core; i: OpIndex): OpIndex;
var
  youngest : OpIndex;
begin
  youngest := 0;
  for s: OpIndex do
    if s < i & IsStore(c, s) then
      youngest := s;
    end;
  end;
  return youngest;
end;

function StoresDoneUpTo(c: Core; p: OpIndex): boolean;
begin
  for s: OpIndex do
    if s <= p & StoreIncomplete(c, s) then
      return false;
    end;
  end;
  return true;
end;

function EntryCountOf(c: Core): EntryCount;
var
  count : EntryCount;
begin
  count := 0;
  for l: Line do
    if l1[c].rrb[l].state != EntryFree then
      count := count + 1;
    end;
  end;
  return count;
end;

-- A new entry may be asked for. The free report of the last entry of the
-- line travels ahead of a new request, as on one REQ channel.
function EntryAskable(c: Core; l: Line): boolean;
begin
  return l1[c].rrb[l].state = EntryFree & EntryCountOf(c) < RRB_ENTRIES &
         !inner[c][l].free;
end;

function EntryJoinable(c: Core; l: Line): boolean;
begin
  return l1[c].rrb[l].state = EntryLive & l1[c].rrb[l].homeSlot = SnpNone;
end;

function Owned(c: Core; l: Line): boolean;
begin
  return l1[c].cache[l].state = CacheE | l1[c].cache[l].state = CacheM;
end;

-- A store written into line l while an older store is still incomplete
function BypassPending(c: Core; l: Line): boolean;
begin
  for s: OpIndex do
    if IsStore(c, s) & l1[c].op[s].state = OpDone & l1[c].op[s].line = l then
      if OlderStoresIncomplete(c, s) then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A load completed through the RRB that a fence still orders behind stores
function LoadProtected(c: Core; l: Line): boolean;
begin
  for i: OpIndex do
    if IsLoad(c, i) & l1[c].op[i].state = OpDone & l1[c].op[i].line = l then
      if FenceHeld(c, i) then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A store enters the SB when every older load has completed
function Committed(c: Core; i: OpIndex): boolean;
begin
  for j: OpIndex do
    if j < i & IsLoad(c, j) & l1[c].op[j].state != OpDone then
      return false;
    end;
  end;
  return true;
end;

function LoadsDone(c: Core): boolean;
begin
  for i: OpIndex do
    if IsLoad(c, i) & l1[c].op[i].state != OpDone then
      return false;
    end;
  end;
  return true;
end;

function ForwardSource(c: Core; i: OpIndex): boolean;
begin
  for s: OpIndex do
    if s < i & StoreIncomplete(c, s) then
      if l1[c].op[s].line = l1[c].op[i].line then
        return true;
      end;
    end;
  end;
  return false;
end;

function StoreWanted(c: Core; l: Line): boolean;
begin
  for i: OpIndex do
    if StoreIncomplete(c, i) & l1[c].op[i].line = l then
      return true;
    end;
  end;
  return false;
end;

function LoadWanted(c: Core; l: Line): boolean;
begin
  for i: OpIndex do
    if IsLoad(c, i) & l1[c].op[i].state = OpWaiting & l1[c].op[i].line = l then
      return true;
    end;
  end;
  return false;
end;

-- ============================================================================
-- Idle queries
-- ============================================================================

function L1Idle(c: Core): boolean;
begin
  if !LoadsDone(c) then
    return false;
  end;
  for i: OpIndex do
    if StoreIncomplete(c, i) then
      return false;
    end;
  end;
  for l: Line do
    if l1[c].rrb[l].state != EntryFree | l1[c].wb[l].state != WbNone |
       l1[c].mshr[l] != MshrIdle then
      return false;
    end;
  end;
  return true;
end;

function L2LineIdle(c: Core; l: Line): boolean;
begin
  return l2[c][l].upKind = ReqNone & !l2[c][l].ackDue &
         l2[c][l].mshr = MshrIdle & l2[c][l].wb = WbNone &
         l2[c][l].snoop = SnpNone & !l2[c][l].recall &
         l2[c][l].mirror = KindNone;
end;

function LinksIdle(c: Core; l: Line): boolean;
begin
  return inner[c][l].req = ReqNone & !inner[c][l].wb.valid &
         inner[c][l].ask = KindNone & !inner[c][l].free &
         inner[c][l].rsp.kind = RspNone & !inner[c][l].ack &
         inner[c][l].snp.kind = SnpNone & !inner[c][l].fill.valid &
         !inner[c][l].wbAck & inner[c][l].answer = AnswerNone &
         outer[c][l].req = ReqNone & !outer[c][l].wb.valid &
         outer[c][l].rsp.kind = RspNone &
         outer[c][l].snp = SnpNone & !outer[c][l].fill.valid &
         !outer[c][l].wbAck;
end;

function AllDone(): boolean;
begin
  for l: Line do
    if home[l].busy then
      return false;
    end;
  end;
  for c: Core do
    if !L1Idle(c) then
      return false;
    end;
    for l: Line do
      if !L2LineIdle(c, l) | !LinksIdle(c, l) then
        return false;
      end;
    end;
  end;
  return true;
end;

-- ============================================================================
-- L1 procedures
-- ============================================================================

procedure ClearLoad(c: Core; i: OpIndex);
begin
  l1[c].op[i].state := OpWaiting;
  undefine l1[c].op[i].rdata;
  undefine l1[c].op[i].lost;
  l1[c].op[i].asked := false;
end;

-- Squash a load and every younger load, which the core re-executes. An
-- entry asked for by a squashed load is still made if granted.
procedure SquashFrom(c: Core; i: OpIndex);
begin
  cover "loads squashed" true;
  for j: OpIndex do
    if j >= i & IsLoad(c, j) & l1[c].op[j].state != OpWaiting then
      ClearLoad(c, j);
    end;
  end;
end;

procedure LineLost(c: Core; l: Line);
begin
  for i: OpIndex do
    if IsLoad(c, i) & l1[c].op[i].state != OpWaiting then
      if l1[c].op[i].line = l then
        if !OlderLoadsPerformed(c, i) then
          SquashFrom(c, i);
        elsif l1[c].op[i].state = OpPerformed & FenceHeld(c, i) then
          SquashFrom(c, i);
        end;
      end;
    end;
  end;
end;

procedure L1Evict(c: Core; l: Line);
begin
  assert "eviction of a line with an RRB entry" l1[c].rrb[l].state != EntryLive;
  assert "write-back entry already in use" l1[c].wb[l].state = WbNone;
  if l1[c].cache[l].state = CacheM then
    assert "evicted line holds a bypassing store" !BypassPending(c, l);
    l1[c].wb[l].state := WbQueued;
    l1[c].wb[l].data := l1[c].cache[l].data;
  end;
  l1[c].cache[l].state := CacheI;
  undefine l1[c].cache[l].data;
  LineLost(c, l);
end;

procedure L1Respond(c: Core; l: Line; kind: RspKind);
begin
  if inner[c][l].rsp.kind != RspNone then
    error "L1 snoop answer slot in use";
  end;
  inner[c][l].rsp.kind := kind;
  undefine inner[c][l].rsp.data;
end;

procedure L1RespondData(c: Core; l: Line; kind: RspKind; data: Value);
begin
  L1Respond(c, l, kind);
  inner[c][l].rsp.data := data;
end;

procedure L1ApplySnoop(c: Core; l: Line; kind: SnoopKind);
begin
  assert "invalidation under an RRB entry"
    !(kind = SnpUnique & l1[c].rrb[l].state = EntryLive);
  assert "downgrade under an RRB store entry"
    !(l1[c].rrb[l].state = EntryLive & l1[c].rrb[l].isStore);
  switch l1[c].cache[l].state
  case CacheM:
    assert "snoop sees a bypassing store" !BypassPending(c, l);
    if kind = SnpShared then
      L1RespondData(c, l, RspSharedData, l1[c].cache[l].data);
      l1[c].cache[l].state := CacheS;
    else
      L1RespondData(c, l, RspInvalidData, l1[c].cache[l].data);
      l1[c].cache[l].state := CacheI;
      undefine l1[c].cache[l].data;
      LineLost(c, l);
    end;
  case CacheE:
    if kind = SnpShared then
      L1Respond(c, l, RspShared);
      l1[c].cache[l].state := CacheS;
    else
      L1Respond(c, l, RspInvalid);
      l1[c].cache[l].state := CacheI;
      undefine l1[c].cache[l].data;
      LineLost(c, l);
    end;
  case CacheS:
    if kind = SnpShared then
      error "downgrade of a shared L1 line";
    end;
    L1Respond(c, l, RspInvalid);
    l1[c].cache[l].state := CacheI;
    undefine l1[c].cache[l].data;
    LineLost(c, l);
  case CacheI:
    switch l1[c].wb[l].state
    case WbQueued:
      cover "L1 answers from a queued WriteBack" true;
      L1RespondData(c, l, RspInvalidData, l1[c].wb[l].data);
      l1[c].wb[l].state := WbNone;
      undefine l1[c].wb[l].data;
    case WbTracked:
      cover "L1 answers data in WriteBack" true;
      L1Respond(c, l, RspInWriteBack);
    else
      L1Respond(c, l, RspInvalid);
    end;
  end;
end;

procedure FreeEntry(c: Core; l: Line);
begin
  l1[c].rrb[l].state := EntryFree;
  undefine l1[c].rrb[l].isStore;
  undefine l1[c].rrb[l].pointer;
  l1[c].rrb[l].homeSlot := SnpNone;
  undefine l1[c].rrb[l].owner;
end;

-- The free of an entry leaves no earlier than the answer of its parked
-- snoop, and ahead of any answer sent later. freeLast records that an answer
-- already in its slot goes first, and lets the L2 tell a released answer
-- from one served at once.
procedure ReportFree(c: Core; l: Line);
begin
  if inner[c][l].free then
    error "free report slot in use";
  end;
  inner[c][l].free := true;
  inner[c][l].freeLast := inner[c][l].rsp.kind != RspNone;
end;

procedure ReleaseEntries(c: Core);
var
  parked : SnoopKind;
begin
  for l: Line do
    if l1[c].rrb[l].state = EntryLive then
      if StoresDoneUpTo(c, l1[c].rrb[l].pointer) then
        parked := l1[c].rrb[l].homeSlot;
        FreeEntry(c, l);
        if parked != SnpNone then
          cover "released snoop served" true;
          L1ApplySnoop(c, l, parked);
        end;
        ReportFree(c, l);
      end;
    end;
  end;
end;

procedure JoinEntry(c: Core; l: Line; pointer: OpIndex);
begin
  cover "operation joins an existing entry" true;
  if l1[c].rrb[l].pointer < pointer then
    l1[c].rrb[l].pointer := pointer;
  end;
end;

procedure AskEntry(c: Core; i: OpIndex; isStore: boolean);
var
  l : Line;
begin
  l := l1[c].op[i].line;
  l1[c].rrb[l].state := EntryAsked;
  l1[c].rrb[l].isStore := isStore;
  l1[c].rrb[l].pointer := YoungestOlderStore(c, i);
  l1[c].rrb[l].homeSlot := SnpNone;
  l1[c].rrb[l].owner := i;
  l1[c].op[i].asked := true;
  if inner[c][l].ask != KindNone then
    error "entry request slot in use";
  end;
  if isStore then
    inner[c][l].ask := KindStore;
  else
    inner[c][l].ask := KindLoad;
  end;
end;

procedure WriteStore(c: Core; i: OpIndex);
var
  l : Line;
begin
  l := l1[c].op[i].line;
  for d: Core do
    if d != c then
      assert "store overwrites a line a remote RRB load protects" !LoadProtected(d, l);
    end;
  end;
  l1[c].cache[l].state := CacheM;
  l1[c].cache[l].data := l1[c].op[i].wdata;
  latest[l] := l1[c].op[i].wdata;
  l1[c].op[i].state := OpDone;
end;

-- ============================================================================
-- L2 procedures
-- ============================================================================

function L2Owned(c: Core; l: Line): boolean;
begin
  return l2[c][l].state = CacheE | l2[c][l].state = CacheM;
end;

function L2Permits(c: Core; l: Line; kind: ReqKind): boolean;
begin
  if kind = ReqUnique then
    return L2Owned(c, l);
  else
    return l2[c][l].state != CacheI;
  end;
end;

-- The snoop has to reach the L1 by the inclusion record
function NeedsL1(c: Core; l: Line; kind: SnoopKind): boolean;
begin
  return (kind = SnpUnique & l2[c][l].held != HeldI) |
         (kind = SnpShared & l2[c][l].held = HeldE);
end;

function MirrorMatch(c: Core; l: Line; kind: SnoopKind): boolean;
begin
  if MARK_WHERE_HELD & l2[c][l].held = HeldI then
    return false;
  end;
  return l2[c][l].mirror = KindStore |
         (l2[c][l].mirror = KindLoad & kind = SnpUnique);
end;

-- The L1 may still hold data newer than the L2 line
function L1MayBeNewer(c: Core; l: Line): boolean;
begin
  return l2[c][l].held = HeldE | l2[c][l].wbDue | inner[c][l].wb.valid |
         l1[c].wb[l].state != WbNone;
end;

procedure SendDown(c: Core; l: Line; kind: SnoopKind; marked: boolean);
begin
  if inner[c][l].snp.kind != SnpNone then
    error "second snoop of a line to the L1";
  end;
  inner[c][l].snp.kind := kind;
  inner[c][l].snp.marked := marked;
  l2[c][l].down := true;
end;

procedure FillL1(c: Core; l: Line);
var
  grant : CacheState;
begin
  assert "L2 fills the L1 with stale data" l2[c][l].data = latest[l];
  if l2[c][l].upKind = ReqUnique | L2Owned(c, l) then
    grant := CacheE;
    l2[c][l].held := HeldE;
  else
    grant := CacheS;
    l2[c][l].held := HeldS;
  end;
  if inner[c][l].fill.valid then
    error "L1 fill slot in use";
  end;
  inner[c][l].fill.valid := true;
  inner[c][l].fill.grant := grant;
  inner[c][l].fill.data := l2[c][l].data;
  l2[c][l].ackDue := true;
end;

procedure RequestHome(c: Core; l: Line);
begin
  assert "L2 request slot in use" outer[c][l].req = ReqNone;
  if l2[c][l].upKind = ReqUnique then
    outer[c][l].req := ReqUnique;
    l2[c][l].mshr := MshrUnique;
  else
    outer[c][l].req := ReqShared;
    l2[c][l].mshr := MshrShared;
  end;
end;

procedure L2Respond(c: Core; l: Line; kind: RspKind);
begin
  if outer[c][l].rsp.kind != RspNone then
    error "L2 snoop answer slot in use";
  end;
  outer[c][l].rsp.kind := kind;
  undefine outer[c][l].rsp.data;
end;

procedure L2RespondData(c: Core; l: Line; kind: RspKind; data: Value);
begin
  assert "snoop answer to the home carries stale data" data = latest[l];
  L2Respond(c, l, kind);
  outer[c][l].rsp.data := data;
end;

-- The WriteBack leaves with the eviction, so the L2 buffer is never seen
-- queued by a snoop
procedure L2Evict(c: Core; l: Line);
begin
  assert "L2 evicts a pinned line" l2[c][l].mirror = KindNone;
  assert "L2 write-back entry already in use" l2[c][l].wb = WbNone;
  if l2[c][l].state = CacheM then
    assert "L2 WriteBack slot in use" !outer[c][l].wb.valid;
    l2[c][l].wb := WbTracked;
    outer[c][l].wb.valid := true;
    outer[c][l].wb.data := l2[c][l].data;
  end;
  l2[c][l].state := CacheI;
  undefine l2[c][l].data;
  l2[c][l].held := HeldI;
end;

procedure ClearSnoop(c: Core; l: Line);
begin
  l2[c][l].snoop := SnpNone;
  l2[c][l].marked := false;
  l2[c][l].park.valid := false;
  undefine l2[c][l].park.data;
  l2[c][l].freed := false;
end;

function HasData(kind: RspKind): boolean;
begin
  return kind = RspInvalidData | kind = RspSharedData;
end;

-- The same answer with the line's data: RspShared or RspInvalid
function WithData(kind: RspKind): RspKind;
begin
  if kind = RspShared then
    return RspSharedData;
  end;
  return RspInvalidData;
end;

function SameAnswer(a: RspMsg; b: RspMsg): boolean;
begin
  return a.kind = b.kind & (!HasData(a.kind) | a.data = b.data);
end;

-- Answer of the completion pass, from the L1's answer and the L2 line as it
-- is now. A snoop that did not reach the L1, and one answered "data in
-- WriteBack" once that WriteBack is in the line, count as answered I.
function PassAnswer(c: Core; l: Line; answer: RspKind): RspMsg;
var
  out : RspMsg;
begin
  undefine out.data;
  switch l2[c][l].state
  case CacheM, CacheE:
    if l2[c][l].snoop = SnpShared & answer != RspInvalidData then
      out.kind := RspShared;
    else
      out.kind := RspInvalid;
    end;
    if l2[c][l].state = CacheM then
      out.kind := WithData(out.kind);
      out.data := l2[c][l].data;
    end;
  case CacheS:
    if l2[c][l].snoop = SnpShared then
      error "downgrade of a shared L2 line";
    end;
    out.kind := RspInvalid;
  case CacheI:
    if l2[c][l].wb = WbTracked then
      out.kind := RspInWriteBack;
    else
      out.kind := RspInvalid;
    end;
  end;
  return out;
end;

-- Forward of a marked answer, from the L1's answer and the data read at park
function ForwardAnswer(c: Core; l: Line; answer: RspMsg): RspMsg;
var
  out : RspMsg;
begin
  undefine out.data;
  if HasData(answer.kind) then
    out := answer;
  else
    if l2[c][l].snoop = SnpShared then
      out.kind := RspShared;
    else
      if answer.kind != RspInvalid then
        error "L1 answers a SnpUnique without invalidating";
      end;
      out.kind := RspInvalid;
    end;
    if l2[c][l].park.valid then
      out.kind := WithData(out.kind);
      out.data := l2[c][l].park.data;
    end;
  end;
  return out;
end;

procedure SendAnswer(c: Core; l: Line; out: RspMsg);
begin
  if HasData(out.kind) then
    L2RespondData(c, l, out.kind, out.data);
  else
    L2Respond(c, l, out.kind);
  end;
end;

-- Completion pass. A forwarded answer has already gone to the home.
procedure CompleteSnoop(c: Core; l: Line; answer: RspKind; answered: boolean);
var
  out : RspMsg;
begin
  out := PassAnswer(c, l, answer);
  if !answered then
    cover "L2 answers data in WriteBack" out.kind = RspInWriteBack;
    SendAnswer(c, l, out);
  end;
  if out.kind = RspShared | out.kind = RspSharedData then
    l2[c][l].state := CacheS;
  else
    l2[c][l].state := CacheI;
    undefine l2[c][l].data;
  end;
  ClearSnoop(c, l);
end;

procedure FinishRecall(c: Core; l: Line);
begin
  cover "recall completes" true;
  l2[c][l].recall := false;
  ClearSnoop(c, l);
  L2Evict(c, l);
end;

procedure FinishDown(c: Core; l: Line; answer: RspKind; answered: boolean);
begin
  if l2[c][l].recall then
    FinishRecall(c, l);
  else
    CompleteSnoop(c, l, answer, answered);
  end;
end;

-- ============================================================================
-- Home procedures
-- ============================================================================

function OtherPresent(l: Line; c: Core): boolean;
begin
  for d: Core do
    if d != c & home[l].present[d] then
      return true;
    end;
  end;
  return false;
end;

function HomeWaiting(l: Line): boolean;
begin
  for d: Core do
    if home[l].snoopOut[d] | home[l].wbDue[d] then
      return true;
    end;
  end;
  return false;
end;

procedure SendFill(l: Line);
var
  c     : Core;
  grant : CacheState;
begin
  c := home[l].requester;
  assert "home data is stale" home[l].mem = latest[l];
  if home[l].kind = ReqUnique | !OtherPresent(l, c) then
    grant := CacheE;
    for d: Core do
      home[l].present[d] := false;
    end;
    home[l].dir := DirE;
  else
    grant := CacheS;
    home[l].dir := DirS;
  end;
  home[l].present[c] := true;
  if outer[c][l].fill.valid then
    error "L2 fill slot in use";
  end;
  outer[c][l].fill.valid := true;
  outer[c][l].fill.grant := grant;
  outer[c][l].fill.data := home[l].mem;
  home[l].ackDue := true;
end;

procedure EndTransaction(l: Line);
begin
  home[l].busy := false;
  undefine home[l].requester;
  home[l].kind := ReqNone;
  for d: Core do
    home[l].snoopOut[d] := false;
    home[l].wbDue[d] := false;
    home[l].wbSeen[d] := false;
  end;
  home[l].ackDue := false;
end;

-- ============================================================================
-- Start states, one per litmus program
-- ============================================================================

procedure SetOp(c: Core; i: OpIndex; kind: OpKind; l: Line; data: Value);
begin
  l1[c].op[i].kind := kind;
  l1[c].op[i].line := l;
  if kind = OpStore then
    l1[c].op[i].wdata := data;
  end;
end;

procedure SetFence(c: Core; i: OpIndex);
begin
  l1[c].op[i].kind := OpFence;
end;

ruleset t: Test do
  startstate "litmus"
  begin
    test := t;
    evictions := 0;
    idle := false;
    for c: Core do
      for i: OpIndex do
        l1[c].op[i].kind := OpNop;
        undefine l1[c].op[i].line;
        undefine l1[c].op[i].wdata;
        l1[c].op[i].state := OpWaiting;
        undefine l1[c].op[i].rdata;
        undefine l1[c].op[i].lost;
        l1[c].op[i].asked := false;
        l1[c].op[i].refused := false;
      end;
      for l: Line do
        l1[c].cache[l].state := CacheI;
        undefine l1[c].cache[l].data;
        l1[c].mshr[l] := MshrIdle;
        l1[c].wb[l].state := WbNone;
        undefine l1[c].wb[l].data;
        FreeEntry(c, l);

        l2[c][l].state := CacheI;
        undefine l2[c][l].data;
        l2[c][l].held := HeldI;
        l2[c][l].upKind := ReqNone;
        l2[c][l].ackDue := false;
        l2[c][l].mshr := MshrIdle;
        l2[c][l].wb := WbNone;
        ClearSnoop(c, l);
        l2[c][l].recall := false;
        l2[c][l].down := false;
        l2[c][l].wbDue := false;
        l2[c][l].wbSeen := false;
        l2[c][l].mirror := KindNone;

        inner[c][l].req := ReqNone;
        inner[c][l].wb.valid := false;
        undefine inner[c][l].wb.data;
        inner[c][l].ask := KindNone;
        inner[c][l].free := false;
        inner[c][l].freeLast := false;
        inner[c][l].rsp.kind := RspNone;
        undefine inner[c][l].rsp.data;
        inner[c][l].ack := false;
        inner[c][l].snp.kind := SnpNone;
        inner[c][l].snp.marked := false;
        inner[c][l].fill.valid := false;
        undefine inner[c][l].fill.grant;
        undefine inner[c][l].fill.data;
        inner[c][l].wbAck := false;
        inner[c][l].answer := AnswerNone;

        outer[c][l].req := ReqNone;
        outer[c][l].wb.valid := false;
        undefine outer[c][l].wb.data;
        outer[c][l].rsp.kind := RspNone;
        undefine outer[c][l].rsp.data;
        outer[c][l].snp := SnpNone;
        outer[c][l].fill.valid := false;
        undefine outer[c][l].fill.grant;
        undefine outer[c][l].fill.data;
        outer[c][l].wbAck := false;
      end;
    end;
    for l: Line do
      home[l].dir := DirI;
      for d: Core do
        home[l].present[d] := false;
      end;
      home[l].mem := 0;
      latest[l] := 0;
      EndTransaction(l);
    end;

    -- Core 0 starts with y dirty in its L1, so that its entry request, a
    -- home snoop and its L1 WriteBack can all meet on y
    home[1].dir := DirE;
    home[1].present[0] := true;
    l2[0][1].state := CacheE;
    l2[0][1].data := 0;
    l2[0][1].held := HeldE;
    l1[0].cache[1].state := CacheM;
    l1[0].cache[1].data := 0;

    switch t
    case 0:
      -- Message passing, the writer's second store through a store entry
      SetOp(0, 0, OpStore, 0, 1);
      SetOp(0, 1, OpStore, 1, 1);
      SetOp(1, 0, OpLoad, 1, 0);
      SetOp(1, 1, OpLoad, 0, 0);
    case 1:
      -- Store buffering with fences, core 0's load through a load entry
      SetOp(0, 0, OpStore, 0, 1);
      SetFence(0, 1);
      SetOp(0, 2, OpLoad, 1, 0);
      SetOp(1, 0, OpStore, 1, 1);
      SetFence(1, 1);
      SetOp(1, 2, OpLoad, 0, 0);
    end;
  end;
end;

-- ============================================================================
-- L1 core side
-- ============================================================================

ruleset c: Core do

  ruleset i: OpIndex do

    rule "load performs"
      IsLoad(c, i) & l1[c].op[i].state = OpWaiting &
      (ForwardSource(c, i) | l1[c].cache[l1[c].op[i].line].state != CacheI)
    ==>
    var
      l : Line;
    begin
      l := l1[c].op[i].line;
      if ForwardSource(c, i) then
        for s: OpIndex do
          if s < i & StoreIncomplete(c, s) then
            if l1[c].op[s].line = l then
              l1[c].op[i].rdata := l1[c].op[s].wdata;
            end;
          end;
        end;
      else
        assert "load reads stale data" l1[c].cache[l].data = latest[l];
        l1[c].op[i].rdata := l1[c].cache[l].data;
      end;
      l1[c].op[i].state := OpPerformed;
      l1[c].op[i].lost := false;
    end;

    rule "load completes"
      IsLoad(c, i) & l1[c].op[i].state = OpPerformed & !l1[c].op[i].asked &
      !FenceHeld(c, i) & OlderLoadsPerformed(c, i)
    ==>
    begin
      l1[c].op[i].state := OpDone;
      undefine l1[c].op[i].lost;
    end;

    rule "load joins an entry"
      IsLoad(c, i) & l1[c].op[i].state = OpPerformed & !l1[c].op[i].asked &
      FenceHeld(c, i) & OlderLoadsPerformed(c, i) & !l1[c].op[i].lost &
      l1[c].cache[l1[c].op[i].line].state != CacheI &
      AboveOlderStores(c, i) & EntryJoinable(c, l1[c].op[i].line)
    ==>
    begin
      JoinEntry(c, l1[c].op[i].line, YoungestOlderStore(c, i));
      l1[c].op[i].state := OpDone;
      undefine l1[c].op[i].lost;
    end;

    rule "load asks for an entry"
      IsLoad(c, i) & l1[c].op[i].state = OpPerformed & !l1[c].op[i].asked &
      !l1[c].op[i].refused &
      FenceHeld(c, i) & OlderLoadsPerformed(c, i) & !l1[c].op[i].lost &
      l1[c].cache[l1[c].op[i].line].state != CacheI &
      AboveOlderStores(c, i) & EntryAskable(c, l1[c].op[i].line)
    ==>
    begin
      cover "load asks for an entry" true;
      AskEntry(c, i, false);
    end;

    rule "store drains"
      IsStore(c, i) & l1[c].op[i].state = OpWaiting & !l1[c].op[i].asked &
      Committed(c, i) & Owned(c, l1[c].op[i].line) &
      !OlderStoresIncomplete(c, i)
    ==>
    begin
      WriteStore(c, i);
      ReleaseEntries(c);
    end;

    rule "store joins an entry"
      IsStore(c, i) & l1[c].op[i].state = OpWaiting & !l1[c].op[i].asked &
      !l1[c].op[i].refused & Committed(c, i) & Owned(c, l1[c].op[i].line) &
      OlderStoresIncomplete(c, i) & AboveOlderStores(c, i) &
      EntryJoinable(c, l1[c].op[i].line) & l1[c].rrb[l1[c].op[i].line].isStore
    ==>
    begin
      JoinEntry(c, l1[c].op[i].line, YoungestOlderStore(c, i));
      WriteStore(c, i);
    end;

    rule "store asks for an entry"
      IsStore(c, i) & l1[c].op[i].state = OpWaiting & !l1[c].op[i].asked &
      !l1[c].op[i].refused & Committed(c, i) & Owned(c, l1[c].op[i].line) &
      OlderStoresIncomplete(c, i) & AboveOlderStores(c, i) &
      EntryAskable(c, l1[c].op[i].line)
    ==>
    begin
      cover "store asks for an entry" true;
      AskEntry(c, i, true);
    end;

  end;

-- ============================================================================
-- L1 coherence side
-- ============================================================================

  ruleset l: Line do

    rule "L1 requests shared"
      LoadWanted(c, l) & l1[c].cache[l].state = CacheI &
      l1[c].mshr[l] = MshrIdle & l1[c].wb[l].state = WbNone
    ==>
    begin
      assert "L1 request slot in use" inner[c][l].req = ReqNone;
      inner[c][l].req := ReqShared;
      l1[c].mshr[l] := MshrShared;
    end;

    rule "L1 requests unique"
      StoreWanted(c, l) &
      (l1[c].cache[l].state = CacheI | l1[c].cache[l].state = CacheS) &
      l1[c].mshr[l] = MshrIdle & l1[c].wb[l].state = WbNone
    ==>
    begin
      assert "L1 request slot in use" inner[c][l].req = ReqNone;
      inner[c][l].req := ReqUnique;
      l1[c].mshr[l] := MshrUnique;
    end;

    rule "L1 fill arrives"
      inner[c][l].fill.valid
    ==>
    begin
      if l1[c].mshr[l] = MshrIdle then
        error "unexpected L1 fill";
      end;
      if Owned(c, l) then
        error "L1 fill to an owned line";
      end;
      assert "L1 fill carries stale data" inner[c][l].fill.data = latest[l];
      l1[c].cache[l].state := inner[c][l].fill.grant;
      l1[c].cache[l].data := inner[c][l].fill.data;
      assert "L1 CompAck slot in use" !inner[c][l].ack;
      inner[c][l].ack := true;
      l1[c].mshr[l] := MshrIdle;
      inner[c][l].fill.valid := false;
      undefine inner[c][l].fill.grant;
      undefine inner[c][l].fill.data;
    end;

    rule "L1 evicts"
      evictions < EVICTIONS &
      l1[c].cache[l].state != CacheI & l1[c].mshr[l] = MshrIdle &
      l1[c].rrb[l].state != EntryLive &
      (!ENTRY_REQUEST_PINS | l1[c].rrb[l].state = EntryFree)
    ==>
    begin
      evictions := evictions + 1;
      L1Evict(c, l);
    end;

    rule "L1 sends WriteBack"
      l1[c].wb[l].state = WbQueued
    ==>
    begin
      assert "L1 WriteBack slot in use" !inner[c][l].wb.valid;
      inner[c][l].wb.valid := true;
      inner[c][l].wb.data := l1[c].wb[l].data;
      l1[c].wb[l].state := WbTracked;
      undefine l1[c].wb[l].data;
    end;

    rule "L1 WbAck arrives"
      inner[c][l].wbAck
    ==>
    begin
      if l1[c].wb[l].state != WbTracked then
        error "unexpected L1 WbAck";
      end;
      l1[c].wb[l].state := WbNone;
      inner[c][l].wbAck := false;
    end;

    rule "entry answer arrives"
      inner[c][l].answer != AnswerNone
    ==>
    var
      i      : OpIndex;
      parked : SnoopKind;
    begin
      if l1[c].rrb[l].state != EntryAsked then
        error "unexpected entry answer";
      end;
      i := l1[c].rrb[l].owner;
      if inner[c][l].answer = AnswerGrant then
        cover "entry granted" true;
        cover "entry granted with a snoop parked" l1[c].rrb[l].homeSlot != SnpNone;
        l1[c].rrb[l].state := EntryLive;
        undefine l1[c].rrb[l].owner;
        if l1[c].op[i].asked then
          l1[c].op[i].asked := false;
          if IsStore(c, i) then
            if !Owned(c, l) then
              error "grant for a line the L1 does not own";
            end;
            WriteStore(c, i);
          else
            if l1[c].cache[l].state = CacheI then
              error "grant for a line the L1 does not hold";
            end;
            l1[c].op[i].state := OpDone;
            undefine l1[c].op[i].lost;
          end;
        end;
        ReleaseEntries(c);
      else
        cover "entry refused" true;
        parked := l1[c].rrb[l].homeSlot;
        FreeEntry(c, l);
        if l1[c].op[i].asked then
          l1[c].op[i].asked := false;
          l1[c].op[i].refused := true;
        end;
        if parked != SnpNone then
          L1ApplySnoop(c, l, parked);
        end;
      end;
      inner[c][l].answer := AnswerNone;
    end;

    rule "L1 snoop arrives"
      inner[c][l].snp.kind != SnpNone
    ==>
    var
      kind   : SnoopKind;
      marked : boolean;
    begin
      kind := inner[c][l].snp.kind;
      marked := inner[c][l].snp.marked;
      inner[c][l].snp.kind := SnpNone;
      inner[c][l].snp.marked := false;
      if inner[c][l].fill.valid then
        error "snoop before CompAck";
      end;
      if marked &
         (l1[c].rrb[l].state = EntryLive |
          (MARKED_PARKS_ON_REQUEST & l1[c].rrb[l].state = EntryAsked)) then
        if l1[c].rrb[l].homeSlot != SnpNone then
          error "second snoop for a parked line";
        end;
        if kind = SnpShared & !l1[c].rrb[l].isStore then
          error "downgrade marked for a load entry";
        end;
        cover "SnpUnique parks on a load entry" kind = SnpUnique & !l1[c].rrb[l].isStore;
        cover "SnpShared parks on a store entry" kind = SnpShared;
        cover "marked snoop parks on an asked entry" l1[c].rrb[l].state = EntryAsked;
        l1[c].rrb[l].homeSlot := kind;
      else
        cover "marked snoop served at once" marked;
        L1ApplySnoop(c, l, kind);
      end;
    end;

-- ============================================================================
-- L2, facing the L1
-- ============================================================================

    rule "L2 takes L1 read request"
      inner[c][l].req != ReqNone & l2[c][l].upKind = ReqNone &
      !l2[c][l].ackDue & l2[c][l].snoop = SnpNone & !l2[c][l].recall
    ==>
    begin
      l2[c][l].upKind := inner[c][l].req;
      inner[c][l].req := ReqNone;
      if l2[c][l].held = HeldE |
         (l2[c][l].upKind = ReqShared & l2[c][l].held = HeldS) then
        -- The L1 dropped a clean copy without a message
        cover "L1 asks again after a silent drop" true;
        l2[c][l].held := HeldI;
      end;
      if l2[c][l].mshr = MshrIdle & L2Permits(c, l, l2[c][l].upKind) then
        FillL1(c, l);
      elsif l2[c][l].mshr = MshrIdle & l2[c][l].wb = WbNone then
        RequestHome(c, l);
      end;
    end;

    rule "L2 fills L1"
      l2[c][l].upKind != ReqNone & !l2[c][l].ackDue &
      l2[c][l].mshr = MshrIdle & l2[c][l].snoop = SnpNone & !l2[c][l].recall &
      L2Permits(c, l, l2[c][l].upKind)
    ==>
    begin
      FillL1(c, l);
    end;

    rule "L2 requests from home"
      l2[c][l].upKind != ReqNone & !l2[c][l].ackDue &
      l2[c][l].mshr = MshrIdle & l2[c][l].wb = WbNone &
      !L2Permits(c, l, l2[c][l].upKind)
    ==>
    begin
      RequestHome(c, l);
    end;

    rule "L2 takes CompAck"
      inner[c][l].ack
    ==>
    begin
      if !l2[c][l].ackDue then
        error "unexpected L1 CompAck";
      end;
      l2[c][l].ackDue := false;
      l2[c][l].upKind := ReqNone;
      inner[c][l].ack := false;
    end;

    -- Taken whatever the state of the line, as the home does
    rule "L2 takes L1 WriteBack"
      inner[c][l].wb.valid
    ==>
    begin
      if l2[c][l].held != HeldE & !l2[c][l].wbDue then
        error "unexpected L1 WriteBack";
      end;
      if !L2Owned(c, l) then
        error "L1 WriteBack to a line the L2 does not own";
      end;
      assert "L1 WriteBack carries stale data" inner[c][l].wb.data = latest[l];
      l2[c][l].data := inner[c][l].wb.data;
      l2[c][l].state := CacheM;
      l2[c][l].held := HeldI;
      if l2[c][l].wbDue then
        cover "L2 takes WriteBack after its snoop answer" true;
        l2[c][l].wbDue := false;
        FinishDown(c, l, RspInvalid, false);
      elsif l2[c][l].down then
        cover "L2 takes WriteBack ahead of its snoop answer" true;
        cover "L2 takes WriteBack while a marked snoop is out" l2[c][l].marked;
        l2[c][l].wbSeen := true;
      end;
      inner[c][l].wb.valid := false;
      undefine inner[c][l].wb.data;
      if inner[c][l].wbAck then
        error "L1 WbAck slot in use";
      end;
      inner[c][l].wbAck := true;
    end;

    -- A free report sent ahead of the answer is taken first
    rule "L2 takes L1 snoop answer"
      inner[c][l].rsp.kind != RspNone &
      (!inner[c][l].free | inner[c][l].freeLast)
    ==>
    var
      answer   : RspMsg;
      kind     : RspKind;
      released : boolean;
      forward  : boolean;
      out      : RspMsg;
    begin
      if !l2[c][l].down then
        error "unexpected L1 snoop answer";
      end;
      answer := inner[c][l].rsp;
      kind := answer.kind;
      l2[c][l].down := false;
      inner[c][l].freeLast := false;

      -- Released unless the entry's free arrived since the first pass
      released := l2[c][l].marked & !l2[c][l].freed;
      forward := l2[c][l].marked & kind != RspInWriteBack &
                 (released | !AT_ONCE_AS_PLAIN_SNOOP);
      if released then
        cover "released answer forwarded" true;
        assert "released answer finds the L2 line changed since the park read"
          (l2[c][l].state = CacheM) = l2[c][l].park.valid &
          (!l2[c][l].park.valid | l2[c][l].data = l2[c][l].park.data);
        assert "released answer in WriteBack" kind != RspInWriteBack;
      end;
      cover "answer served at once completed as a plain snoop"
        l2[c][l].marked & !released & !forward;

      if HasData(kind) then
        if !L2Owned(c, l) then
          error "L1 dirty answer for a line the L2 does not own";
        end;
        assert "L1 snoop answer carries stale data" answer.data = latest[l];
        l2[c][l].data := answer.data;
        l2[c][l].state := CacheM;
      end;

      if !l2[c][l].recall & l2[c][l].snoop = SnpShared &
         (kind = RspShared | kind = RspSharedData) then
        l2[c][l].held := HeldS;
      else
        l2[c][l].held := HeldI;
      end;

      if kind = RspInWriteBack then
        if l2[c][l].wbSeen then
          l2[c][l].wbSeen := false;
        else
          l2[c][l].wbDue := true;
        end;
      else
        l2[c][l].wbSeen := false;
      end;

      if forward then
        out := ForwardAnswer(c, l, answer);
        if released then
          assert "forward differs from the completion pass"
            SameAnswer(out, PassAnswer(c, l, kind));
        end;
        SendAnswer(c, l, out);
      end;

      inner[c][l].rsp.kind := RspNone;
      undefine inner[c][l].rsp.data;
      if !l2[c][l].wbDue then
        FinishDown(c, l, kind, forward);
      end;
    end;

    rule "L2 takes entry request"
      inner[c][l].ask != KindNone
    ==>
    var
      holds : boolean;
    begin
      if l2[c][l].mirror != KindNone then
        error "entry request for a line with a mirror entry";
      end;
      if inner[c][l].ask = KindStore then
        holds := l2[c][l].held = HeldE;
      else
        holds := l2[c][l].held != HeldI;
      end;
      if inner[c][l].answer != AnswerNone then
        error "entry answer slot in use";
      end;
      if holds & l2[c][l].snoop = SnpNone & !l2[c][l].recall &
         !(GRANT_AFTER_COMPACK & l2[c][l].ackDue) then
        l2[c][l].mirror := inner[c][l].ask;
        inner[c][l].answer := AnswerGrant;
      else
        cover "entry refused for a snoop in progress" l2[c][l].snoop != SnpNone;
        cover "entry refused for a recall in progress" l2[c][l].recall;
        cover "entry refused for a line the L1 left" !holds;
        cover "entry refused before the L1 CompAck" holds & l2[c][l].ackDue;
        inner[c][l].answer := AnswerRefuse;
      end;
      inner[c][l].ask := KindNone;
    end;

    -- An answer sent ahead of the free is taken first
    rule "L2 takes free report"
      inner[c][l].free &
      (inner[c][l].rsp.kind = RspNone | !inner[c][l].freeLast)
    ==>
    begin
      if l2[c][l].mirror = KindNone then
        error "free report without a mirror entry";
      end;
      l2[c][l].mirror := KindNone;
      if l2[c][l].marked then
        cover "entry free arrives while its marked snoop is out" true;
        l2[c][l].freed := true;
      end;
      inner[c][l].free := false;
      inner[c][l].freeLast := false;
    end;

-- ============================================================================
-- L2, facing the home
-- ============================================================================

    rule "L2 takes home fill"
      outer[c][l].fill.valid
    ==>
    begin
      if l2[c][l].mshr = MshrIdle then
        error "unexpected L2 fill";
      end;
      if L2Owned(c, l) then
        error "L2 fill to an owned line";
      end;
      assert "L2 fill carries stale data" outer[c][l].fill.data = latest[l];
      l2[c][l].state := outer[c][l].fill.grant;
      l2[c][l].data := outer[c][l].fill.data;
      l2[c][l].mshr := MshrIdle;
      outer[c][l].fill.valid := false;
      undefine outer[c][l].fill.grant;
      undefine outer[c][l].fill.data;

      -- The L1 fill and the CompAck leave with the install. The home takes
      -- the CompAck at once, and its later steps may still wait any time.
      if !home[l].busy | !home[l].ackDue | home[l].requester != c then
        error "unexpected CompAck at the home";
      end;
      EndTransaction(l);
      if l2[c][l].upKind != ReqNone & !l2[c][l].ackDue &
         l2[c][l].snoop = SnpNone & !l2[c][l].recall then
        FillL1(c, l);
      end;
    end;

    rule "L2 looks up home snoop"
      outer[c][l].snp != SnpNone &
      (l2[c][l].snoop != SnpNone |
       (!l2[c][l].recall &
        !(l2[c][l].ackDue &
          (NeedsL1(c, l, outer[c][l].snp) | MirrorMatch(c, l, outer[c][l].snp)))))
    ==>
    var
      kind : SnoopKind;
    begin
      if l2[c][l].snoop != SnpNone then
        error "second home snoop of a line in service";
      end;
      kind := outer[c][l].snp;
      outer[c][l].snp := SnpNone;
      l2[c][l].snoop := kind;
      if MirrorMatch(c, l, kind) then
        cover "home snoop marked" true;
        l2[c][l].marked := true;
        if l2[c][l].state = CacheM then
          l2[c][l].park.valid := true;
          l2[c][l].park.data := l2[c][l].data;
        end;
        SendDown(c, l, kind, true);
      elsif NeedsL1(c, l, kind) then
        cover "home snoop sent on to the L1" true;
        SendDown(c, l, kind, false);
      else
        CompleteSnoop(c, l, RspInvalid, false);
      end;
    end;

    -- The victim choice skips pinned lines, so the L2 never parks its own
    -- replacement
    rule "L2 evicts"
      evictions < EVICTIONS & l2[c][l].state != CacheI &
      l2[c][l].mirror = KindNone & l2[c][l].upKind = ReqNone &
      !l2[c][l].ackDue & l2[c][l].snoop = SnpNone & !l2[c][l].recall &
      l2[c][l].mshr = MshrIdle & l2[c][l].wb = WbNone
    ==>
    begin
      evictions := evictions + 1;
      if l2[c][l].held != HeldI then
        cover "L2 recalls a line from the L1" true;
        l2[c][l].recall := true;
        SendDown(c, l, SnpUnique, false);
      else
        L2Evict(c, l);
      end;
    end;

    rule "L2 WbAck arrives"
      outer[c][l].wbAck
    ==>
    begin
      if l2[c][l].wb != WbTracked then
        error "unexpected L2 WbAck";
      end;
      l2[c][l].wb := WbNone;
      outer[c][l].wbAck := false;
    end;

  end;
end;

-- ============================================================================
-- Home
-- ============================================================================

ruleset l: Line do
  ruleset c: Core do

    rule "home starts read"
      outer[c][l].req != ReqNone & !home[l].busy
    ==>
    var
      snooped : boolean;
    begin
      home[l].busy := true;
      home[l].requester := c;
      home[l].kind := outer[c][l].req;
      outer[c][l].req := ReqNone;
      if home[l].dir = DirE & home[l].present[c] then
        -- requester dropped its clean exclusive copy
        home[l].present[c] := false;
        home[l].dir := DirI;
      end;
      snooped := false;
      for d: Core do
        if d != c & home[l].present[d] then
          if home[l].kind = ReqUnique | home[l].dir = DirE then
            if outer[d][l].snp != SnpNone then
              error "second home snoop in flight";
            end;
            if home[l].kind = ReqUnique then
              outer[d][l].snp := SnpUnique;
            else
              outer[d][l].snp := SnpShared;
            end;
            home[l].snoopOut[d] := true;
            snooped := true;
          end;
        end;
      end;
      if !snooped then
        SendFill(l);
      end;
    end;

    rule "home takes snoop answer"
      outer[c][l].rsp.kind != RspNone
    ==>
    begin
      if !home[l].busy | !home[l].snoopOut[c] then
        error "unexpected snoop answer at the home";
      end;
      switch outer[c][l].rsp.kind
      case RspInvalid:
        home[l].present[c] := false;
      case RspShared:
      case RspInvalidData:
        home[l].mem := outer[c][l].rsp.data;
        home[l].present[c] := false;
      case RspSharedData:
        home[l].mem := outer[c][l].rsp.data;
      case RspInWriteBack:
        home[l].present[c] := false;
        if !home[l].wbSeen[c] then
          home[l].wbDue[c] := true;
        end;
      end;
      home[l].snoopOut[c] := false;
      outer[c][l].rsp.kind := RspNone;
      undefine outer[c][l].rsp.data;
      if !HomeWaiting(l) then
        SendFill(l);
      end;
    end;

    rule "home takes WriteBack"
      outer[c][l].wb.valid
    ==>
    begin
      assert "L2 WriteBack carries stale data" outer[c][l].wb.data = latest[l];
      if home[l].busy & (home[l].snoopOut[c] | home[l].wbDue[c]) then
        home[l].mem := outer[c][l].wb.data;
        home[l].present[c] := false;
        if home[l].wbDue[c] then
          home[l].wbDue[c] := false;
        else
          home[l].wbSeen[c] := true;
        end;
        if !HomeWaiting(l) then
          SendFill(l);
        end;
      elsif home[l].dir = DirE & home[l].present[c] then
        home[l].mem := outer[c][l].wb.data;
        home[l].present[c] := false;
        home[l].dir := DirI;
      else
        error "unexpected WriteBack at the home";
      end;
      outer[c][l].wb.valid := false;
      undefine outer[c][l].wb.data;
      if outer[c][l].wbAck then
        error "L2 WbAck slot in use";
      end;
      outer[c][l].wbAck := true;
    end;

  end;
end;

-- Keeps the final state from counting as stuck
rule "idle"
  AllDone()
==>
begin
  idle := !idle;
end;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "single writer"
  forall l: Line do
    forall c: Core do
      (Owned(c, l) | L2Owned(c, l)) ->
      forall d: Core do
        d = c | (l1[d].cache[l].state = CacheI & l2[d][l].state = CacheI)
      end
    end
  end;

invariant "L2 includes the L1"
  forall c: Core do
    forall l: Line do
      (l1[c].cache[l].state != CacheI -> l2[c][l].state != CacheI) &
      (Owned(c, l) -> L2Owned(c, l))
    end
  end;

invariant "inclusion record covers the L1"
  forall c: Core do
    forall l: Line do
      (l1[c].cache[l].state != CacheI -> l2[c][l].held != HeldI) &
      (Owned(c, l) -> l2[c][l].held = HeldE)
    end
  end;

invariant "L1 copies hold the latest value"
  forall c: Core do
    forall l: Line do
      l1[c].cache[l].state != CacheI -> l1[c].cache[l].data = latest[l]
    end
  end;

invariant "L2 copies hold the latest value"
  forall c: Core do
    forall l: Line do
      (l2[c][l].state != CacheI & !L1MayBeNewer(c, l)) ->
      l2[c][l].data = latest[l]
    end
  end;

invariant "home records every L2 copy"
  forall c: Core do
    forall l: Line do
      l2[c][l].state != CacheI -> home[l].present[c]
    end
  end;

-- A line that no L2 owns has its latest value at the home, or on its way
invariant "home holds the latest value of a line no L2 owns"
  forall l: Line do
    (forall c: Core do
       !L2Owned(c, l) & !outer[c][l].wb.valid & !HasData(outer[c][l].rsp.kind)
     end) -> home[l].mem = latest[l]
  end;

invariant "no entry without an older incomplete store"
  forall c: Core do
    forall l: Line do
      l1[c].rrb[l].state = EntryLive -> !StoresDoneUpTo(c, l1[c].rrb[l].pointer)
    end
  end;

invariant "entries only for lines in the cache"
  forall c: Core do
    forall l: Line do
      l1[c].rrb[l].state = EntryLive ->
      (l1[c].cache[l].state != CacheI & l2[c][l].state != CacheI)
    end
  end;

invariant "every entry mirrored in the L2"
  forall c: Core do
    forall l: Line do
      l1[c].rrb[l].state = EntryLive ->
      ((l1[c].rrb[l].isStore & l2[c][l].mirror = KindStore) |
       (!l1[c].rrb[l].isStore & l2[c][l].mirror = KindLoad))
    end
  end;

invariant "RRB capacity"
  forall c: Core do
    EntryCountOf(c) <= RRB_ENTRIES
  end;

invariant "message passing outcome"
  (test = 0 & LoadsDone(1)) ->
  !(l1[1].op[0].rdata = 1 & l1[1].op[1].rdata = 0);

invariant "store buffering outcome"
  (test = 1 & LoadsDone(0) & LoadsDone(1)) ->
  !(l1[0].op[2].rdata = 0 & l1[1].op[2].rdata = 0);

liveness "work completes"
  !CHECK_PROGRESS | AllDone();
