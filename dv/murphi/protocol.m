-- SIZES

const
  HOST_COUNT: 3;
  ADDR_COUNT: 2;
  POINTER_COUNT: 2;
  VALUE_COUNT: 2;
  CHAIN_LENGTH: 7;
  HOST_REQUESTS: 1;
  TOTAL_REQUESTS: 1;
  CHAIN_REQUESTS: 3;
  READ_ONCE: false;
  WRITE_NO_SNOOP: false;
  -- A request may find no allowed way and allocate nothing. The home cache
  -- and memory are then held apart, and the cache can evict an idle line.
  NO_ALLOCATE: false;
  -- Dirty snoop data for a request that allocated nothing goes to memory.
  WRITE_AROUND: true;
  -- The home fills idle lines from memory by prefetches, with the cache and
  -- memory held apart as under NO_ALLOCATE.
  PREFETCH: false;
  PREFETCH_TRACKERS: 1;

type
  Host: scalarset(HOST_COUNT);
  Addr: scalarset(ADDR_COUNT);
  Value: scalarset(VALUE_COUNT);
  ChainIndex: 0..CHAIN_LENGTH - 1;
  ChainCount: 0..CHAIN_LENGTH;
  HostCount: 0..HOST_COUNT;

  CacheState: enum { CacheI, CacheS, CacheUC, CacheUD };
  WritebackBuffer: enum { BufferEmpty, BufferDirty, BufferGone };
  Op: enum { OpNone, ReadShared, ReadOwn, ReadOnce, WriteNoSnoop, WriteBack, CleanEvict };
  Grant: enum { GrantSC, GrantUC, GrantI };
  Snoop: enum { SnoopNone, SnpInv, SnpData };
  HomeResponse: enum { HomeNone, WriteGrant, WbCancel, Comp };
  HostResponse: enum { HostNone, CompAck, SnpResp };
  DirState: enum { DirShared, DirExclusive, DirBroadcast, DirReserved };
  Phase: enum { PhaseStart, PhaseWaitWay, PhaseActive };
  Kind: enum { KindRequest, KindEvict, KindPrefetch };

  -- HOST CACHE LINE
  HostLine: record
    state: CacheState;
    value: Value;
    buffer: WritebackBuffer;
    bufferValue: Value;
    op: Op;
  end;

  -- ONE SLOT PER CHANNEL, HOST AND LINE
  Channels: record
    snoop: Snoop;
    hostResponse: HostResponse;
    responseShared: boolean;
    responseData: boolean;
    snoopData: boolean;
    snoopDataValue: Value;
    writeData: boolean;
    writeValue: Value;
    writeMask: boolean;
    homeResponse: HomeResponse;
    readData: boolean;
    readGrant: Grant;
    readValue: Value;
  end;

  ChainEntry: record
    kind: Kind;
    host: Host;
    op: Op;
    allocate: boolean;
  end;

  Chain: record
    count: ChainCount;
    entry: array[ChainIndex] of ChainEntry;
  end;

  -- ACTIVE TRACKER AT THE HEAD OF A CHAIN
  Tracker: record
    phase: Phase;
    invalidate: boolean;
    pending: array[Host] of boolean;
    dataDue: array[Host] of boolean;
    dataEarly: array[Host] of boolean;
    dataArrived: boolean;
    dataValue: Value;
    probe: boolean;
    survivor: array[Host] of boolean;
    sendData: boolean;
    grant: Grant;
    ackPending: boolean;
    grantPending: boolean;
    writePending: boolean;
    writeArrived: boolean;
    writeValue: Value;
    writeMask: boolean;
    fillPending: boolean;
    noAllocate: boolean;
    forward: boolean;
    forwardValue: Value;
  end;

  Directory: record
    used: boolean;
    addr: Addr;
    state: DirState;
    sharer: array[Host] of boolean;
  end;

var
  line: array[Host] of array[Addr] of HostLine;
  channel: array[Host] of array[Addr] of Channels;
  chain: array[Addr] of Chain;
  tracker: array[Addr] of Tracker;
  directory: Directory;
  home: array[Addr] of Value;
  ghost: array[Addr] of Value;
  cached: array[Addr] of boolean;
  memory: array[Addr] of Value;
  memoryWrite: array[Addr] of boolean;
  memoryWriteValue: array[Addr] of Value;
  prefetched: array[Addr] of boolean;   -- filled by a prefetch, no demand hit yet

-- HELPERS

function HasEntry(a: Addr): boolean;
begin
  return directory.used & directory.addr = a;
end;

function OtherAddr(a: Addr): Addr;
begin
  for b: Addr do
    if b != a then
      return b;
    end;
  end;
  error "one address only";
end;

function SharerCount(): HostCount;
var n: HostCount;
begin
  n := 0;
  for h: Host do
    if directory.sharer[h] then
      n := n + 1;
    end;
  end;
  return n;
end;

-- The value a read of the line gets from the home once any write has landed.
function LineValue(a: Addr): Value;
begin
  if cached[a] then
    return home[a];
  elsif memoryWrite[a] then
    return memoryWriteValue[a];
  else
    return memory[a];
  end;
