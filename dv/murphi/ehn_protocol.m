-- Slice coherence protocol

const
  NODE_COUNT: 3;
  LINE_COUNT: 2;
  TRACKER_COUNT: 1;
  SF_WAY_COUNT: 1;
  VICTIM_COUNT: 1;
  ACTIVE_LIMIT: 1;

  -- Flows in the run. make model runs the model once per set of flows (see doc/models.rst).
  DCT_ON: true;
  DMT_ON: true;
  EXCL_ON: true;
  STASH_WRITE_ON: true;
  STASH_ONCE_ON: true;

  -- Common requests that the shorter runs leave out. ONCE_CLEAN_ON switches ReadOnce and WriteCleanFull,
  -- and SHARED_VICTIM_ON lets more than one cache hold line 1 at a time.
  ONCE_CLEAN_ON: true;
  MAKE_UNIQUE_ON: true;
  WRITE_UNIQUE_ON: true;
  SHARED_VICTIM_ON: true;

type
  Node: scalarset(NODE_COUNT);
  Line: 0..LINE_COUNT - 1;
  Entry: scalarset(TRACKER_COUNT);
  Way: scalarset(SF_WAY_COUNT);
  Victim: scalarset(VICTIM_COUNT);
  Choice: 0..1;
  QueueIndex: 0..NODE_COUNT - 1;
  QueueCount: 0..NODE_COUNT;

  CacheState: enum {CI, CSC, CSD, CUC, CUD};

  Opcode: enum {
    ReadShared, ReadUnique, CleanUnique, MakeUnique, Evict, WriteBackFull,
    WriteCleanFull, ReadOnce, WriteUniqueFull, WriteUniqueFullStash, StashOnceShared,
    WriteUniquePtlStash, StashOnceUnique
  };

  SnoopOp: enum {
    SnpOnce, SnpClean, SnpShared, SnpUnique, SnpCleanInvalid, SnpMakeInvalid,
    SnpOnceFwd, SnpSharedFwd, SnpUniqueFwd, SnpUniqueStash, SnpStashShared, SnpStashUnique
  };

  -- Each message class has one place per node (and line), which is all that the protocol
  -- ever needs in flight. Posting into a busy place is an error, so the bound is checked.
  -- Places are delivered in any order, so the channels are unordered.
  RequestMessage: record
    allowRetry: boolean;
  end;

  ResponseType: enum {RetryAck, Comp, CompDBIDResp, CompData};
  ResponseMessage: record
    kind: ResponseType;
    line: Line;
    entry: Entry;
    state: CacheState;
    pd: boolean;
    data: boolean;
  end;

  SnoopMessage: record
    op: SnoopOp;
    entry: Entry;
    victim: Victim;
    retToSrc: boolean;
    target: Node;
  end;

  StashDataMessage: record
    entry: Entry;
    state: CacheState;
    pd: boolean;
    data: boolean;
  end;

  AnswerType: enum {SnpResp, SnpRespData, SnpRespFwded};
  AnswerMessage: record
    kind: AnswerType;
    entry: Entry;
    victim: Victim;
    state: CacheState;
    fwd: CacheState;
    pd: boolean;
    pull: boolean;
    data: boolean;
  end;

  AckMessage: record
    entry: Entry;
  end;

  -- A direct memory read names the tracker entry as its TxnID, so memory's CompData carries it as DBID.
  MemReadMessage: record
    line: Line;
    target: Node;
    state: CacheState;
  end;

  WriteType: enum {CopyBackWrData, NonCopyBackWrData};
  WriteMessage: record
    kind: WriteType;
    line: Line;
    entry: Entry;
    state: CacheState;
    pd: boolean;
    data: boolean;
  end;

  CacheLine: record
    state: CacheState;
    data: boolean;
    pulled: boolean;
  end;

  RequestPhase: enum {RIdle, RPending, RRetried};

  Requester: record
    phase: RequestPhase;
    op: Opcode;
    line: Line;
    target: Node;
    credit: boolean;
    excl: boolean;
  end;

  TrackerPhase: enum {TFree, TSleep, TReady, TActive};
  TrackerStage: enum {Gather, Stash, Finish};

  TrackerEntry: record
    phase: TrackerPhase;
    op: Opcode;
    requester: Node;
    line: Line;
    target: Node;
    stage: TrackerStage;
    snoopWait: array [Node] of boolean;
    owner: Node;
    ownerState: CacheState;
    fwd: CacheState;
    haveData: boolean;
    data: boolean;
    dirty: boolean;
    compSent: boolean;
    ackWait: boolean;
    dataWait: boolean;
    listed: boolean;
    targetState: CacheState;
    pulled: boolean;
    receiptWait: boolean;
    excl: boolean;
    snoopData: boolean;
  end;

  SfEntry: record
    line: Line;
    present: array [Node] of boolean;
    owner: Node;
  end;

  VictimEntry: record
    line: Line;
    wait: array [Node] of boolean;
  end;

var
  cache: array [Node] of array [Line] of CacheLine;
  requester: array [Node] of Requester;

  request: array [Node] of RequestMessage;
  response: array [Node] of ResponseMessage;
  grant: array [Node] of boolean;
  snoop: array [Node] of array [Line] of SnoopMessage;
  stashData: array [Node] of array [Line] of StashDataMessage;
  answer: array [Node] of array [Line] of AnswerMessage;
  compAck: array [Node] of array [Line] of AckMessage;
  writeData: array [Node] of array [Line] of WriteMessage;

  tracker: array [Entry] of TrackerEntry;
  sf: array [Way] of SfEntry;
  victim: array [Victim] of VictimEntry;
  creditQueue: array [QueueIndex] of Node;
  creditCount: QueueCount;
  reserved: 0..TRACKER_COUNT;
  memory: array [Line] of boolean;

  memRead: array [Entry] of MemReadMessage;
  receipt: array [Entry] of boolean;

  -- Exclusive monitor, one slot per requester. exclFresh is a ghost: no write to the slot's line since the
  -- exclusive load (or failed exclusive store) that set the slot.
  monitor: array [Node] of Line;
  exclFresh: array [Node] of boolean;

-- Channels

procedure PostRetry(n: Node; l: Line);
begin
  if !isundefined(response[n].kind) then
    error "response place busy";
  end;
  response[n].kind := RetryAck;
  response[n].line := l;
  response[n].pd := false;
end;

procedure PostResponse(kind: ResponseType; n: Node; l: Line; e: Entry; st: CacheState);
begin
  if !isundefined(response[n].kind) then
    error "response place busy";
  end;
  response[n].kind := kind;
  response[n].line := l;
  response[n].entry := e;
  response[n].state := st;
  response[n].pd := false;
end;

-- Every read is checked for the latest data when it leaves the home or a forwarding owner.
procedure PostCompData(n: Node; l: Line; e: Entry; st: CacheState; pd: boolean; d: boolean; stash: boolean);
begin
  assert d "read returns stale data";
  if stash then
    if !isundefined(stashData[n][l].entry) then
      error "stash data place busy";
    end;
    stashData[n][l].entry := e;
    stashData[n][l].state := st;
    stashData[n][l].pd := pd;
    stashData[n][l].data := d;
  else
    if !isundefined(response[n].kind) then
      error "response place busy";
    end;
    response[n].kind := CompData;
    response[n].line := l;
    response[n].entry := e;
    response[n].state := st;
    response[n].pd := pd;
    response[n].data := d;
  end;
end;

