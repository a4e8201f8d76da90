-- ============================================================================
-- grf_msg.m
-- Coherence messages, store buffers and request reordering
-- ============================================================================

const
  AGENT_COUNT         : 2;
  LINE_COUNT          : 3;
  OP_COUNT            : 4;
  RRB_ENTRIES         : 2;
  VALUE_MAX           : 2;
  TEST_COUNT          : 6;
  PARK_TEST           : 5;
  NO_LINE             : LINE_COUNT;
  EVICTIONS           : 1;

  -- Rule switches (false brings back the failure each one fixes)
  LOADS_PERFORMED_FIRST   : true;
  SQUASH_HELD_LOADS       : true;
  HOME_TAKES_WRITEBACK    : true;
  PARK_LIMITED            : true;

  -- The progress property needs rumur's liveness pass, which runs on one
  -- thread after the search. Set it to false for a quick run, which still
  -- reports deadlocks.
  CHECK_PROGRESS          : true;

type
  Agent       : 0..AGENT_COUNT-1;
  Line        : 0..LINE_COUNT-1;
  OpIndex     : 0..OP_COUNT-1;
  Value       : 0..VALUE_MAX;
  Test        : 0..TEST_COUNT-1;
  EntryCount  : 0..LINE_COUNT;
  EvictCount  : 0..EVICTIONS;
  LineSlot    : 0..LINE_COUNT;

  CacheState  : enum {CacheI, CacheS, CacheE, CacheM};
  OpKind      : enum {OpNop, OpLoad, OpStore, OpFence};
  OpState     : enum {OpWaiting, OpPerformed, OpDone};
  WbState     : enum {WbNone, WbQueued, WbTracked};
  MshrState   : enum {MshrIdle, MshrShared, MshrUnique};
  SnoopKind   : enum {SnpNone, SnpShared, SnpUnique};
  ReqKind     : enum {ReqNone, ReqShared, ReqUnique};
  RspKind     : enum {RspNone, RspInvalid, RspShared, RspInvalidData,
                      RspSharedData, RspInWriteBack};
  DirState    : enum {DirI, DirS, DirE};

  Op : record
    kind      : OpKind;
    line      : Line;
    wdata     : Value;
    state     : OpState;
    rdata     : Value;
    lost      : boolean;
  end;

  CacheLine : record
    state     : CacheState;
    data      : Value;
  end;

  WbEntry : record
    state     : WbState;
    data      : Value;
  end;

  -- One entry per line at most, so entries are indexed by line
  RrbEntry : record
    valid     : boolean;
    isStore   : boolean;
    pointer   : OpIndex;
    homeSlot  : SnoopKind;
    replSlot  : boolean;
  end;

  AgentState : record
    op        : array [OpIndex] of Op;
    cache     : array [Line] of CacheLine;
    mshr      : array [Line] of MshrState;
    wb        : array [Line] of WbEntry;
    rrb       : array [Line] of RrbEntry;
    fillOn    : array [Line] of LineSlot;
    parkSpent : array [Line] of boolean;
  end;

  -- Channel slots. The protocol keeps at most one message of each kind per
  -- agent and line in flight, so a slot per kind models an unordered channel.
  DataMsg : record
    valid     : boolean;
    data      : Value;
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

  HomeLine : record
    dir       : DirState;
    present   : array [Agent] of boolean;
    mem       : Value;
    busy      : boolean;
    requester : Agent;
    kind      : ReqKind;
    snoopOut  : array [Agent] of boolean;
    wbDue     : array [Agent] of boolean;
    wbSeen    : array [Agent] of boolean;
    ackDue    : boolean;
  end;

var
  test      : Test;
  agent     : array [Agent] of AgentState;
  home      : array [Line] of HomeLine;

  reqRead   : array [Agent] of array [Line] of ReqKind;
  reqWb     : array [Agent] of array [Line] of DataMsg;
  rsp       : array [Agent] of array [Line] of RspMsg;
  compAck   : array [Agent] of array [Line] of boolean;
  snp       : array [Agent] of array [Line] of SnoopKind;
  fill      : array [Agent] of array [Line] of FillMsg;
  wbAck     : array [Agent] of array [Line] of boolean;

  latest    : array [Line] of Value;
  evictions : EvictCount;
  idle      : boolean;

-- ============================================================================
-- Program queries
-- ============================================================================

function IsStore(a: Agent; i: OpIndex): boolean;
begin
  return agent[a].op[i].kind = OpStore;
end;