end;

function Holds(h: Host; a: Addr): boolean;
begin
  return line[h][a].state != CacheI
       | line[h][a].buffer = BufferDirty
       | (channel[h][a].readData & channel[h][a].readGrant != GrantI);
end;

function Writable(h: Host; a: Addr): boolean;
begin
  return line[h][a].state = CacheUC
       | line[h][a].state = CacheUD
       | line[h][a].buffer = BufferDirty
       | (channel[h][a].readData & channel[h][a].readGrant = GrantUC);
end;

function Idle(h: Host): boolean;
var mine: 0..2; total: 0..HOST_COUNT * 2;
begin
  mine := 0;
  total := 0;
  for g: Host do
    for a: Addr do
      if line[g][a].op != OpNone then
        total := total + 1;
        if g = h then
          mine := mine + 1;
        end;
      end;
    end;
  end;
  return mine < HOST_REQUESTS & total < TOTAL_REQUESTS;
end;

function Requester(a: Addr): Host;
begin
  return chain[a].entry[0].host;
end;

function HeadIsRequestFrom(h: Host; a: Addr): boolean;
begin
  return chain[a].count > 0
       & chain[a].entry[0].kind = KindRequest
       & chain[a].entry[0].host = h;
end;

function RequestCount(a: Addr): ChainCount;
var n: ChainCount;
begin
  n := 0;
  for i: ChainIndex do
    if i < chain[a].count & chain[a].entry[i].kind = KindRequest then
      n := n + 1;
    end;
  end;
  return n;
end;

function HeadIsPrefetch(a: Addr): boolean;
begin
  return chain[a].count > 0 & chain[a].entry[0].kind = KindPrefetch;
end;

function Named(h: Host; a: Addr): boolean;
begin
  if HasEntry(a) & (directory.state = DirBroadcast | directory.sharer[h]) then
    return true;
  end;
  if chain[a].count > 0 & tracker[a].phase = PhaseActive & !HeadIsPrefetch(a) then
    if tracker[a].pending[h] then
      return true;
    end;
    if (tracker[a].probe | tracker[a].writePending) & HeadIsRequestFrom(h, a) then
      return true;
    end;
  end;
  return false;
end;

-- Memory is not read while the cache holds a line that is not prefetched,
-- since an eviction writes the line back first, nor while a write of the
-- line is pending. Only the prefetch runs forget it, so the other runs keep
-- their state counts.
procedure ForgetMemory(a: Addr);
begin
  if PREFETCH then
    undefine memory[a];
    undefine memoryWriteValue[a];
  end;
end;

procedure WriteMemory(a: Addr; value: Value);
begin
  if PREFETCH then
    undefine memory[a];
  end;
  memoryWrite[a] := true;
  memoryWriteValue[a] := value;
end;

-- Any write of the home copy turns a prefetched line into an ordinary one.
procedure WriteHome(a: Addr; value: Value);
begin
  home[a] := value;
  prefetched[a] := false;
  ForgetMemory(a);
end;

procedure ClearDirectory();
begin
  directory.used := false;
  undefine directory.addr;
  undefine directory.state;
  undefine directory.sharer;
end;

procedure ClearTracker(a: Addr);
begin
  undefine tracker[a];
end;

procedure StartTracker(a: Addr);
begin
  undefine tracker[a];
  tracker[a].phase := PhaseStart;
end;

procedure ActivateTracker(a: Addr);
begin
  tracker[a].phase := PhaseActive;
  tracker[a].invalidate := false;
  tracker[a].dataArrived := false;
  tracker[a].probe := false;
  tracker[a].sendData := false;
  tracker[a].ackPending := false;
  tracker[a].grantPending := false;
  tracker[a].writePending := false;
  tracker[a].writeArrived := false;
  tracker[a].fillPending := false;
  tracker[a].noAllocate := false;
  tracker[a].forward := false;
  for h: Host do
    tracker[a].pending[h] := false;
    tracker[a].dataDue[h] := false;
    tracker[a].dataEarly[h] := false;
  end;
end;

procedure SendSnoop(h: Host; a: Addr; kind: Snoop);
begin
  assert channel[h][a].snoop = SnoopNone "second snoop to one host and line";
  channel[h][a].snoop := kind;
  tracker[a].pending[h] := true;
end;

procedure SendHomeResponse(h: Host; a: Addr; kind: HomeResponse);
begin
  assert channel[h][a].homeResponse = HomeNone "second response to one host and line";
  channel[h][a].homeResponse := kind;
end;

-- Snoop targets are taken from the entry, which is then freed or rewritten
-- by the caller in the same pass.
function Target(a: Addr; h: Host): boolean;
begin
  return HasEntry(a) & directory.state != DirReserved
       & (directory.state = DirBroadcast | directory.sharer[h]);
end;

procedure SnoopAll(a: Addr; kind: Snoop);
begin
  for h: Host do
    if Target(a, h) then
      SendSnoop(h, a, kind);
    end;
  end;
  tracker[a].invalidate := (kind = SnpInv);