procedure PostSnoop(op: SnoopOp; n: Node; e: Entry; retToSrc: boolean);
var l: Line;
begin
  l := tracker[e].line;
  if !isundefined(snoop[n][l].op) then
    error "snoop place busy";
  end;
  snoop[n][l].op := op;
  snoop[n][l].entry := e;
  snoop[n][l].retToSrc := retToSrc;
  if op = SnpOnceFwd | op = SnpSharedFwd | op = SnpUniqueFwd then
    snoop[n][l].target := tracker[e].requester;
  end;
end;

procedure PostVictimSnoop(n: Node; v: Victim);
var l: Line;
begin
  l := victim[v].line;
  if !isundefined(snoop[n][l].op) then
    error "snoop place busy";
  end;
  snoop[n][l].op := SnpCleanInvalid;
  snoop[n][l].victim := v;
  snoop[n][l].retToSrc := false;
end;

procedure PostAck(n: Node; l: Line; e: Entry);
begin
  if !isundefined(compAck[n][l].entry) then
    error "CompAck place busy";
  end;
  compAck[n][l].entry := e;
end;

-- Data

-- Data are tracked by freshness: a write makes every other copy of the line stale.
-- Write data on its way to the home is the newer value and stays fresh.
procedure Overwrite(l: Line; writer: Node);
begin
  memory[l] := false;
  for n: Node do
    if !isundefined(monitor[n]) & monitor[n] = l & n != writer then
      exclFresh[n] := false;
    end;
  end;
  for n: Node do
    if cache[n][l].state != CI then
      cache[n][l].data := false;
    end;
    if !isundefined(response[n].kind) & response[n].line = l & !isundefined(response[n].data) then
      response[n].data := false;
    end;
    if !isundefined(stashData[n][l].entry) then
      stashData[n][l].data := false;
    end;
    if !isundefined(answer[n][l].data) then
      answer[n][l].data := false;
    end;
    if !isundefined(writeData[n][l].kind) & writeData[n][l].kind = CopyBackWrData &
       !isundefined(writeData[n][l].data) then
      writeData[n][l].data := false;
    end;
  end;
  for e: Entry do
    if tracker[e].phase = TActive & tracker[e].line = l & tracker[e].haveData then
      tracker[e].data := false;
    end;
  end;
end;

procedure WriteMemory(l: Line; d: boolean);
begin
  assert d "memory written with stale data";
  memory[l] := true;
end;

-- Exclusive monitor

-- Empty every slot that holds the line, but the keeper's
procedure ClearSlots(l: Line; keeper: Node; keep: boolean);
begin
  for n: Node do
    if !isundefined(monitor[n]) & monitor[n] = l & !(keep & n = keeper) then
      undefine monitor[n];
      undefine exclFresh[n];
    end;
  end;
end;

-- A read that grants UC or UD lets its requester write the line without a further request
procedure GrantUnique(l: Line; n: Node);
begin
  ClearSlots(l, n, true);
end;

procedure SetSlot(n: Node; l: Line; fresh: boolean);
begin
  monitor[n] := l;
  exclFresh[n] := fresh;
end;

-- Direct memory transfer

procedure PostMemRead(e: Entry; n: Node; st: CacheState);
begin
  if !isundefined(memRead[e].line) then
    error "memory read place busy";
  end;
  memRead[e].line := tracker[e].line;
  memRead[e].target := n;
  memRead[e].state := st;
  tracker[e].receiptWait := true;
  tracker[e].compSent := true;
end;

-- Snoop filter

function SfHit(w: Way; l: Line): boolean;
begin
  return !isundefined(sf[w].line) & sf[w].line = l;
end;

function SfHas(l: Line): boolean;
begin
  return exists w: Way do SfHit(w, l) end;
end;

function SfWay(l: Line): Way;
begin
  for w: Way do
    if SfHit(w, l) then
      return w;
    end;
  end;
  error "no snoop filter entry";
end;

function Present(l: Line; n: Node): boolean;
begin
  return exists w: Way do SfHit(w, l) & sf[w].present[n] end;
end;

function OwnerIs(l: Line; n: Node): boolean;
begin
  return exists w: Way do SfHit(w, l) & !isundefined(sf[w].owner) & sf[w].owner = n end;
end;

function VictimLive(l: Line): boolean;
begin
  return exists v: Victim do !isundefined(victim[v].line) & victim[v].line = l end;
end;

function VictimWaits(l: Line; n: Node): boolean;
begin
  return exists v: Victim do !isundefined(victim[v].line) & victim[v].line = l & victim[v].wait[n] end;
end;

function VictimFree(): boolean;
begin
  return exists v: Victim do isundefined(victim[v].line) end;
end;

function LineLocked(l: Line): boolean;
begin
  return exists e: Entry do tracker[e].phase = TActive & tracker[e].line = l end;
end;

procedure DropHolder(l: Line; n: Node);
var w: Way;
begin
  if SfHas(l) then
    w := SfWay(l);
    sf[w].present[n] := false;
    if !isundefined(sf[w].owner) & sf[w].owner = n then
      undefine sf[w].owner;
    end;
    if forall k: Node do !sf[w].present[k] end then
      undefine sf[w];
    end;
  end;
end;

function OthersPresent(l: Line; a: Node; b: Node): boolean;
begin
  return exists k: Node do k != a & k != b & Present(l, k) end;
end;

function NeedsEntry(op: Opcode): boolean;
begin
  return op = ReadShared | op = ReadUnique | op = CleanUnique | op = MakeUnique |
         op = WriteUniqueFullStash | op = StashOnceShared | op = WriteUniquePtlStash | op = StashOnceUnique;
end;

function NeedsVictim(e: Entry): boolean;
begin
  return NeedsEntry(tracker[e].op) & !SfHas(tracker[e].line) &
         !(exists w: Way do isundefined(sf[w].line) end);
end;

function CanVictimize(w: Way): boolean;
begin
  return !isundefined(sf[w].line) & !LineLocked(sf[w].line) & VictimFree();
end;

-- Move an unlocked way to the victim buffer and back-invalidate its holders.
procedure Victimize(w: Way);
begin
  for v: Victim do
    if isundefined(victim[v].line) then
      victim[v].line := sf[w].line;
      for n: Node do
        victim[v].wait[n] := sf[w].present[n];
        if sf[w].present[n] then
          PostVictimSnoop(n, v);
        end;
      end;
      undefine sf[w];
      return;
    end;
  end;
  error "victim buffer full";
end;

-- Take a way for the line, evicting way w when the set is full.
procedure Allocate(l: Line; w: Way);
begin
  if !(exists x: Way do isundefined(sf[x].line) end) then
    Victimize(w);
  end;
  for x: Way do
    if isundefined(sf[x].line) then
      sf[x].line := l;
      for n: Node do
        sf[x].present[n] := false;
      end;
      undefine sf[x].owner;
      return;
    end;
  end;
  error "allocation failed";
end;

-- Tracker

function FreeEntries(): 0..TRACKER_COUNT;
var count: 0..TRACKER_COUNT;
begin
  count := 0;
  for e: Entry do
    if tracker[e].phase = TFree then
      count := count + 1;
    end;
  end;
  assert count >= reserved "reservations exceed free entries";
  return count - reserved;
end;

function LineBusy(l: Line): boolean;
begin
  return VictimLive(l) |
         exists e: Entry do tracker[e].phase != TFree & tracker[e].line = l end;
end;

function Waiting(e: Entry): boolean;
begin
  return exists n: Node do tracker[e].snoopWait[n] end;
end;

procedure Retire(e: Entry);
begin
  undefine tracker[e];
  tracker[e].phase := TFree;
end;