function IsLoad(a: Agent; i: OpIndex): boolean;
begin
  return agent[a].op[i].kind = OpLoad;
end;

function StoreIncomplete(a: Agent; i: OpIndex): boolean;
begin
  return IsStore(a, i) & agent[a].op[i].state != OpDone;
end;

function FenceHeld(a: Agent; i: OpIndex): boolean;
begin
  for f: OpIndex do
    if f < i & agent[a].op[f].kind = OpFence then
      for s: OpIndex do
        if s < f & StoreIncomplete(a, s) then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function OlderLoadsPerformed(a: Agent; i: OpIndex): boolean;
begin
  for j: OpIndex do
    if j < i & IsLoad(a, j) & agent[a].op[j].state = OpWaiting then
      return false;
    end;
  end;
  return true;
end;

function OlderStoresIncomplete(a: Agent; i: OpIndex): boolean;
begin
  for s: OpIndex do
    if s < i & StoreIncomplete(a, s) then
      return true;
    end;
  end;
  return false;
end;

-- Address rule against every older incomplete store
function AboveOlderStores(a: Agent; i: OpIndex): boolean;
begin
  for s: OpIndex do
    if s < i & StoreIncomplete(a, s) then
      if !(agent[a].op[s].line < agent[a].op[i].line) then
        return false;
      end;
    end;
  end;
  return true;
end;

function YoungestOlderStore(a: Agent; i: OpIndex): OpIndex;
var
  youngest : OpIndex;
begin
  youngest := 0;
  for s: OpIndex do
    if s < i & IsStore(a, s) then
      youngest := s;
    end;
  end;
  return youngest;
end;

function StoresDoneUpTo(a: Agent; p: OpIndex): boolean;
begin
  for s: OpIndex do
    if s <= p & StoreIncomplete(a, s) then
      return false;
    end;
  end;
  return true;
end;

function EntryCountOf(a: Agent): EntryCount;
var
  count : EntryCount;
begin
  count := 0;
  for l: Line do
    if agent[a].rrb[l].valid then
      count := count + 1;
    end;
  end;
  return count;
end;

function EntryUsable(a: Agent; l: Line): boolean;
begin
  if agent[a].rrb[l].valid then
    return agent[a].rrb[l].homeSlot = SnpNone & !agent[a].rrb[l].replSlot;
  else
    return EntryCountOf(a) < RRB_ENTRIES;
  end;
end;

-- A store written into line l while an older store is still incomplete
function BypassPending(a: Agent; l: Line): boolean;
begin
  for s: OpIndex do
    if IsStore(a, s) & agent[a].op[s].state = OpDone & agent[a].op[s].line = l then
      if OlderStoresIncomplete(a, s) then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A load completed through the RRB that a fence still orders behind stores
function LoadProtected(a: Agent; l: Line): boolean;
begin
  for i: OpIndex do
    if IsLoad(a, i) & agent[a].op[i].state = OpDone & agent[a].op[i].line = l then
      if FenceHeld(a, i) then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A store enters the SB when every older load has completed
function Committed(a: Agent; i: OpIndex): boolean;
begin
  for j: OpIndex do
    if j < i & IsLoad(a, j) & agent[a].op[j].state != OpDone then
      return false;
    end;
  end;
  return true;
end;

function LoadsDone(a: Agent): boolean;
begin
  for i: OpIndex do
    if IsLoad(a, i) & agent[a].op[i].state != OpDone then
      return false;
    end;
  end;
  return true;
end;

function ForwardSource(a: Agent; i: OpIndex): boolean;
begin
  for s: OpIndex do
    if s < i & StoreIncomplete(a, s) then
      if agent[a].op[s].line = agent[a].op[i].line then
        return true;
      end;
    end;
  end;
  return false;
end;

function StoreWanted(a: Agent; l: Line): boolean;
begin
  for i: OpIndex do
    if StoreIncomplete(a, i) & agent[a].op[i].line = l then
      return true;
    end;
  end;
  return false;
end;

function LoadWanted(a: Agent; l: Line): boolean;
begin
  for i: OpIndex do
    if IsLoad(a, i) & agent[a].op[i].state = OpWaiting & agent[a].op[i].line = l then
      return true;
    end;
  end;
  return false;
end;