end;

procedure SnoopOthers(a: Addr; kind: Snoop; skip: Host);
begin
  for h: Host do
    if h != skip & Target(a, h) then
      SendSnoop(h, a, kind);
    end;
  end;
  tracker[a].invalidate := (kind = SnpInv);
end;

procedure SetExclusive(a: Addr; h: Host);
begin
  directory.state := DirExclusive;
  for g: Host do
    directory.sharer[g] := (g = h);
  end;
end;

procedure SetShared(a: Addr; h: Host);
begin
  directory.state := DirShared;
  for g: Host do
    directory.sharer[g] := (g = h);
  end;
end;

procedure Allocate(a: Addr);
begin
  directory.used := true;
  directory.addr := a;
  directory.state := DirReserved;
  for g: Host do
    directory.sharer[g] := false;
  end;
end;

procedure Append(a: Addr; kind: Kind; h: Host; op: Op; allocate: boolean);
var n: ChainCount;
begin
  n := chain[a].count;
  assert n < CHAIN_LENGTH "chain overflow";
  chain[a].entry[n].kind := kind;
  if kind = KindRequest then
    chain[a].entry[n].host := h;
    chain[a].entry[n].op := op;
    chain[a].entry[n].allocate := allocate;
  end;
  chain[a].count := n + 1;
  if n = 0 then
    StartTracker(a);
  end;
end;

-- COMPLETION

procedure Pop(a: Addr);
begin
  for i: ChainIndex do
    if i + 1 < chain[a].count then
      chain[a].entry[i] := chain[a].entry[i + 1];
    end;
  end;
  chain[a].count := chain[a].count - 1;
  undefine chain[a].entry[chain[a].count];
  if chain[a].count = 0 then
    ClearTracker(a);
  else
    StartTracker(a);
  end;
end;

function SnoopsDone(a: Addr): boolean;
begin
  return forall h: Host do
           !tracker[a].pending[h] & !tracker[a].dataDue[h]
         endforall;
end;

procedure FinishProbe(a: Addr);
var n: HostCount;
begin
  n := 0;
  for h: Host do
    if tracker[a].survivor[h] then
      n := n + 1;
    end;
  end;
  assert HasEntry(a) & directory.state = DirShared "probe lost its entry";
  if n = POINTER_COUNT then
    directory.state := DirBroadcast;
    for h: Host do
      directory.sharer[h] := false;
    end;
  else
    for h: Host do
      directory.sharer[h] := tracker[a].survivor[h] | h = Requester(a);
    end;
  end;
  tracker[a].probe := false;
  undefine tracker[a].survivor;
end;

-- A read that allocated nothing reads memory, which waits for a write of the
-- line in the pending-write table. Forwarded snoop data needs no read.
function ReadWaits(a: Addr): boolean;
begin
  return !cached[a] & !tracker[a].forward & memoryWrite[a];
end;

procedure SendReadData(a: Addr);
var r: Host; value: Value;
begin
  r := Requester(a);
  if tracker[a].forward then
    value := tracker[a].forwardValue;
  else
    value := LineValue(a);
  end;
  assert value = ghost[a] "read returns a value other than the last write";
  assert !channel[r][a].readData "second read data to one host and line";
  channel[r][a].readData := true;
  channel[r][a].readGrant := tracker[a].grant;
  channel[r][a].readValue := value;
  tracker[a].sendData := false;
  undefine tracker[a].grant;
end;

procedure Advance(a: Addr);
begin
  if chain[a].count = 0 | tracker[a].phase != PhaseActive | HeadIsPrefetch(a) then
    return;
  end;
  if !SnoopsDone(a) then
    return;
  end;

  -- the fill of a read that allocated waits for a pending write of the line
  if tracker[a].fillPending then
    if memoryWrite[a] then
      return;
    end;
    cached[a] := true;
    WriteHome(a, memory[a]);
    tracker[a].fillPending := false;
  end;

  -- dirty snoop data is written before anything else uses the line, into
  -- the cache, or around it to memory when the request allocated nothing
  if tracker[a].dataArrived then
    if cached[a] then
      WriteHome(a, tracker[a].dataValue);
    else
      if WRITE_AROUND then
        if memoryWrite[a] then
          return;
        end;
        WriteMemory(a, tracker[a].dataValue);
      end;
      tracker[a].forward := true;
      tracker[a].forwardValue := tracker[a].dataValue;
    end;
    tracker[a].dataArrived := false;
    undefine tracker[a].dataValue;
    for h: Host do
      tracker[a].dataEarly[h] := false;
    end;
  end;

  if tracker[a].probe then
    FinishProbe(a);
  end;

  if tracker[a].sendData then
    if ReadWaits(a) then
      return;
    end;
    SendReadData(a);
  end;

  -- WriteGrant after the snoop phase
  if tracker[a].grantPending then
    assert LineValue(a) = ghost[a] "home lost the last write before WriteGrant";
    SendHomeResponse(Requester(a), a, WriteGrant);
    tracker[a].grantPending := false;
    tracker[a].writePending := true;
  end;

  if tracker[a].writePending then
    if !tracker[a].writeArrived then
      return;
    end;
    assert LineValue(a) = ghost[a] "home lost the last write before a merge";
    if tracker[a].writeMask then
      -- WriteNoSnoop never allocates, and a miss is written around
      if cached[a] then
        WriteHome(a, tracker[a].writeValue);
      else
        if memoryWrite[a] then
          return;
        end;
        WriteMemory(a, tracker[a].writeValue);
      end;
      ghost[a] := tracker[a].writeValue;
    end;
    tracker[a].writePending := false;
    tracker[a].writeArrived := false;
    undefine tracker[a].writeValue;
    undefine tracker[a].writeMask;
  end;

  if tracker[a].ackPending then
    return;
  end;

  if tracker[a].invalidate & !HasEntry(a) then
    assert LineValue(a) = ghost[a] "home lost the last write of an invalidated line";
  end;
  Pop(a);