function IsStash(op: Opcode): boolean;
begin
  return op = WriteUniqueFullStash | op = StashOnceShared | op = WriteUniquePtlStash | op = StashOnceUnique;
end;

function IsStashWrite(op: Opcode): boolean;
begin
  return op = WriteUniqueFullStash | op = WriteUniquePtlStash;
end;

-- Request pass

procedure RequestPass(e: Entry; w: Way; dct: boolean; dmt: boolean);
var r: Node; l: Line; t: Node; x: Way; o: Node; op: Opcode; others: boolean;
begin
  r := tracker[e].requester;
  l := tracker[e].line;
  op := tracker[e].op;
  tracker[e].phase := TActive;

  -- allocate where the flow lists a holder
  if NeedsEntry(op) & !SfHas(l) then
    Allocate(l, w);
  end;
  if SfHas(l) then
    x := SfWay(l);
  end;

  -- a stash requester holds I, so a listing of it is stale and it is never snooped
  if IsStash(op) then
    sf[x].present[r] := false;
    if !isundefined(sf[x].owner) & sf[x].owner = r then
      undefine sf[x].owner;
    end;
  end;

  if op = ReadShared then
    if tracker[e].excl then
      SetSlot(r, l, false);
    end;
    -- a listing of the requester is stale, as it reads from I
    sf[x].present[r] := false;
    if !isundefined(sf[x].owner) & sf[x].owner = r then
      undefine sf[x].owner;
    end;
    tracker[e].ackWait := true;
    if !isundefined(sf[x].owner) then
      o := sf[x].owner;
      tracker[e].owner := o;
      tracker[e].snoopWait[o] := true;
      sf[x].present[r] := true;
      -- an owner with sharers may not pass dirty data
      if dct then
        PostSnoop(SnpSharedFwd, o, e, true);
      elsif OthersPresent(l, r, o) then
        PostSnoop(SnpClean, o, e, true);
      else
        PostSnoop(SnpShared, o, e, true);
      end;
    else
      others := OthersPresent(l, r, r);
      sf[x].present[r] := true;
      if others then
        PostCompData(r, l, e, CSC, false, memory[l], false);
      else
        sf[x].owner := r;
        GrantUnique(l, r);
        if dmt then
          PostMemRead(e, r, CUC);
        else
          PostCompData(r, l, e, CUC, false, memory[l], false);
        end;
      end;
      tracker[e].compSent := true;
      tracker[e].stage := Finish;
    end;

  elsif op = ReadUnique then
    ClearSlots(l, r, false);
    if dmt then
      PostMemRead(e, r, CUC);
    end;
    if !isundefined(sf[x].owner) & sf[x].owner = r then
      undefine sf[x].owner;
    end;
    tracker[e].ackWait := true;
    for k: Node do
      if k != r & sf[x].present[k] then
        tracker[e].snoopWait[k] := true;
        if !isundefined(sf[x].owner) & sf[x].owner = k then
          tracker[e].owner := k;
          -- forward only from a sole holder, as sharers must be gone before the data is used
          if dct & !OthersPresent(l, r, k) then
            PostSnoop(SnpUniqueFwd, k, e, true);
          else
            PostSnoop(SnpUnique, k, e, true);
          end;
        else
          PostSnoop(SnpUnique, k, e, false);
        end;
      end;
    end;
    sf[x].present[r] := true;

  elsif op = CleanUnique & tracker[e].excl & (isundefined(monitor[r]) | monitor[r] != l) then
    -- failed exclusive store: no snoop and no change to the filter
    if forall k: Node do !sf[x].present[k] end then
      undefine sf[x];
    end;
    SetSlot(r, l, true);
    tracker[e].ackWait := true;
    PostResponse(Comp, r, l, e, CSC);
    tracker[e].compSent := true;
    tracker[e].stage := Finish;

  elsif op = CleanUnique | op = MakeUnique then
    if tracker[e].excl then
      assert exclFresh[r] "exclusive store passes after another write to the line";
      ClearSlots(l, r, true);
    else
      ClearSlots(l, r, false);
    end;
    tracker[e].ackWait := true;
    for k: Node do
      if k != r & sf[x].present[k] then
        tracker[e].snoopWait[k] := true;
        if op = CleanUnique then
          PostSnoop(SnpCleanInvalid, k, e, false);
        else
          PostSnoop(SnpMakeInvalid, k, e, false);
        end;
      end;
    end;
    sf[x].present[r] := true;

  elsif op = Evict then
    DropHolder(l, r);
    PostResponse(Comp, r, l, e, CI);
    tracker[e].stage := Finish;

  elsif op = WriteBackFull | op = WriteCleanFull then
    tracker[e].dataWait := true;
    PostResponse(CompDBIDResp, r, l, e, CI);

  elsif op = ReadOnce then
    if SfHas(l) & !isundefined(sf[x].owner) & sf[x].owner != r then
      o := sf[x].owner;
      tracker[e].owner := o;
      tracker[e].snoopWait[o] := true;
      if dct then
        PostSnoop(SnpOnceFwd, o, e, true);
      else
        PostSnoop(SnpOnce, o, e, true);
      end;
    elsif dmt then
      PostMemRead(e, r, CI);
      tracker[e].stage := Finish;
    else
      PostCompData(r, l, e, CI, false, memory[l], false);
      tracker[e].compSent := true;
      tracker[e].stage := Finish;
    end;

  elsif op = WriteUniqueFull | op = WriteUniqueFullStash then
    ClearSlots(l, r, false);
    if SfHas(l) then
      for k: Node do
        if k != r & sf[x].present[k] then
          tracker[e].snoopWait[k] := true;
          PostSnoop(SnpMakeInvalid, k, e, false);
        end;
      end;
    end;
    if op = WriteUniqueFullStash then
      sf[x].present[tracker[e].target] := true;
    end;
    tracker[e].dataWait := true;
    PostResponse(CompDBIDResp, r, l, e, CI);

  elsif op = StashOnceShared then
    t := tracker[e].target;
    PostResponse(Comp, r, l, e, CI);
    sf[x].present[t] := true;
    -- gather the line from an owner other than the target
    if !isundefined(sf[x].owner) & sf[x].owner != t then
      o := sf[x].owner;
      tracker[e].owner := o;
      tracker[e].snoopWait[o] := true;
      PostSnoop(SnpShared, o, e, true);
    end;

  elsif op = WriteUniquePtlStash then
    ClearSlots(l, r, false);
    for k: Node do
      if k != r & sf[x].present[k] then
        tracker[e].snoopWait[k] := true;
        if !isundefined(sf[x].owner) & sf[x].owner = k then
          tracker[e].owner := k;
          PostSnoop(SnpCleanInvalid, k, e, true);
        else
          PostSnoop(SnpCleanInvalid, k, e, false);
        end;
      end;
    end;
    sf[x].present[tracker[e].target] := true;
    tracker[e].dataWait := true;
    PostResponse(CompDBIDResp, r, l, e, CI);

  elsif op = StashOnceUnique then
    t := tracker[e].target;
    ClearSlots(l, t, false);
    PostResponse(Comp, r, l, e, CI);
    sf[x].present[t] := true;
    -- every other holder gives up the line, and an owner returns its data
    for k: Node do
      if k != t & sf[x].present[k] then
        tracker[e].snoopWait[k] := true;
        if !isundefined(sf[x].owner) & sf[x].owner = k then
          tracker[e].owner := k;
          PostSnoop(SnpUnique, k, e, true);
        else
          PostSnoop(SnpUnique, k, e, false);
        end;
      end;
    end;

  else
    error "unknown opcode";
  end;