function AgentIdle(a: Agent): boolean;
begin
  if !LoadsDone(a) then
    return false;
  end;
  for i: OpIndex do
    if StoreIncomplete(a, i) then
      return false;
    end;
  end;
  for l: Line do
    if agent[a].rrb[l].valid | agent[a].wb[l].state != WbNone |
       agent[a].mshr[l] != MshrIdle then
      return false;
    end;
    if reqRead[a][l] != ReqNone | reqWb[a][l].valid | rsp[a][l].kind != RspNone |
       compAck[a][l] | snp[a][l] != SnpNone | fill[a][l].valid | wbAck[a][l] then
      return false;
    end;
  end;
  return true;
end;

function AllDone(): boolean;
begin
  for l: Line do
    if home[l].busy then
      return false;
    end;
  end;
  for a: Agent do
    if !AgentIdle(a) then
      return false;
    end;
  end;
  return true;
end;

-- ============================================================================
-- Agent procedures
-- ============================================================================

procedure ClearLoad(a: Agent; i: OpIndex);
begin
  agent[a].op[i].state := OpWaiting;
  undefine agent[a].op[i].rdata;
  undefine agent[a].op[i].lost;
end;

-- Squash a load and every younger load, which the core re-executes. An RRB
-- entry made by a squashed load stays until its older stores complete.
procedure SquashFrom(a: Agent; i: OpIndex);
begin
  cover "loads squashed" true;
  for j: OpIndex do
    if j >= i & IsLoad(a, j) & agent[a].op[j].state != OpWaiting then
      ClearLoad(a, j);
    end;
  end;
end;

-- Line invalidated by a snoop or an eviction. A load that completed through
-- the RRB is still squashed while an older load is unperformed.
procedure LineLost(a: Agent; l: Line);
begin
  for i: OpIndex do
    if IsLoad(a, i) & agent[a].op[i].state != OpWaiting then
      if agent[a].op[i].line = l then
        if !OlderLoadsPerformed(a, i) then
          SquashFrom(a, i);
        elsif agent[a].op[i].state = OpPerformed & FenceHeld(a, i) then
          if SQUASH_HELD_LOADS then
            SquashFrom(a, i);
          else
            agent[a].op[i].lost := true;
          end;
        end;
      end;
    end;
  end;
end;

procedure Evict(a: Agent; l: Line);
begin
  assert "eviction of a line with an RRB entry" !agent[a].rrb[l].valid;
  assert "write-back entry already in use" agent[a].wb[l].state = WbNone;
  if agent[a].cache[l].state = CacheM then
    assert "evicted line holds a bypassing store" !BypassPending(a, l);
    agent[a].wb[l].state := WbQueued;
    agent[a].wb[l].data := agent[a].cache[l].data;
  end;
  agent[a].cache[l].state := CacheI;
  undefine agent[a].cache[l].data;
  LineLost(a, l);
end;

procedure Respond(a: Agent; l: Line; kind: RspKind);
begin
  if rsp[a][l].kind != RspNone then
    error "snoop response slot in use";
  end;
  rsp[a][l].kind := kind;
  undefine rsp[a][l].data;
end;

procedure RespondData(a: Agent; l: Line; kind: RspKind; data: Value);
begin
  Respond(a, l, kind);
  rsp[a][l].data := data;
end;

procedure ApplySnoop(a: Agent; l: Line; kind: SnoopKind);
begin
  assert "invalidation under an RRB entry" !(kind = SnpUnique & agent[a].rrb[l].valid);
  assert "downgrade under an RRB store entry" !(agent[a].rrb[l].valid & agent[a].rrb[l].isStore);
  switch agent[a].cache[l].state
  case CacheM:
    assert "snoop sees a bypassing store" !BypassPending(a, l);
    if kind = SnpShared then
      RespondData(a, l, RspSharedData, agent[a].cache[l].data);
      agent[a].cache[l].state := CacheS;
    else
      RespondData(a, l, RspInvalidData, agent[a].cache[l].data);
      agent[a].cache[l].state := CacheI;
      undefine agent[a].cache[l].data;
      LineLost(a, l);
    end;
  case CacheE:
    if kind = SnpShared then
      Respond(a, l, RspShared);
      agent[a].cache[l].state := CacheS;
    else
      Respond(a, l, RspInvalid);
      agent[a].cache[l].state := CacheI;
      undefine agent[a].cache[l].data;
      LineLost(a, l);
    end;
  case CacheS:
    if kind = SnpShared then
      error "downgrade of a shared line";
    end;
    Respond(a, l, RspInvalid);
    agent[a].cache[l].state := CacheI;
    undefine agent[a].cache[l].data;
    LineLost(a, l);
  case CacheI:
    switch agent[a].wb[l].state
    case WbQueued:
      -- Answer from the buffer and cancel the WriteBack
      cover "snoop cancels a queued WriteBack" true;
      RespondData(a, l, RspInvalidData, agent[a].wb[l].data);
      agent[a].wb[l].state := WbNone;
      undefine agent[a].wb[l].data;
    case WbTracked:
      cover "snoop answered data in WriteBack" true;
      Respond(a, l, RspInWriteBack);
    else
      Respond(a, l, RspInvalid);
    end;
  end;