end;

-- FIRST PASS

procedure EvictPass(b: Addr);
var a: Addr;
begin
  a := OtherAddr(b);
  assert chain[a].count > 0 & tracker[a].phase = PhaseWaitWay "eviction with no waiting request";
  ActivateTracker(b);
  if HasEntry(b) then
    SnoopAll(b, SnpInv);
  else
    assert !directory.used "way taken while a request waits for it";
    tracker[b].invalidate := true;
  end;
  Allocate(a);
  tracker[a].phase := PhaseStart;
  Advance(b);
end;

-- Returns false when the request must wait for an eviction behind a
-- recorded way.
function TakeWay(a: Addr): boolean;
var b: Addr;
begin
  if HasEntry(a) then
    return true;
  end;
  if !directory.used then
    Allocate(a);
    return true;
  end;
  b := directory.addr;
  if chain[b].count = 0 then
    Append(b, KindEvict, Requester(a), OpNone, true);
    ActivateTracker(b);
    SnoopAll(b, SnpInv);
    Allocate(a);
    Advance(b);
    return true;
  end;
  Append(b, KindEvict, Requester(a), OpNone, true);
  tracker[a].phase := PhaseWaitWay;
  return false;
end;

-- A read that misses either allocates a way, filled from memory, or finds
-- no allowed way and allocates nothing for the rest of its life. A hit on a
-- prefetched line writes it clean.
procedure ChooseAllocation(a: Addr);
begin
  if !cached[a] then
    if chain[a].entry[0].allocate then
      tracker[a].fillPending := true;
    else
      tracker[a].noAllocate := true;
    end;
  elsif prefetched[a] then
    prefetched[a] := false;
    ForgetMemory(a);
  end;
end;

procedure ReadPass(a: Addr; r: Host; op: Op);
var owner: Host;
begin
  if !TakeWay(a) then
    return;
  end;
  ActivateTracker(a);
  ChooseAllocation(a);
  tracker[a].sendData := true;
  tracker[a].ackPending := true;

  if directory.state = DirReserved then
    if op = ReadShared then
      SetShared(a, r);
      tracker[a].grant := GrantSC;
    else
      SetExclusive(a, r);
      tracker[a].grant := GrantUC;
    end;

  elsif directory.state = DirExclusive then
    for h: Host do
      if directory.sharer[h] then
        owner := h;
      end;
    end;
    if owner = r & op = ReadShared then
      -- named owner dropped its copy
      SetShared(a, r);
      tracker[a].grant := GrantSC;
    elsif owner = r then
      tracker[a].grant := GrantUC;
    elsif op = ReadShared & POINTER_COUNT = 1 then
      -- owner and reader do not both fit, so the owner is invalidated
      SendSnoop(owner, a, SnpInv);
      tracker[a].invalidate := true;
      SetShared(a, r);
      tracker[a].grant := GrantSC;
    elsif op = ReadShared then
      SendSnoop(owner, a, SnpData);
      directory.state := DirShared;
      directory.sharer[r] := true;
      tracker[a].grant := GrantSC;
    else
      SendSnoop(owner, a, SnpInv);
      tracker[a].invalidate := true;
      SetExclusive(a, r);
      tracker[a].grant := GrantUC;
    end;

  elsif op = ReadOwn then
    SnoopOthers(a, SnpInv, r);
    SetExclusive(a, r);
    tracker[a].grant := GrantUC;

  elsif directory.state = DirBroadcast | directory.sharer[r] then
    tracker[a].grant := GrantSC;

  elsif SharerCount() < POINTER_COUNT then
    directory.sharer[r] := true;
    tracker[a].grant := GrantSC;

  else
    -- overflow probe, the requester is the pending pointer
    tracker[a].probe := true;
    for h: Host do
      tracker[a].survivor[h] := false;
    end;
    SnoopOthers(a, SnpData, r);
    tracker[a].grant := GrantSC;
    -- answered at once unless memory must be read first, then after the probe
    if cached[a] then
      SendReadData(a);
    end;
  end;
  Advance(a);
end;