end;

-- Result pass

procedure ResultPass(e: Entry);
var r: Node; l: Line; t: Node; x: Way; o: Node; op: Opcode; st: CacheState; base: boolean;
begin
  r := tracker[e].requester;
  l := tracker[e].line;
  op := tracker[e].op;
  if SfHas(l) then
    x := SfWay(l);
  end;
  tracker[e].stage := Finish;

  if op = ReadShared then
    o := tracker[e].owner;
    st := tracker[e].ownerState;
    if !isundefined(tracker[e].fwd) then
      -- the owner forwarded the data
      if st = CI then
        if tracker[e].fwd = CUD & OthersPresent(l, r, o) then
          error "dirty data forwarded while other holders are listed";
        end;
        sf[x].present[o] := false;
        sf[x].owner := r;
        GrantUnique(l, r);
      elsif st = CSD then
        sf[x].owner := o;
      else
        undefine sf[x].owner;
      end;
    elsif tracker[e].haveData & st != CI then
      if st = CSD then
        sf[x].owner := o;
      else
        undefine sf[x].owner;
      end;
      PostCompData(r, l, e, CSC, false, tracker[e].data, false);
    elsif tracker[e].haveData & tracker[e].dirty then
      if OthersPresent(l, r, o) then
        error "dirty data passed while other holders are listed";
      end;
      sf[x].present[o] := false;
      sf[x].owner := r;
      GrantUnique(l, r);
      PostCompData(r, l, e, CUD, true, tracker[e].data, false);
    else
      sf[x].present[o] := false;
      undefine sf[x].owner;
      if OthersPresent(l, r, o) then
        PostCompData(r, l, e, CSC, false, memory[l], false);
      else
        sf[x].owner := r;
        GrantUnique(l, r);
        PostCompData(r, l, e, CUC, false, memory[l], false);
      end;
    end;
    tracker[e].compSent := true;

  elsif op = ReadUnique | op = CleanUnique | op = MakeUnique then
    for k: Node do
      sf[x].present[k] := (k = r);
    end;
    sf[x].owner := r;
    if op = ReadUnique then
      -- the data leaves only after every holder has answered
      if !tracker[e].compSent then
        if tracker[e].haveData & tracker[e].dirty then
          PostCompData(r, l, e, CUD, true, tracker[e].data, false);
        elsif tracker[e].haveData then
          PostCompData(r, l, e, CUC, false, tracker[e].data, false);
        else
          PostCompData(r, l, e, CUC, false, memory[l], false);
        end;
        tracker[e].compSent := true;
      end;
    else
      PostResponse(Comp, r, l, e, CUC);
      tracker[e].compSent := true;
    end;

  elsif op = ReadOnce then
    if tracker[e].ownerState = CI then
      DropHolder(l, tracker[e].owner);
    end;

  elsif op = WriteBackFull | op = WriteCleanFull then
    -- the requester stays listed until its data has arrived
    tracker[e].listed := Present(l, r);
    if op = WriteBackFull then
      DropHolder(l, r);
    elsif OwnerIs(l, r) & OthersPresent(l, r, r) then
      -- only an SD owner gives up ownership, as a UC line may turn dirty silently
      undefine sf[x].owner;
    end;
    -- WriteCleanFull data is a snapshot: the requester may have written the line again since
    if tracker[e].listed & tracker[e].dirty then
      if op = WriteBackFull then
        WriteMemory(l, tracker[e].data);
      else
        memory[l] := tracker[e].data;
      end;
    end;

  elsif op = WriteUniqueFull then
    Overwrite(l, r);
    memory[l] := true;
    if SfHas(l) then
      undefine sf[x];
    end;

  elsif op = WriteUniqueFullStash then
    t := tracker[e].target;
    Overwrite(l, r);
    tracker[e].data := true;
    tracker[e].dirty := true;
    for k: Node do
      sf[x].present[k] := (k = t);
    end;
    undefine sf[x].owner;
    tracker[e].snoopWait[t] := true;
    tracker[e].stage := Stash;
    PostSnoop(SnpUniqueStash, t, e, false);

  elsif op = WriteUniquePtlStash then
    t := tracker[e].target;
    -- merge the partial write into the owner's dirty data, else into memory
    if !isundefined(tracker[e].snoopData) then
      base := tracker[e].snoopData;
    else
      base := memory[l];
    end;
    Overwrite(l, r);
    tracker[e].haveData := true;
    tracker[e].data := base;
    tracker[e].dirty := true;
    for k: Node do
      sf[x].present[k] := (k = t);
    end;
    undefine sf[x].owner;
    tracker[e].snoopWait[t] := true;
    tracker[e].stage := Stash;
    PostSnoop(SnpUniqueStash, t, e, false);

  elsif op = StashOnceUnique then
    t := tracker[e].target;
    for k: Node do
      sf[x].present[k] := (k = t);
    end;
    if !isundefined(sf[x].owner) & sf[x].owner != t then
      undefine sf[x].owner;
    end;
    tracker[e].snoopWait[t] := true;
    tracker[e].stage := Stash;
    PostSnoop(SnpStashUnique, t, e, false);

  elsif op = StashOnceShared then
    t := tracker[e].target;
    if !isundefined(tracker[e].owner) then
      o := tracker[e].owner;
      st := tracker[e].ownerState;
      if st = CSC then
        undefine sf[x].owner;
      elsif st = CI then
        DropHolder(l, o);
      end;
    end;
    tracker[e].snoopWait[t] := true;
    tracker[e].stage := Stash;
    PostSnoop(SnpStashShared, t, e, false);

  else
    error "result pass for a flow without one";
  end;
end;

-- Stash result pass

procedure StashResult(e: Entry);
var l: Line; t: Node; x: Way; d: boolean;
begin
  l := tracker[e].line;
  t := tracker[e].target;
  x := SfWay(l);
  tracker[e].stage := Finish;
  if tracker[e].pulled then
    tracker[e].ackWait := true;
    if IsStashWrite(tracker[e].op) then
      sf[x].owner := t;
      PostCompData(t, l, e, CUD, true, tracker[e].data, true);
    else
      if tracker[e].haveData then
        d := tracker[e].data;
      else
        d := memory[l];
      end;
      if tracker[e].haveData & tracker[e].dirty then
        if OthersPresent(l, t, t) then
          error "dirty data passed while other holders are listed";
        end;
        sf[x].owner := t;
        GrantUnique(l, t);
        PostCompData(t, l, e, CUD, true, d, true);
      elsif OthersPresent(l, t, t) then
        PostCompData(t, l, e, CSC, false, d, true);
      else
        sf[x].owner := t;
        GrantUnique(l, t);
        PostCompData(t, l, e, CUC, false, d, true);
      end;
    end;
  else
    -- refused: dirty data goes to memory, as to an SLC group whose policy is none
    if tracker[e].haveData & tracker[e].dirty then
      WriteMemory(l, tracker[e].data);
    end;
    -- list the target by its answer
    if tracker[e].targetState = CI then
      DropHolder(l, t);
    end;
  end;
end;

procedure Advance(e: Entry);
begin
  if tracker[e].stage = Gather & !Waiting(e) & !tracker[e].dataWait then
    ResultPass(e);
  end;
  if tracker[e].stage = Stash & !Waiting(e) then
    StashResult(e);
  end;
  if tracker[e].stage = Finish & !Waiting(e) & !tracker[e].dataWait & !tracker[e].ackWait &
     !tracker[e].receiptWait then
    Retire(e);
  end;
end;

-- Home inputs