end;

procedure ReleaseEntries(a: Agent);
var
  parked : SnoopKind;
  evict  : boolean;
begin
  for l: Line do
    if agent[a].rrb[l].valid then
      if StoresDoneUpTo(a, agent[a].rrb[l].pointer) then
        parked := agent[a].rrb[l].homeSlot;
        evict := agent[a].rrb[l].replSlot;
        agent[a].rrb[l].valid := false;
        undefine agent[a].rrb[l].isStore;
        undefine agent[a].rrb[l].pointer;
        agent[a].rrb[l].homeSlot := SnpNone;
        agent[a].rrb[l].replSlot := false;
        if parked != SnpNone then
          cover "released snoop served" true;
          ApplySnoop(a, l, parked);
        end;
        if evict & agent[a].cache[l].state != CacheI then
          cover "parked eviction runs on release" true;
          Evict(a, l);
        end;
        for f: Line do
          if agent[a].fillOn[f] = l then
            cover "parked fill installs on release" true;
            agent[a].fillOn[f] := NO_LINE;
          end;
        end;
      end;
    end;
  end;
end;

procedure MakeEntry(a: Agent; l: Line; pointer: OpIndex; isStore: boolean);
begin
  if agent[a].rrb[l].valid then
    cover "operation joins an existing entry" true;
    if agent[a].rrb[l].pointer < pointer then
      agent[a].rrb[l].pointer := pointer;
    end;
    agent[a].rrb[l].isStore := agent[a].rrb[l].isStore | isStore;
  else
    agent[a].rrb[l].valid := true;
    agent[a].rrb[l].isStore := isStore;
    agent[a].rrb[l].pointer := pointer;
    agent[a].rrb[l].homeSlot := SnpNone;
    agent[a].rrb[l].replSlot := false;
  end;
end;

-- ============================================================================
-- Home procedures
-- ============================================================================

function OtherPresent(l: Line; a: Agent): boolean;
begin
  for b: Agent do
    if b != a & home[l].present[b] then
      return true;
    end;
  end;
  return false;
end;

function HomeWaiting(l: Line): boolean;
begin
  for b: Agent do
    if home[l].snoopOut[b] | home[l].wbDue[b] then
      return true;
    end;
  end;
  return false;
end;

procedure SendFill(l: Line);
var
  a     : Agent;
  grant : CacheState;
begin
  a := home[l].requester;
  assert "home data is stale" home[l].mem = latest[l];
  if home[l].kind = ReqUnique | !OtherPresent(l, a) then
    grant := CacheE;
    for b: Agent do
      home[l].present[b] := false;
    end;
    home[l].dir := DirE;
  else
    grant := CacheS;
    home[l].dir := DirS;
  end;
  home[l].present[a] := true;
  if fill[a][l].valid then
    error "fill slot in use";
  end;
  fill[a][l].valid := true;
  fill[a][l].grant := grant;
  fill[a][l].data := home[l].mem;
  home[l].ackDue := true;
end;

procedure EndTransaction(l: Line);
begin
  home[l].busy := false;
  undefine home[l].requester;
  home[l].kind := ReqNone;
  for b: Agent do
    home[l].snoopOut[b] := false;
    home[l].wbDue[b] := false;
    home[l].wbSeen[b] := false;
  end;
  home[l].ackDue := false;
end;

-- ============================================================================
-- Start states, one per litmus program
-- ============================================================================

procedure SetOp(a: Agent; i: OpIndex; kind: OpKind; l: Line; data: Value);
begin
  agent[a].op[i].kind := kind;
  agent[a].op[i].line := l;
  if kind = OpStore then
    agent[a].op[i].wdata := data;
  end;
end;

procedure SetFence(a: Agent; i: OpIndex);
begin
  agent[a].op[i].kind := OpFence;
end;