-- A prefetch that hits, or finds an owner that may have written the line,
-- leaves without writing anything. Otherwise its memory read is in flight
-- until the fill rule, and nothing else of the tracker is used.
procedure PrefetchPass(a: Addr);
begin
  if cached[a] | (HasEntry(a) & directory.state = DirExclusive) then
    Pop(a);
    return;
  end;
  tracker[a].phase := PhaseActive;
end;

procedure FirstPass(a: Addr);
var r: Host; op: Op; owner: Host;
begin
  if chain[a].entry[0].kind = KindEvict then
    EvictPass(a);
    return;
  end;
  if chain[a].entry[0].kind = KindPrefetch then
    PrefetchPass(a);
    return;
  end;
  r := chain[a].entry[0].host;
  op := chain[a].entry[0].op;

  switch op
  case ReadShared, ReadOwn:
    ReadPass(a, r, op);

  case ReadOnce:
    ActivateTracker(a);
    ChooseAllocation(a);
    tracker[a].sendData := true;
    tracker[a].grant := GrantI;
    if HasEntry(a) & directory.state = DirExclusive & !directory.sharer[r] then
      for h: Host do
        if directory.sharer[h] then
          owner := h;
        end;
      end;
      SendSnoop(owner, a, SnpData);
      directory.state := DirShared;
    end;
    Advance(a);

  case WriteNoSnoop:
    ActivateTracker(a);
    SnoopAll(a, SnpInv);
    if HasEntry(a) then
      ClearDirectory();
    end;
    tracker[a].grantPending := true;
    Advance(a);

  case WriteBack:
    if HasEntry(a) & directory.state = DirExclusive & directory.sharer[r] then
      ActivateTracker(a);
      if !cached[a] & !chain[a].entry[0].allocate then
        tracker[a].noAllocate := true;
      end;
      ClearDirectory();
      tracker[a].writePending := true;
      SendHomeResponse(r, a, WriteGrant);
    else
      SendHomeResponse(r, a, WbCancel);
      Pop(a);
    end;

  case CleanEvict:
    if HasEntry(a) & directory.state != DirBroadcast & directory.state != DirReserved then
      if directory.sharer[r] then
        directory.sharer[r] := false;
        if SharerCount() = 0 then
          ClearDirectory();
        end;
      end;
    end;
    SendHomeResponse(r, a, Comp);
    Pop(a);

  else
    error "chain holds no operation";
  endswitch;
end;

-- The first pass of a new chain head runs in the step that makes it head.
-- Nothing else on its line can happen in between, and the other line
-- sees the same chain either way.
procedure RunHeads();
begin
  for i: 0..CHAIN_LENGTH * 2 do
    for a: Addr do
      if chain[a].count > 0 then
        if tracker[a].phase = PhaseStart then
          FirstPass(a);
        end;
      end;
    end;
  end;
  for a: Addr do
    if chain[a].count > 0 then
      assert tracker[a].phase != PhaseStart "first pass left undone";
    end;
  end;
end;

-- The request is ordered as it is sent. A request still in its channel is
-- the same as one sent later, since ordering reads no host state.
procedure Issue(h: Host; a: Addr; op: Op; allocate: boolean);
begin
  line[h][a].op := op;
  Append(a, KindRequest, h, op, allocate);
  RunHeads();
end;

function Room(a: Addr): boolean;
begin
  return RequestCount(a) < CHAIN_REQUESTS;
end;

-- START

startstate
begin
  for h: Host do
    for a: Addr do
      undefine line[h][a];
      line[h][a].state := CacheI;
      line[h][a].buffer := BufferEmpty;
      line[h][a].op := OpNone;
      undefine channel[h][a];
      channel[h][a].snoop := SnoopNone;
      channel[h][a].hostResponse := HostNone;
      channel[h][a].snoopData := false;
      channel[h][a].writeData := false;
      channel[h][a].homeResponse := HomeNone;
      channel[h][a].readData := false;
    end;
  end;
  for a: Addr do
    undefine chain[a];
    chain[a].count := 0;
    undefine tracker[a];
    undefine home[a];
    undefine memory[a];
    undefine memoryWriteValue[a];
    for v: Value do
      ghost[a] := v;
      if NO_ALLOCATE | PREFETCH then
        memory[a] := v;
      else
        home[a] := v;
      end;
    end;
    cached[a] := !(NO_ALLOCATE | PREFETCH);
    memoryWrite[a] := false;
    prefetched[a] := false;
  end;
  ClearDirectory();
end;

-- HOST REQUESTS

-- A read or WriteBack that misses may find no allowed way, which only the
-- runs with NO_ALLOCATE explore.
function AllocationChoice(allocate: boolean): boolean;
begin
  return allocate | NO_ALLOCATE;
end;