procedure HomeRequest(n: Node; allowRetry: boolean);
var l: Line; busy: boolean;
begin
  l := requester[n].line;
  if allowRetry & FreeEntries() = 0 then
    PostRetry(n, l);
    creditQueue[creditCount] := n;
    creditCount := creditCount + 1;
    return;
  end;
  if !allowRetry then
    if reserved = 0 then
      error "request without a credit";
    end;
    reserved := reserved - 1;
  end;
  busy := LineBusy(l);
  for e: Entry do
    if tracker[e].phase = TFree then
      undefine tracker[e];
      tracker[e].op := requester[n].op;
      tracker[e].requester := n;
      tracker[e].line := l;
      if IsStash(requester[n].op) then
        tracker[e].target := requester[n].target;
      end;
      tracker[e].stage := Gather;
      for k: Node do
        tracker[e].snoopWait[k] := false;
      end;
      tracker[e].haveData := false;
      tracker[e].dirty := false;
      tracker[e].compSent := false;
      tracker[e].ackWait := false;
      tracker[e].dataWait := false;
      tracker[e].listed := false;
      tracker[e].pulled := false;
      tracker[e].receiptWait := false;
      tracker[e].excl := requester[n].excl;
      if busy then
        tracker[e].phase := TSleep;
      else
        tracker[e].phase := TReady;
      end;
      return;
    end;
  end;
  error "no tracker entry for an accepted request";
end;

procedure TrackerResponse(e: Entry; n: Node; l: Line; a: AnswerMessage);
var r: Node; op: Opcode; d: boolean;
begin
  if tracker[e].phase != TActive then
    error "snoop response for an idle tracker entry";
  end;
  if !tracker[e].snoopWait[n] | tracker[e].line != l then
    error "unexpected snoop response at the tracker";
  end;
  tracker[e].snoopWait[n] := false;
  r := tracker[e].requester;
  op := tracker[e].op;

  if tracker[e].stage = Stash then
    if a.kind != SnpResp then
      error "stash target answered with data";
    end;
    if a.pull & a.state != CI then
      error "data pull from a target that holds the line";
    end;
    tracker[e].pulled := a.pull;
    tracker[e].targetState := a.state;

  elsif !isundefined(tracker[e].owner) & tracker[e].owner = n then
    if a.kind = SnpRespFwded then
      if op = StashOnceShared then
        error "forwarded answer to a gather snoop";
      end;
      tracker[e].ownerState := a.state;
      tracker[e].fwd := a.fwd;
      tracker[e].compSent := true;
    elsif a.kind = SnpRespData & op = WriteUniquePtlStash then
      -- the write data also arrives into the entry, so the snoop data is kept apart
      tracker[e].ownerState := a.state;
      if a.pd then
        tracker[e].snoopData := a.data;
      end;
    elsif a.kind = SnpRespData then
      tracker[e].ownerState := a.state;
      tracker[e].haveData := true;
      tracker[e].data := a.data;
      tracker[e].dirty := a.pd;
      -- StashOnceShared keeps passed dirty data for the target, as ReadShared does
      if op = StashOnceUnique & a.pd then
        WriteMemory(l, a.data);
        tracker[e].dirty := false;
      end;
    else
      tracker[e].ownerState := a.state;
    end;

    -- the owner's answer completes a ReadOnce
    if op = ReadOnce & !tracker[e].compSent then
      if tracker[e].haveData then
        d := tracker[e].data;
      else
        d := memory[l];
      end;
      -- a snoop answer is a snapshot ordered at the owner, which may write again meanwhile
      PostCompData(r, l, e, CI, false, d | tracker[e].haveData, false);
      tracker[e].compSent := true;
    end;

  else
    if a.kind = SnpRespFwded then
      error "forwarded answer from a holder that was not asked";
    elsif a.kind = SnpRespData then
      if op = MakeUnique | op = WriteUniqueFull | op = WriteUniqueFullStash then
        error "data returned for a make-invalid snoop";
      end;
      if a.pd then
        WriteMemory(l, a.data);
      end;
    end;
  end;
  Advance(e);
end;

procedure VictimResponse(v: Victim; n: Node; l: Line; a: AnswerMessage);
begin
  if isundefined(victim[v].line) then
    error "snoop response for an idle victim entry";
  end;
  if victim[v].line != l | !victim[v].wait[n] then
    error "unexpected snoop response at the victim buffer";
  end;
  if a.kind = SnpRespFwded then
    error "forwarded answer to a back-invalidation";
  end;
  victim[v].wait[n] := false;
  if a.kind = SnpRespData & a.pd then
    WriteMemory(l, a.data);
  end;
  if forall k: Node do !victim[v].wait[k] end then
    undefine victim[v];
  end;
end;

procedure CompAckArrives(n: Node; l: Line; e: Entry);
begin
  if tracker[e].phase != TActive | !tracker[e].ackWait | tracker[e].line != l then
    error "unexpected CompAck";
  end;
  if IsStash(tracker[e].op) then
    if n != tracker[e].target then
      error "CompAck from a node other than the stash target";
    end;
  elsif n != tracker[e].requester then
    error "CompAck from a node other than the requester";
  end;
  tracker[e].ackWait := false;
  Advance(e);
end;

procedure WriteDataArrives(n: Node; w: WriteMessage);
var e: Entry;
begin
  e := w.entry;
  if tracker[e].phase != TActive | !tracker[e].dataWait | n != tracker[e].requester |
     tracker[e].line != w.line then
    error "unexpected write data";
  end;
  if (w.kind = CopyBackWrData) !=
     (tracker[e].op = WriteBackFull | tracker[e].op = WriteCleanFull) then
    error "write data of the wrong kind";
  end;
  tracker[e].dataWait := false;
  tracker[e].dirty := w.pd;
  if !isundefined(w.data) then
    tracker[e].haveData := true;
    tracker[e].data := w.data;
  end;
  Advance(e);
end;

-- Caches

function Legal(op: Opcode; st: CacheState): boolean;
begin
  if op = ReadShared | op = ReadOnce | op = WriteUniqueFull | IsStash(op) then
    return st = CI;
  elsif op = ReadUnique | op = MakeUnique then
    return st = CI;
  elsif op = CleanUnique then
    return st = CSC | st = CSD;
  elsif op = Evict then
    return st = CSC | st = CUC;
  else
    return st = CUD | st = CSD;
  end;
end;

procedure PostRequest(n: Node; allowRetry: boolean);
begin
  if !isundefined(request[n].allowRetry) then
    error "request place busy";
  end;
  request[n].allowRetry := allowRetry;
end;

-- Answer a snoop; the data is read before the state changes.
procedure Answer(n: Node; l: Line; s: SnoopMessage; kind: AnswerType; st: CacheState; pd: boolean; withData: boolean; pull: boolean);
begin
  if !isundefined(answer[n][l].kind) then
    error "snoop answer place busy";
  end;
  answer[n][l].kind := kind;
  if !isundefined(s.entry) then
    answer[n][l].entry := s.entry;
  end;
  if !isundefined(s.victim) then
    answer[n][l].victim := s.victim;
  end;
  answer[n][l].state := st;
  answer[n][l].pd := pd;
  answer[n][l].pull := pull;
  if withData then
    answer[n][l].data := cache[n][l].data;
  end;
end;

procedure Forward(n: Node; l: Line; s: SnoopMessage; st: CacheState; fwd: CacheState; pd: boolean);
begin
  PostCompData(s.target, l, s.entry, fwd, pd, cache[n][l].data, false);
  if !isundefined(answer[n][l].kind) then
    error "snoop answer place busy";
  end;
  answer[n][l].kind := SnpRespFwded;
  answer[n][l].entry := s.entry;
  answer[n][l].state := st;
  answer[n][l].fwd := fwd;
  answer[n][l].pd := false;
  answer[n][l].pull := false;