ruleset t: Test do
  startstate "litmus"
  begin
    test := t;
    evictions := 0;
    idle := false;
    for a: Agent do
      for i: OpIndex do
        agent[a].op[i].kind := OpNop;
        undefine agent[a].op[i].line;
        undefine agent[a].op[i].wdata;
        agent[a].op[i].state := OpWaiting;
        undefine agent[a].op[i].rdata;
        undefine agent[a].op[i].lost;
      end;
      for l: Line do
        agent[a].cache[l].state := CacheI;
        undefine agent[a].cache[l].data;
        agent[a].mshr[l] := MshrIdle;
        agent[a].wb[l].state := WbNone;
        undefine agent[a].wb[l].data;
        agent[a].rrb[l].valid := false;
        undefine agent[a].rrb[l].isStore;
        undefine agent[a].rrb[l].pointer;
        agent[a].rrb[l].homeSlot := SnpNone;
        agent[a].rrb[l].replSlot := false;
        agent[a].fillOn[l] := NO_LINE;
        agent[a].parkSpent[l] := false;
        reqRead[a][l] := ReqNone;
        reqWb[a][l].valid := false;
        undefine reqWb[a][l].data;
        rsp[a][l].kind := RspNone;
        undefine rsp[a][l].data;
        compAck[a][l] := false;
        snp[a][l] := SnpNone;
        fill[a][l].valid := false;
        undefine fill[a][l].grant;
        undefine fill[a][l].data;
        wbAck[a][l] := false;
      end;
    end;
    for l: Line do
      home[l].dir := DirI;
      for b: Agent do
        home[l].present[b] := false;
      end;
      home[l].mem := 0;
      latest[l] := 0;
      EndTransaction(l);
    end;

    switch t
    case 0:
      -- Store buffering with fences
      SetOp(0, 0, OpStore, 0, 1);
      SetFence(0, 1);
      SetOp(0, 2, OpLoad, 1, 0);
      SetOp(1, 0, OpStore, 1, 1);
      SetFence(1, 1);
      SetOp(1, 2, OpLoad, 0, 0);
    case 1:
      -- Message passing, both reader loads behind a fence
      SetOp(0, 0, OpStore, 1, 1);
      SetOp(0, 1, OpStore, 2, 1);
      SetOp(1, 0, OpStore, 0, 1);
      SetFence(1, 1);
      SetOp(1, 2, OpLoad, 2, 0);
      SetOp(1, 3, OpLoad, 1, 0);
    case 2:
      -- Message passing with a store waiting on an older load
      SetOp(0, 0, OpLoad, 2, 0);
      SetOp(0, 1, OpStore, 0, 1);
      SetFence(0, 2);
      SetOp(0, 3, OpLoad, 1, 0);
      SetOp(1, 0, OpStore, 1, 1);
      SetOp(1, 1, OpStore, 2, 1);
    case 3:
      -- Two stores each in opposite order (2+2W)
      SetOp(0, 0, OpStore, 0, 1);
      SetOp(0, 1, OpStore, 1, 1);
      SetOp(1, 0, OpStore, 1, 2);
      SetOp(1, 1, OpStore, 0, 2);
    case 4:
      -- Read of a line under a remote load entry, and forwarding
      SetOp(0, 0, OpStore, 0, 1);
      SetFence(0, 1);
      SetOp(0, 2, OpLoad, 1, 0);
      SetOp(0, 3, OpLoad, 0, 0);
      SetOp(1, 0, OpLoad, 1, 0);
    case 5:
      -- Store buffering with fences, each load entry pinning the way that
      -- the other core's fill evicts. Voluntary evictions are left out to
      -- keep the search small.
      evictions := EVICTIONS;
      SetOp(0, 0, OpStore, 0, 1);
      SetFence(0, 1);
      SetOp(0, 2, OpLoad, 2, 0);
      SetOp(0, 3, OpLoad, 1, 0);
      SetOp(1, 0, OpStore, 1, 1);
      SetFence(1, 1);
      SetOp(1, 2, OpLoad, 2, 0);
      SetOp(1, 3, OpLoad, 0, 0);
    end;
  end;
end;

-- ============================================================================
-- Core side
-- ============================================================================