ruleset h: Host; a: Addr; allocate: boolean do

  rule "host issues ReadShared"
    AllocationChoice(allocate) & Idle(h) & Room(a) & line[h][a].op = OpNone & line[h][a].state = CacheI & line[h][a].buffer = BufferEmpty
  ==>
  begin
    Issue(h, a, ReadShared, allocate);
  end;

  rule "host issues ReadOwn"
    AllocationChoice(allocate) & Idle(h) & Room(a) & line[h][a].op = OpNone & line[h][a].buffer = BufferEmpty
    & (line[h][a].state = CacheI | line[h][a].state = CacheS)
  ==>
  begin
    Issue(h, a, ReadOwn, allocate);
  end;

  rule "host issues ReadOnce"
    AllocationChoice(allocate) & READ_ONCE & Idle(h) & Room(a) & line[h][a].op = OpNone & line[h][a].state = CacheI & line[h][a].buffer = BufferEmpty
  ==>
  begin
    Issue(h, a, ReadOnce, allocate);
  end;

  rule "host issues WriteNoSnoop"
    allocate & WRITE_NO_SNOOP & Idle(h) & Room(a) & line[h][a].op = OpNone & line[h][a].buffer = BufferEmpty
  ==>
  begin
    Issue(h, a, WriteNoSnoop, allocate);
  end;

  rule "host issues WriteBack"
    AllocationChoice(allocate) & Idle(h) & Room(a) & line[h][a].op = OpNone & line[h][a].state = CacheUD
  ==>
  begin
    line[h][a].buffer := BufferDirty;
    line[h][a].bufferValue := line[h][a].value;
    line[h][a].state := CacheI;
    undefine line[h][a].value;
    Issue(h, a, WriteBack, allocate);
  end;

  rule "host issues CleanEvict"
    allocate & Idle(h) & Room(a) & line[h][a].op = OpNone & (line[h][a].state = CacheS | line[h][a].state = CacheUC)
  ==>
  begin
    line[h][a].state := CacheI;
    undefine line[h][a].value;
    Issue(h, a, CleanEvict, allocate);
  end;

end;

ruleset h: Host; a: Addr do

  rule "host drops a clean line"
    line[h][a].state = CacheS | line[h][a].state = CacheUC
  ==>
  begin
    line[h][a].state := CacheI;
    undefine line[h][a].value;
  end;

end;

ruleset h: Host; a: Addr; v: Value do
  rule "host stores"
    (line[h][a].state = CacheUC | line[h][a].state = CacheUD) & line[h][a].value != v
  ==>
  begin
    line[h][a].state := CacheUD;
    line[h][a].value := v;
    ghost[a] := v;
  end;
end;

-- HOST RECEIVES

ruleset h: Host; a: Addr do

  rule "host answers a snoop"
    channel[h][a].snoop != SnoopNone
  ==>
  var data: boolean; value: Value; shared: boolean;
  begin
    assert channel[h][a].hostResponse = HostNone "response slot busy";
    assert !channel[h][a].snoopData "snoop data slot busy";
    data := false;
    shared := false;
    if line[h][a].buffer = BufferDirty then
      data := true;
      value := line[h][a].bufferValue;
      line[h][a].buffer := BufferGone;
      undefine line[h][a].bufferValue;
    elsif line[h][a].state = CacheUD then
      data := true;
      value := line[h][a].value;
    end;
    if channel[h][a].snoop = SnpData & line[h][a].state != CacheI then
      line[h][a].state := CacheS;
      shared := true;
    else
      line[h][a].state := CacheI;
      undefine line[h][a].value;
    end;
    channel[h][a].snoop := SnoopNone;
    channel[h][a].hostResponse := SnpResp;
    channel[h][a].responseShared := shared;
    channel[h][a].responseData := data;
    if data then
      channel[h][a].snoopData := true;
      channel[h][a].snoopDataValue := value;
    end;
  end;

  rule "host receives read data"
    channel[h][a].readData
  ==>
  var op: Op;
  begin
    op := line[h][a].op;
    if op = ReadOnce then
      if channel[h][a].readGrant != GrantI then
        error "ReadOnce granted a cached state";
      end;
    elsif op = ReadShared then
      if channel[h][a].readGrant != GrantSC then
        error "ReadShared granted a state other than SC";
      end;
    elsif op = ReadOwn then
      if channel[h][a].readGrant != GrantUC then
        error "ReadOwn granted a shared state";
      end;
    else
      error "read data with no read outstanding";
    end;
    if op != ReadOnce then
      assert channel[h][a].hostResponse = HostNone "response slot busy";
      if channel[h][a].readGrant = GrantUC then
        line[h][a].state := CacheUC;
      else
        line[h][a].state := CacheS;
      end;
      line[h][a].value := channel[h][a].readValue;
      channel[h][a].hostResponse := CompAck;
    end;
    line[h][a].op := OpNone;
    channel[h][a].readData := false;
    undefine channel[h][a].readGrant;
    undefine channel[h][a].readValue;
  end;

  rule "host receives WbCancel or Comp"
    channel[h][a].homeResponse = WbCancel | channel[h][a].homeResponse = Comp
  ==>
  begin
    if channel[h][a].homeResponse = WbCancel then
      if line[h][a].op != WriteBack then
        error "WbCancel with no writeback outstanding";
      end;
      if line[h][a].buffer != BufferGone then
        error "WbCancel drops dirty data";
      end;
      line[h][a].buffer := BufferEmpty;
    else
      if line[h][a].op != CleanEvict then
        error "Comp with no clean evict outstanding";
      end;
    end;
    line[h][a].op := OpNone;
    channel[h][a].homeResponse := HomeNone;
  end;