end;

procedure SetState(n: Node; l: Line; st: CacheState);
begin
  cache[n][l].state := st;
  if st = CI then
    undefine cache[n][l].data;
  end;
end;

procedure Complete(n: Node);
begin
  if requester[n].credit then
    error "P-credit left unused";
  end;
  undefine requester[n];
  requester[n].phase := RIdle;
  requester[n].credit := false;
end;

procedure CacheSnoop(n: Node; l: Line; s: SnoopMessage; c: Choice);
var st: CacheState; dirty: boolean; pull: boolean;
begin
  st := cache[n][l].state;
  dirty := st = CUD | st = CSD;
  -- a target with its own request to the line outstanding declines the data
  pull := c = 1 & !(requester[n].phase != RIdle & requester[n].line = l);

  if s.op = SnpOnce then
    if st = CI then
      Answer(n, l, s, SnpResp, CI, false, false, false);
    else
      Answer(n, l, s, SnpRespData, st, false, true, false);
    end;

  elsif s.op = SnpClean | s.op = SnpShared then
    -- a dirty owner may pass its data only on SnpShared, and a UC owner keeps SC
    if st = CI then
      Answer(n, l, s, SnpResp, CI, false, false, false);
    elsif c = 0 | !dirty | s.op = SnpClean then
      if dirty then
        Answer(n, l, s, SnpRespData, CSD, false, true, false);
        SetState(n, l, CSD);
      else
        Answer(n, l, s, SnpRespData, CSC, false, true, false);
        SetState(n, l, CSC);
      end;
    else
      Answer(n, l, s, SnpRespData, CI, true, true, false);
      SetState(n, l, CI);
    end;

  elsif s.op = SnpUnique then
    if st = CI then
      Answer(n, l, s, SnpResp, CI, false, false, false);
    elsif dirty | s.retToSrc then
      Answer(n, l, s, SnpRespData, CI, dirty, true, false);
    else
      Answer(n, l, s, SnpResp, CI, false, false, false);
    end;
    SetState(n, l, CI);

  elsif s.op = SnpCleanInvalid then
    if dirty then
      Answer(n, l, s, SnpRespData, CI, true, true, false);
    else
      Answer(n, l, s, SnpResp, CI, false, false, false);
    end;
    SetState(n, l, CI);

  elsif s.op = SnpMakeInvalid then
    Answer(n, l, s, SnpResp, CI, false, false, false);
    SetState(n, l, CI);

  elsif s.op = SnpOnceFwd then
    if st = CI then
      Answer(n, l, s, SnpResp, CI, false, false, false);
    else
      Forward(n, l, s, st, CI, false);
    end;

  elsif s.op = SnpSharedFwd then
    if st = CI then
      Answer(n, l, s, SnpResp, CI, false, false, false);
    elsif c = 0 | st != CUD then
      if dirty then
        Forward(n, l, s, CSD, CSC, false);
        cache[n][l].state := CSD;
      else
        Forward(n, l, s, CSC, CSC, false);
        cache[n][l].state := CSC;
      end;
    else
      Forward(n, l, s, CI, CUD, true);
      SetState(n, l, CI);
    end;

  elsif s.op = SnpUniqueFwd then
    if st = CI then
      Answer(n, l, s, SnpResp, CI, false, false, false);
    elsif dirty then
      Forward(n, l, s, CI, CUD, true);
      SetState(n, l, CI);
    else
      Forward(n, l, s, CI, CUC, false);
      SetState(n, l, CI);
    end;

  elsif s.op = SnpUniqueStash then
    if st != CI then
      error "stash target still holds the line";
    end;
    Answer(n, l, s, SnpResp, CI, false, false, pull);
    cache[n][l].pulled := pull;

  elsif s.op = SnpStashShared | s.op = SnpStashUnique then
    if st != CI then
      Answer(n, l, s, SnpResp, st, false, false, false);
    else
      Answer(n, l, s, SnpResp, CI, false, false, pull);
      cache[n][l].pulled := pull;
    end;

  else
    error "unknown snoop";
  end;
end;

procedure CacheResponse(n: Node; m: ResponseMessage);
var l: Line; op: Opcode; st: CacheState; pending: boolean;
begin
  l := m.line;
  pending := requester[n].phase = RPending & requester[n].line = l;
  if pending then
    op := requester[n].op;
  end;
  st := cache[n][l].state;

  if m.kind = RetryAck then
    if !pending then
      error "unexpected RetryAck";
    end;
    requester[n].phase := RRetried;

  elsif m.kind = Comp then
    if !pending | !(op = CleanUnique | op = MakeUnique | op = Evict | op = StashOnceShared |
                    op = StashOnceUnique) then
      error "unexpected Comp";
    end;
    if op = CleanUnique & m.state = CSC then
      -- failed exclusive store: the requester keeps its state
      if !requester[n].excl then
        error "CleanUnique failed without Excl";
      end;
      PostAck(n, l, m.entry);
    elsif op = CleanUnique then
      -- a copy lost meanwhile comes back as UCE, which is written whole
      if st = CSC then
        cache[n][l].state := CUC;
      elsif st = CSD then
        cache[n][l].state := CUD;
      else
        Overwrite(l, n);
        cache[n][l].state := CUD;
        cache[n][l].data := true;
      end;
      PostAck(n, l, m.entry);
    elsif op = MakeUnique then
      Overwrite(l, n);
      cache[n][l].state := CUD;
      cache[n][l].data := true;
      PostAck(n, l, m.entry);
    end;
    Complete(n);

  elsif m.kind = CompDBIDResp then
    if !pending | !(op = WriteBackFull | op = WriteCleanFull | op = WriteUniqueFull |
                    IsStashWrite(op)) then
      error "unexpected CompDBIDResp";
    end;
    if !isundefined(writeData[n][l].kind) then
      error "write data place busy";
    end;
    writeData[n][l].line := l;
    writeData[n][l].entry := m.entry;
    if op = WriteBackFull | op = WriteCleanFull then
      writeData[n][l].kind := CopyBackWrData;
      writeData[n][l].state := st;
      writeData[n][l].pd := st = CUD | st = CSD;
      if st != CI then
        writeData[n][l].data := cache[n][l].data;
      end;
      if op = WriteBackFull then
        SetState(n, l, CI);
      elsif st = CUD then
        cache[n][l].state := CUC;
      elsif st = CSD then
        cache[n][l].state := CSC;
      end;
    else
      writeData[n][l].kind := NonCopyBackWrData;
      writeData[n][l].state := CI;
      writeData[n][l].pd := false;
      writeData[n][l].data := true;
    end;
    Complete(n);

  elsif m.kind = CompData then
    if !pending | !(op = ReadShared | op = ReadUnique | op = ReadOnce) then
      error "unexpected CompData";
    end;
    if op != ReadOnce then
      cache[n][l].state := m.state;
      cache[n][l].data := m.data;
      PostAck(n, l, m.entry);
    end;
    if requester[n].excl & !isundefined(monitor[n]) & monitor[n] = l then
      exclFresh[n] := m.data;
    end;
    Complete(n);

  else
    error "unexpected response at a requester";
  end;
end;