ruleset a: Agent do

  ruleset i: OpIndex do

    rule "load performs"
      IsLoad(a, i) & agent[a].op[i].state = OpWaiting &
      (ForwardSource(a, i) | agent[a].cache[agent[a].op[i].line].state != CacheI)
    ==>
    var
      l : Line;
    begin
      l := agent[a].op[i].line;
      if ForwardSource(a, i) then
        cover "load forwards from an older store" true;
        for s: OpIndex do
          if s < i & StoreIncomplete(a, s) then
            if agent[a].op[s].line = l then
              agent[a].op[i].rdata := agent[a].op[s].wdata;
            end;
          end;
        end;
      else
        assert "load reads stale data" agent[a].cache[l].data = latest[l];
        agent[a].op[i].rdata := agent[a].cache[l].data;
      end;
      agent[a].op[i].state := OpPerformed;
      agent[a].op[i].lost := false;
    end;

    rule "load completes"
      IsLoad(a, i) & agent[a].op[i].state = OpPerformed &
      !FenceHeld(a, i) & OlderLoadsPerformed(a, i)
    ==>
    begin
      agent[a].op[i].state := OpDone;
      undefine agent[a].op[i].lost;
    end;

    rule "load completes past older stores"
      IsLoad(a, i) & agent[a].op[i].state = OpPerformed &
      FenceHeld(a, i) &
      (!LOADS_PERFORMED_FIRST | OlderLoadsPerformed(a, i)) &
      !agent[a].op[i].lost &
      agent[a].cache[agent[a].op[i].line].state != CacheI &
      AboveOlderStores(a, i) &
      EntryUsable(a, agent[a].op[i].line)
    ==>
    begin
      cover "load completes through the RRB" true;
      MakeEntry(a, agent[a].op[i].line, YoungestOlderStore(a, i), false);
      agent[a].op[i].state := OpDone;
      undefine agent[a].op[i].lost;
    end;

    rule "store drains"
      IsStore(a, i) & agent[a].op[i].state = OpWaiting & Committed(a, i) &
      (agent[a].cache[agent[a].op[i].line].state = CacheE |
       agent[a].cache[agent[a].op[i].line].state = CacheM) &
      (!OlderStoresIncomplete(a, i) |
       (AboveOlderStores(a, i) & EntryUsable(a, agent[a].op[i].line)))
    ==>
    var
      l : Line;
    begin
      l := agent[a].op[i].line;
      for b: Agent do
        if b != a then
          assert "store overwrites a line a remote RRB load protects" !LoadProtected(b, l);
        end;
      end;
      if OlderStoresIncomplete(a, i) then
        cover "store drains past an older store" true;
        MakeEntry(a, l, YoungestOlderStore(a, i), true);
      end;
      agent[a].cache[l].state := CacheM;
      agent[a].cache[l].data := agent[a].op[i].wdata;
      latest[l] := agent[a].op[i].wdata;
      agent[a].op[i].state := OpDone;
      ReleaseEntries(a);
    end;

  end;