end;

ruleset h: Host; a: Addr; v: Value; mask: boolean do
  rule "host sends WriteNoSnoop data"
    channel[h][a].homeResponse = WriteGrant & line[h][a].op = WriteNoSnoop
  ==>
  begin
    assert !channel[h][a].writeData "write data slot busy";
    channel[h][a].writeData := true;
    channel[h][a].writeValue := v;
    channel[h][a].writeMask := mask;
    line[h][a].op := OpNone;
    channel[h][a].homeResponse := HomeNone;
  end;
end;

ruleset h: Host; a: Addr do
  rule "host sends writeback data"
    channel[h][a].homeResponse = WriteGrant & line[h][a].op != WriteNoSnoop
  ==>
  begin
    if line[h][a].op != WriteBack then
      error "WriteGrant with no write outstanding";
    end;
    if line[h][a].buffer != BufferDirty then
      error "WriteGrant for a writeback whose data left by snoop";
    end;
    assert !channel[h][a].writeData "write data slot busy";
    channel[h][a].writeData := true;
    channel[h][a].writeValue := line[h][a].bufferValue;
    channel[h][a].writeMask := true;
    line[h][a].buffer := BufferEmpty;
    undefine line[h][a].bufferValue;
    line[h][a].op := OpNone;
    channel[h][a].homeResponse := HomeNone;
  end;
end;

-- HOME RECEIVES

-- WriteBack data that goes around the cache waits in the line buffer while
-- an earlier write of the line is in the pending-write table.
function WriteAroundWaits(h: Host; a: Addr): boolean;
begin
  return HeadIsRequestFrom(h, a) & tracker[a].phase = PhaseActive
       & chain[a].entry[0].op = WriteBack & tracker[a].noAllocate
       & memoryWrite[a];
end;

ruleset h: Host; a: Addr do

  rule "home receives a response"
    channel[h][a].hostResponse != HostNone
  ==>
  begin
    if channel[h][a].hostResponse = CompAck then
      if !(HeadIsRequestFrom(h, a) & tracker[a].phase = PhaseActive
           & tracker[a].ackPending & !tracker[a].sendData) then
        error "unexpected CompAck";
      end;
      tracker[a].ackPending := false;
    else
      if !(chain[a].count > 0 & tracker[a].phase = PhaseActive & tracker[a].pending[h]) then
        error "unexpected snoop response";
      end;
      if tracker[a].invalidate & channel[h][a].responseShared then
        error "host kept a copy after SnpInv";
      end;
      tracker[a].pending[h] := false;
      if tracker[a].probe & channel[h][a].responseShared then
        tracker[a].survivor[h] := true;
      end;
      if channel[h][a].responseData then
        if tracker[a].dataEarly[h] then
          tracker[a].dataEarly[h] := false;
        else
          tracker[a].dataDue[h] := true;
        end;
      elsif tracker[a].dataEarly[h] then
        error "snoop data from a host that answered without data";
      end;
    end;
    channel[h][a].hostResponse := HostNone;
    undefine channel[h][a].responseShared;
    undefine channel[h][a].responseData;
    Advance(a);
    RunHeads();
  end;

  rule "home receives snoop data"
    channel[h][a].snoopData
  ==>
  begin
    if !(chain[a].count > 0 & tracker[a].phase = PhaseActive
         & (tracker[a].pending[h] | tracker[a].dataDue[h])) then
      error "unexpected snoop data";
    end;
    if tracker[a].dataArrived then
      error "second snoop data for one tracker";
    end;
    tracker[a].dataArrived := true;
    tracker[a].dataValue := channel[h][a].snoopDataValue;
    if tracker[a].dataDue[h] then
      tracker[a].dataDue[h] := false;
    else
      tracker[a].dataEarly[h] := true;
    end;
    channel[h][a].snoopData := false;
    undefine channel[h][a].snoopDataValue;
    Advance(a);
    RunHeads();
  end;

  rule "home receives write data"
    channel[h][a].writeData & !WriteAroundWaits(h, a)
  ==>
  begin
    if !(HeadIsRequestFrom(h, a) & tracker[a].phase = PhaseActive
         & tracker[a].writePending & !tracker[a].writeArrived) then
      error "unexpected write data";
    end;
    if chain[a].entry[0].op = WriteBack then
      assert channel[h][a].writeValue = ghost[a] "writeback data is not the last write";
      if cached[a] then
        WriteHome(a, channel[h][a].writeValue);
      elsif tracker[a].noAllocate then
        WriteMemory(a, channel[h][a].writeValue);
      else
        cached[a] := true;
        WriteHome(a, channel[h][a].writeValue);
      end;
      tracker[a].writePending := false;
    else
      tracker[a].writeArrived := true;
      tracker[a].writeValue := channel[h][a].writeValue;
      tracker[a].writeMask := channel[h][a].writeMask;
    end;
    channel[h][a].writeData := false;
    undefine channel[h][a].writeValue;
    undefine channel[h][a].writeMask;
    Advance(a);
    RunHeads();
  end;