function DirtyAnywhere(l: Line): boolean;
begin
  return (exists n: Node do
            cache[n][l].state = CUD | cache[n][l].state = CSD |
            (!isundefined(response[n].kind) & response[n].line = l & response[n].pd) |
            (!isundefined(stashData[n][l].entry) & stashData[n][l].pd) |
            (!isundefined(answer[n][l].kind) & answer[n][l].pd) |
            (!isundefined(writeData[n][l].kind) & writeData[n][l].line = l & writeData[n][l].pd)
          end) |
         (exists e: Entry do
            tracker[e].phase = TActive & tracker[e].line = l &
            ((tracker[e].haveData & tracker[e].dirty) | !isundefined(tracker[e].snoopData))
          end);
end;

function FullWritePending(l: Line): boolean;
begin
  return exists e: Entry do
    tracker[e].phase = TActive & tracker[e].line = l &
    (tracker[e].op = MakeUnique | tracker[e].op = WriteUniqueFull | tracker[e].op = WriteUniqueFullStash)
  end;
end;

-- Start

startstate "reset"
begin
    undefine cache;
    undefine requester;
    undefine request;
    undefine response;
    undefine snoop;
    undefine stashData;
    undefine answer;
    undefine compAck;
    undefine writeData;
    undefine tracker;
    undefine sf;
    undefine victim;
    undefine creditQueue;
    undefine memRead;
    undefine monitor;
    undefine exclFresh;
    for e: Entry do
      receipt[e] := false;
    end;
    for n: Node do
      for l: Line do
        cache[n][l].state := CI;
        cache[n][l].pulled := false;
      end;
      requester[n].phase := RIdle;
      requester[n].credit := false;
      grant[n] := false;
    end;
    for e: Entry do
      tracker[e].phase := TFree;
    end;
    for l: Line do
      memory[l] := true;
    end;
    creditCount := 0;
    reserved := 0;
end;

-- Requesters

function MayIssue(): boolean;
var active: 0..NODE_COUNT;
begin
  active := 0;
  for n: Node do
    if requester[n].phase != RIdle then
      active := active + 1;
    end;
  end;
  return active < ACTIVE_LIMIT;
end;

procedure Issue(n: Node; l: Line; op: Opcode; t: Node; x: boolean);
begin
  requester[n].phase := RPending;
  requester[n].op := op;
  requester[n].excl := x;
  requester[n].line := l;
  if IsStash(op) then
    requester[n].target := t;
  end;
  if op = Evict then
    SetState(n, l, CI);
  end;
  PostRequest(n, true);
end;

-- Line 1 only takes ReadShared, to force snoop filter victims. Stash requests go to line 0.
function LineTakes(l: Line; op: Opcode): boolean;
begin
  return l = 0 | op = ReadShared;
end;

-- Exclusive loads are ReadShared and exclusive stores CleanUnique, both to line 0.
ruleset n: Node; l: Line; op: Opcode; x: boolean do
  rule "issue request"
    !IsStash(op) & LineTakes(l, op) & requester[n].phase = RIdle & !cache[n][l].pulled &
    Legal(op, cache[n][l].state) & MayIssue() &
    (ONCE_CLEAN_ON | !(op = ReadOnce | op = WriteCleanFull)) &
    (MAKE_UNIQUE_ON | op != MakeUnique) & (WRITE_UNIQUE_ON | op != WriteUniqueFull) &
    (SHARED_VICTIM_ON | l = 0 | forall k: Node do cache[k][l].state = CI end) &
    (x -> (EXCL_ON & l = 0 & (op = ReadShared | op = CleanUnique)))
  ==>
  begin
    Issue(n, l, op, n, x);
  end;
end;

ruleset n: Node; l: Line; op: Opcode; t: Node do
  rule "issue stash request"
    IsStash(op) & (IsStashWrite(op) -> STASH_WRITE_ON) & (!IsStashWrite(op) -> STASH_ONCE_ON) & l = 0 & t != n & requester[n].phase = RIdle & !cache[n][l].pulled &
    cache[n][l].state = CI & MayIssue()
  ==>
  begin
    Issue(n, l, op, t, false);
  end;
end;

ruleset n: Node do
  rule "resend with credit"
    requester[n].phase = RRetried & requester[n].credit
  ==>
  begin
    requester[n].phase := RPending;
    requester[n].credit := false;
    PostRequest(n, false);
  end;

  rule "requester takes response"
    !isundefined(response[n].kind)
  ==>
  var m: ResponseMessage;
  begin
    m := response[n];
    undefine response[n];
    CacheResponse(n, m);
  end;

  rule "requester takes credit"
    grant[n]
  ==>
  begin
    grant[n] := false;
    -- a grant may overtake its RetryAck, so it is kept as a credit
    if requester[n].phase = RIdle | requester[n].credit then
      error "unexpected PCrdGrant";
    end;
    requester[n].credit := true;
  end;
end;

ruleset n: Node; l: Line do
  rule "store"
    (cache[n][l].state = CUC | cache[n][l].state = CUD) &
    !(requester[n].phase != RIdle & requester[n].line = l)
  ==>
  begin
    Overwrite(l, n);
    cache[n][l].state := CUD;
    cache[n][l].data := true;
  end;

  rule "silent drop"
    cache[n][l].state = CUC
  ==>
  begin
    SetState(n, l, CI);
  end;

  rule "target takes stash data"
    !isundefined(stashData[n][l].entry)
  ==>
  begin
    if !cache[n][l].pulled then
      error "stash data that was not pulled";
    end;
    cache[n][l].pulled := false;
    cache[n][l].state := stashData[n][l].state;
    cache[n][l].data := stashData[n][l].data;
    PostAck(n, l, stashData[n][l].entry);
    undefine stashData[n][l];
  end;
end;

ruleset n: Node; l: Line; c: Choice do
  rule "cache takes snoop"
    !isundefined(snoop[n][l].op) &
    (c = 0 | snoop[n][l].op = SnpShared | snoop[n][l].op = SnpSharedFwd |
     snoop[n][l].op = SnpUniqueStash | snoop[n][l].op = SnpStashShared | snoop[n][l].op = SnpStashUnique)
  ==>
  var s: SnoopMessage;
  begin
    s := snoop[n][l];
    undefine snoop[n][l];
    CacheSnoop(n, l, s, c);
  end;
end;

-- Home

ruleset n: Node do
  rule "home takes request"
    !isundefined(request[n].allowRetry)
  ==>
  var allowRetry: boolean;
  begin
    allowRetry := request[n].allowRetry;
    undefine request[n];
    HomeRequest(n, allowRetry);
  end;

end;

ruleset n: Node; l: Line do
  rule "home takes write data"
    !isundefined(writeData[n][l].kind)
  ==>
  var w: WriteMessage;
  begin
    w := writeData[n][l];
    undefine writeData[n][l];
    WriteDataArrives(n, w);
  end;

  rule "home takes snoop answer"
    !isundefined(answer[n][l].kind)
  ==>
  var a: AnswerMessage;
  begin
    a := answer[n][l];
    undefine answer[n][l];
    if !isundefined(a.victim) then
      VictimResponse(a.victim, n, l, a);
    else
      TrackerResponse(a.entry, n, l, a);
    end;
  end;

  rule "home takes CompAck"
    !isundefined(compAck[n][l].entry)
  ==>
  var e: Entry;
  begin
    e := compAck[n][l].entry;
    undefine compAck[n][l];
    CompAckArrives(n, l, e);
  end;
end;