-- ============================================================================
-- Agent coherence side
-- ============================================================================

  ruleset l: Line do

    rule "request shared"
      LoadWanted(a, l) & agent[a].cache[l].state = CacheI &
      agent[a].mshr[l] = MshrIdle & agent[a].wb[l].state = WbNone
    ==>
    begin
      assert "request slot in use" reqRead[a][l] = ReqNone;
      reqRead[a][l] := ReqShared;
      agent[a].mshr[l] := MshrShared;
    end;

    rule "request unique"
      StoreWanted(a, l) &
      (agent[a].cache[l].state = CacheI | agent[a].cache[l].state = CacheS) &
      agent[a].mshr[l] = MshrIdle & agent[a].wb[l].state = WbNone
    ==>
    begin
      assert "request slot in use" reqRead[a][l] = ReqNone;
      reqRead[a][l] := ReqUnique;
      agent[a].mshr[l] := MshrUnique;
    end;

    rule "fill arrives"
      fill[a][l].valid & agent[a].fillOn[l] = NO_LINE
    ==>
    begin
      if agent[a].mshr[l] != MshrShared & agent[a].mshr[l] != MshrUnique then
        error "unexpected fill";
      end;
      if agent[a].cache[l].state = CacheE | agent[a].cache[l].state = CacheM then
        error "fill to an owned line";
      end;
      assert "fill carries stale data" fill[a][l].data = latest[l];
      agent[a].cache[l].state := fill[a][l].grant;
      agent[a].cache[l].data := fill[a][l].data;
      agent[a].parkSpent[l] := false;

      -- CompAck leaves with the install. The home takes it from the channel
      -- at any later time, which covers every later send.
      assert "CompAck slot in use" !compAck[a][l];
      compAck[a][l] := true;
      agent[a].mshr[l] := MshrIdle;
      fill[a][l].valid := false;
      undefine fill[a][l].grant;
      undefine fill[a][l].data;
    end;

    -- The fill's victim is the way of line v, which an entry pins. Only a
    -- fill for loads parks, and only in the program of PARK_TEST, where each
    -- waiting load is younger than every entry pointer.
    ruleset v: Line do
      rule "fill parks behind an entry"
        test = PARK_TEST & fill[a][l].valid & agent[a].fillOn[l] = NO_LINE &
        !agent[a].parkSpent[l] & agent[a].mshr[l] = MshrShared &
        v != l & agent[a].rrb[v].valid & !agent[a].rrb[v].replSlot &
        agent[a].cache[v].state != CacheI
      ==>
      begin
        cover "fill parks in the replacement slot" true;
        agent[a].rrb[v].replSlot := true;
        agent[a].fillOn[l] := v;
      end;
    end;

    -- The park limit as a withdrawal at any time. The fill then takes
    -- another way and parks no more.
    rule "parked fill withdrawn"
      PARK_LIMITED & agent[a].fillOn[l] != NO_LINE
    ==>
    begin
      cover "parked fill withdrawn" true;
      agent[a].rrb[agent[a].fillOn[l]].replSlot := false;
      agent[a].fillOn[l] := NO_LINE;
      agent[a].parkSpent[l] := true;
    end;

    rule "evict"
      evictions < EVICTIONS &
      agent[a].cache[l].state != CacheI & agent[a].mshr[l] = MshrIdle &
      !(agent[a].rrb[l].valid & agent[a].rrb[l].replSlot)
    ==>
    begin
      evictions := evictions + 1;
      if agent[a].rrb[l].valid then
        cover "eviction parks in the replacement slot" true;
        agent[a].rrb[l].replSlot := true;
      else
        Evict(a, l);
      end;
    end;

    rule "send WriteBack"
      agent[a].wb[l].state = WbQueued
    ==>
    begin
      assert "WriteBack slot in use" !reqWb[a][l].valid;
      reqWb[a][l].valid := true;
      reqWb[a][l].data := agent[a].wb[l].data;
      agent[a].wb[l].state := WbTracked;
      undefine agent[a].wb[l].data;
    end;

    rule "WbAck arrives"
      wbAck[a][l]
    ==>
    begin
      if agent[a].wb[l].state != WbTracked then
        error "unexpected WbAck";
      end;
      agent[a].wb[l].state := WbNone;
      wbAck[a][l] := false;
    end;

    rule "snoop arrives"
      snp[a][l] != SnpNone
    ==>
    var
      kind : SnoopKind;
    begin
      kind := snp[a][l];
      snp[a][l] := SnpNone;
      if fill[a][l].valid then
        error "snoop before CompAck";
      end;
      if agent[a].rrb[l].valid & (kind = SnpUnique | agent[a].rrb[l].isStore) then
        if agent[a].rrb[l].homeSlot != SnpNone then
          error "second snoop for a parked line";
        end;
        cover "SnpUnique parks on a load entry" kind = SnpUnique & !agent[a].rrb[l].isStore;
        cover "SnpShared parks on a store entry" kind = SnpShared;
        agent[a].rrb[l].homeSlot := kind;
      else
        cover "SnpShared passes a load entry" agent[a].rrb[l].valid;
        ApplySnoop(a, l, kind);
      end;
    end;

  end;
end;

-- ============================================================================
-- Home
-- ============================================================================