end;

-- HOME CACHE AND MEMORY

ruleset a: Addr do

  -- Another line's miss takes the way of an idle line and writes it back.
  rule "home evicts a cached line"
    (NO_ALLOCATE | PREFETCH) & cached[a] & !prefetched[a] & chain[a].count = 0 & !memoryWrite[a]
  ==>
  begin
    WriteMemory(a, home[a]);
    cached[a] := false;
    undefine home[a];
  end;

  rule "memory completes a write"
    memoryWrite[a]
  ==>
  begin
    if !(PREFETCH & cached[a]) then
      memory[a] := memoryWriteValue[a];
    end;
    memoryWrite[a] := false;
    undefine memoryWriteValue[a];
    Advance(a);
    RunHeads();
  end;

end;

-- PREFETCH

function PrefetchCount(): 0..ADDR_COUNT;
var n: 0..ADDR_COUNT;
begin
  n := 0;
  for a: Addr do
    if HeadIsPrefetch(a) then
      n := n + 1;
    end;
  end;
  return n;
end;

ruleset a: Addr do

  -- A prefetch that finds another tracker ordered on its line is dropped
  -- and changes nothing, so only the one that finds the line idle is kept.
  rule "home takes a prefetch"
    PREFETCH & chain[a].count = 0 & PrefetchCount() < PREFETCH_TRACKERS
  ==>
  begin
    chain[a].entry[0].kind := KindPrefetch;
    chain[a].count := 1;
    StartTracker(a);
    RunHeads();
  end;

  -- The memory read waits for a write of the line in the pending-write table.
  rule "memory returns a prefetch fill"
    HeadIsPrefetch(a) & tracker[a].phase = PhaseActive & !memoryWrite[a]
  ==>
  begin
    cached[a] := true;
    home[a] := memory[a];
    prefetched[a] := true;
    Pop(a);
    RunHeads();
  end;

  -- A poisoned fill installs nothing, and a demand chained behind then misses.
  rule "memory returns a poisoned prefetch fill"
    HeadIsPrefetch(a) & tracker[a].phase = PhaseActive & !memoryWrite[a]
  ==>
  begin
    Pop(a);
    RunHeads();
  end;

  -- A read that finds the prefetch's memory read in flight takes it over. It
  -- becomes the head and allocates the prefetch's way, and the read it would
  -- have sent is the prefetch's, which reads memory at the same point.
  rule "a read takes over a prefetch"
    HeadIsPrefetch(a) & tracker[a].phase = PhaseActive & chain[a].count > 1
    & chain[a].entry[1].kind = KindRequest
    & (chain[a].entry[1].op = ReadShared | chain[a].entry[1].op = ReadOwn | chain[a].entry[1].op = ReadOnce)
  ==>
  begin
    Pop(a);
    chain[a].entry[0].allocate := true;
    RunHeads();
  end;

  -- A prefetched line is clean, so its eviction writes nothing.
  rule "home evicts a prefetched line"
    prefetched[a] & chain[a].count = 0
  ==>
  begin
    cached[a] := false;
    prefetched[a] := false;
    undefine home[a];
  end;

end;

-- INVARIANTS

invariant "single writer"
  forall a: Addr do
    forall h: Host do
      Writable(h, a) ->
        forall g: Host do
          g = h | !Holds(g, a)
        endforall
    endforall
  endforall;

invariant "every holder is named"
  forall a: Addr do
    forall h: Host do
      Holds(h, a) -> Named(h, a)
    endforall
  endforall;

invariant "every copy holds the last write"
  forall a: Addr do
    forall h: Host do
      (line[h][a].state != CacheI -> line[h][a].value = ghost[a])
      & (line[h][a].buffer = BufferDirty -> line[h][a].bufferValue = ghost[a])
      & ((channel[h][a].readData & channel[h][a].readGrant != GrantI)
           -> channel[h][a].readValue = ghost[a])
    endforall
  endforall;

invariant "a prefetched line is current and clean"
  forall a: Addr do
    prefetched[a] -> (cached[a] & !memoryWrite[a]
                      & home[a] = memory[a] & home[a] = ghost[a])
  endforall;

invariant "one entry per way"
  directory.used -> (directory.state = DirReserved
                     | directory.state = DirBroadcast
                     | exists h: Host do directory.sharer[h] endexists);

invariant "exclusive entry has one owner"
  (directory.used & directory.state = DirExclusive) -> SharerCount() = 1;

invariant "pointer entry within its pointers"
  (directory.used & directory.state = DirShared) -> SharerCount() <= POINTER_COUNT;

-- PROGRESS

ruleset h: Host; a: Addr do
  liveness "every request completes"
    line[h][a].op = OpNone & line[h][a].buffer = BufferEmpty;
end;

ruleset a: Addr do
  liveness "every chain drains"
    chain[a].count = 0;
end;