ruleset e: Entry do
  rule "memory serves a direct read"
    !isundefined(memRead[e].line)
  ==>
  var m: MemReadMessage;
  begin
    m := memRead[e];
    undefine memRead[e];
    PostCompData(m.target, m.line, e, m.state, false, memory[m.line], false);
    if receipt[e] then
      error "ReadReceipt place busy";
    end;
    receipt[e] := true;
  end;

  rule "home takes ReadReceipt"
    receipt[e]
  ==>
  begin
    receipt[e] := false;
    if tracker[e].phase != TActive | !tracker[e].receiptWait then
      error "unexpected ReadReceipt";
    end;
    tracker[e].receiptWait := false;
    Advance(e);
  end;
end;

rule "grant credit"
  creditCount > 0 & FreeEntries() > 0
==>
var n: Node;
begin
  n := creditQueue[0];
  if grant[n] then
    error "credit grant place busy";
  end;
  grant[n] := true;
  reserved := reserved + 1;
  for i: QueueIndex do
    if i < creditCount - 1 then
      creditQueue[i] := creditQueue[i + 1];
    end;
  end;
  creditCount := creditCount - 1;
  undefine creditQueue[creditCount];
end;

ruleset e: Entry do
  rule "chain wakes"
    tracker[e].phase = TSleep & !VictimLive(tracker[e].line) &
    !(exists f: Entry do
        f != e & (tracker[f].phase = TReady | tracker[f].phase = TActive) &
        tracker[f].line = tracker[e].line
      end)
  ==>
  begin
    tracker[e].phase := TReady;
  end;
end;

-- The DCT enable is a choice at each pass, which covers both register settings.
function DctPossible(e: Entry): boolean;
var l: Line; r: Node; o: Node; op: Opcode;
begin
  l := tracker[e].line;
  r := tracker[e].requester;
  op := tracker[e].op;
  if !DCT_ON | tracker[e].excl | !(op = ReadShared | op = ReadUnique | op = ReadOnce) | !SfHas(l) then
    return false;
  end;
  if isundefined(sf[SfWay(l)].owner) then
    return false;
  end;
  o := sf[SfWay(l)].owner;
  return o != r & (op != ReadUnique | !OthersPresent(l, r, o));
end;

-- DMT is a choice at each pass that reads memory with no snoop, like DCT.
function DmtPossible(e: Entry): boolean;
var l: Line; r: Node; op: Opcode; owned: boolean;
begin
  l := tracker[e].line;
  r := tracker[e].requester;
  op := tracker[e].op;
  if !DMT_ON | tracker[e].excl | !(op = ReadShared | op = ReadUnique | op = ReadOnce) then
    return false;
  end;
  owned := SfHas(l) & !isundefined(sf[SfWay(l)].owner) & sf[SfWay(l)].owner != r;
  if op = ReadOnce then
    return !owned;
  end;
  return !owned & !OthersPresent(l, r, r);
end;

ruleset e: Entry; w: Way; dct: boolean; dmt: boolean do
  rule "request pass"
    tracker[e].phase = TReady & !VictimLive(tracker[e].line) &
    (!NeedsVictim(e) | CanVictimize(w)) & (dct -> DctPossible(e)) & (dmt -> DmtPossible(e))
  ==>
  begin
    RequestPass(e, w, dct, dmt);
    Advance(e);
  end;
end;

-- Invariants

function Coherent(l: Line): boolean;
var writers: 0..NODE_COUNT; holders: 0..NODE_COUNT; dirtySharers: 0..NODE_COUNT; st: CacheState;
begin
  writers := 0;
  holders := 0;
  dirtySharers := 0;
  for n: Node do
    st := cache[n][l].state;
    if st != CI then
      holders := holders + 1;
      if st = CUC | st = CUD then
        writers := writers + 1;
      elsif st = CSD then
        dirtySharers := dirtySharers + 1;
      end;
    end;
  end;
  return (writers = 0 | holders = 1) & dirtySharers <= 1;
end;

invariant "single writer or multiple readers"
  forall l: Line do Coherent(l) end;

invariant "caches hold the latest data"
  forall n: Node do forall l: Line do
    cache[n][l].state = CI | cache[n][l].data
  end end;

invariant "memory is current without a dirty copy"
  forall l: Line do
    memory[l] | DirtyAnywhere(l) | FullWritePending(l)
  end;

invariant "snoop filter is exact"
  forall n: Node do forall l: Line do
    cache[n][l].state = CI | Present(l, n) | VictimWaits(l, n)
  end end;

invariant "owner is tracked"
  forall n: Node do forall l: Line do
    cache[n][l].state = CI | cache[n][l].state = CSC | LineLocked(l) |
    OwnerIs(l, n) | VictimWaits(l, n)
  end end;

-- Cases that must be reached

cover "request retried"
  exists n: Node do requester[n].phase = RRetried end;

cover "credit granted before its RetryAck arrived"
  exists n: Node do requester[n].phase = RPending & requester[n].credit end;

cover "back-invalidation of a dirty holder"
  exists v: Victim do exists n: Node do
    !isundefined(victim[v].line) & victim[v].wait[n] &
    (cache[n][victim[v].line].state = CUD | cache[n][victim[v].line].state = CSD)
  end end;

cover "copy-back crossed by a snoop that took the line"
  exists n: Node do exists l: Line do
    !isundefined(writeData[n][l].kind) & writeData[n][l].kind = CopyBackWrData &
    writeData[n][l].state = CI
  end end;

cover "snoop crossing the holder's CleanUnique"
  exists n: Node do
    requester[n].phase = RPending & requester[n].op = CleanUnique &
    !isundefined(snoop[n][requester[n].line].op)
  end;

cover "owner forwards data to the requester"
  !DCT_ON | exists n: Node do exists l: Line do
    !isundefined(answer[n][l].kind) & answer[n][l].kind = SnpRespFwded
  end end;

cover "stash target pulls the data"
  !(STASH_WRITE_ON | STASH_ONCE_ON) | exists n: Node do exists l: Line do !isundefined(stashData[n][l].entry) end end;

cover "refused stash while a third cache holds the line dirty"
  !STASH_ONCE_ON | exists e: Entry do
    tracker[e].phase = TActive & tracker[e].op = StashOnceShared & tracker[e].stage = Stash &
    exists n: Node do
      n != tracker[e].target & (cache[n][tracker[e].line].state = CUD | cache[n][tracker[e].line].state = CSD)
    end
  end;

cover "StashOnceShared target pulls the owner's dirty data"
  !STASH_ONCE_ON | exists n: Node do exists l: Line do
    !isundefined(stashData[n][l].entry) & stashData[n][l].pd
  end end;

cover "StashOnceUnique data pull"
  !STASH_ONCE_ON | exists e: Entry do tracker[e].phase = TActive & tracker[e].op = StashOnceUnique & tracker[e].pulled end;

cover "WriteUniquePtlStash merged into dirty snoop data"
  !STASH_WRITE_ON | exists e: Entry do
    tracker[e].phase = TActive & tracker[e].op = WriteUniquePtlStash & !isundefined(tracker[e].snoopData)
  end;

cover "CompAck of a direct read before its ReadReceipt"
  !DMT_ON | exists e: Entry do
    tracker[e].phase = TActive & tracker[e].receiptWait & !tracker[e].ackWait &
    (tracker[e].op = ReadShared | tracker[e].op = ReadUnique)
  end;

cover "exclusive store passes"
  !EXCL_ON | exists e: Entry do
    tracker[e].phase = TActive & tracker[e].excl & tracker[e].op = CleanUnique & tracker[e].stage = Gather
  end;

cover "exclusive store fails"
  !EXCL_ON | exists n: Node do !isundefined(response[n].kind) & response[n].kind = Comp & response[n].state = CSC end;