ruleset l: Line do
  ruleset a: Agent do

    rule "home starts read"
      reqRead[a][l] != ReqNone & !home[l].busy
    ==>
    var
      snooped : boolean;
    begin
      home[l].busy := true;
      home[l].requester := a;
      home[l].kind := reqRead[a][l];
      reqRead[a][l] := ReqNone;
      if home[l].dir = DirE & home[l].present[a] then
        -- requester dropped its clean exclusive copy
        home[l].present[a] := false;
        home[l].dir := DirI;
      end;
      snooped := false;
      for b: Agent do
        if b != a & home[l].present[b] then
          if home[l].kind = ReqUnique | home[l].dir = DirE then
            if snp[b][l] != SnpNone then
              error "second snoop in flight";
            end;
            if home[l].kind = ReqUnique then
              snp[b][l] := SnpUnique;
            else
              snp[b][l] := SnpShared;
            end;
            home[l].snoopOut[b] := true;
            snooped := true;
          end;
        end;
      end;
      if !snooped then
        SendFill(l);
      end;
    end;

    rule "home takes snoop response"
      rsp[a][l].kind != RspNone
    ==>
    begin
      if !home[l].busy | !home[l].snoopOut[a] then
        error "unexpected snoop response";
      end;
      switch rsp[a][l].kind
      case RspInvalid:
        home[l].present[a] := false;
      case RspShared:
      case RspInvalidData:
        home[l].mem := rsp[a][l].data;
        home[l].present[a] := false;
      case RspSharedData:
        home[l].mem := rsp[a][l].data;
      case RspInWriteBack:
        home[l].present[a] := false;
        if !home[l].wbSeen[a] then
          home[l].wbDue[a] := true;
        end;
      end;
      home[l].snoopOut[a] := false;
      rsp[a][l].kind := RspNone;
      undefine rsp[a][l].data;
      if !HomeWaiting(l) then
        SendFill(l);
      end;
    end;

    rule "home takes WriteBack"
      reqWb[a][l].valid & (HOME_TAKES_WRITEBACK | !home[l].busy)
    ==>
    begin
      assert "WriteBack carries stale data" reqWb[a][l].data = latest[l];
      if home[l].busy & (home[l].snoopOut[a] | home[l].wbDue[a]) then
        home[l].mem := reqWb[a][l].data;
        home[l].present[a] := false;
        if home[l].wbDue[a] then
          cover "WriteBack after its snoop response" true;
          home[l].wbDue[a] := false;
        else
          cover "WriteBack ahead of its snoop response" true;
          home[l].wbSeen[a] := true;
        end;
        if !HomeWaiting(l) then
          SendFill(l);
        end;
      elsif home[l].dir = DirE & home[l].present[a] then
        -- also taken while the line waits for this agent's CompAck
        cover "WriteBack ahead of the writer's CompAck" home[l].busy;
        home[l].mem := reqWb[a][l].data;
        home[l].present[a] := false;
        home[l].dir := DirI;
      else
        error "unexpected WriteBack";
      end;
      reqWb[a][l].valid := false;
      undefine reqWb[a][l].data;
      if wbAck[a][l] then
        error "WbAck slot in use";
      end;
      wbAck[a][l] := true;
    end;

    rule "home takes CompAck"
      compAck[a][l]
    ==>
    begin
      if !home[l].busy | !home[l].ackDue | home[l].requester != a then
        error "unexpected CompAck";
      end;
      compAck[a][l] := false;
      EndTransaction(l);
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
    forall a: Agent do
      (agent[a].cache[l].state = CacheE | agent[a].cache[l].state = CacheM) ->
      forall b: Agent do
        b = a | agent[b].cache[l].state = CacheI
      end
    end
  end;

invariant "valid copies hold the latest value"
  forall a: Agent do
    forall l: Line do
      agent[a].cache[l].state != CacheI -> agent[a].cache[l].data = latest[l]
    end
  end;

invariant "no entry without an older incomplete store"
  forall a: Agent do
    forall l: Line do
      agent[a].rrb[l].valid -> !StoresDoneUpTo(a, agent[a].rrb[l].pointer)
    end
  end;

invariant "entries only for lines in the cache"
  forall a: Agent do
    forall l: Line do
      agent[a].rrb[l].valid -> agent[a].cache[l].state != CacheI
    end
  end;

invariant "RRB capacity"
  forall a: Agent do
    EntryCountOf(a) <= RRB_ENTRIES
  end;

invariant "store buffering outcome"
  (test = 0 & LoadsDone(0) & LoadsDone(1)) ->
  !(agent[0].op[2].rdata = 0 & agent[1].op[2].rdata = 0);

invariant "message passing outcome"
  (test = 1 & LoadsDone(1)) ->
  !(agent[1].op[2].rdata = 1 & agent[1].op[3].rdata = 0);

invariant "message passing behind a load outcome"
  (test = 2 & LoadsDone(0)) ->
  !(agent[0].op[0].rdata = 1 & agent[0].op[3].rdata = 0);

invariant "two stores each outcome"
  (test = 3 & AllDone()) ->
  !(latest[0] = 1 & latest[1] = 2);

invariant "store buffering with parked fills outcome"
  (test = PARK_TEST & LoadsDone(0) & LoadsDone(1)) ->
  !(agent[0].op[3].rdata = 0 & agent[1].op[3].rdata = 0);

invariant "own store read back"
  (test = 4 & LoadsDone(0)) -> agent[0].op[3].rdata = 1;

liveness "work completes"
  !CHECK_PROGRESS | AllDone();
