-- Slice DVM broadcast

const
  RNF_COUNT: 2;
  NODE_COUNT: 3;
  RND_NODE: 2;
  TXN_COUNT: 2;
  SLOT_COUNT: 2;
  OP_LIMIT: 3;
  TRACKER_COUNT: 1;
  FLIT_LIMIT: 2 * OP_LIMIT;

  -- Coherent writers. The RN-D holds its Sync answer while its own write is outstanding, and with
  -- RNF_WRITE_ON caching requester 0 also writes, so that the RN-D's write can be retried.
  RNF_WRITE_ON: false;

type
  Node: 0..NODE_COUNT - 1;
  Rnf: 0..RNF_COUNT - 1;
  Txn: 0..TXN_COUNT - 1;
  Slot: 0..SLOT_COUNT - 1;
  SlotCount: 0..SLOT_COUNT;
  Gen: 0..1;
  OpId: 0..OP_LIMIT - 1;
  OpCount: 0..OP_LIMIT;
  Part: 1..2;
  FlitIndex: 0..FLIT_LIMIT - 1;
  FlitCount: 0..FLIT_LIMIT;
  Entry: 0..TRACKER_COUNT - 1;
  EntryCount: 0..TRACKER_COUNT;
  Owed: 0..TXN_COUNT;
  QueueIndex: 0..NODE_COUNT - 1;
  QueueCount: 0..NODE_COUNT;

  Kind: enum {Tlbi, Sync};

  -- Each message has one place per sender and transaction (or per target and operation), delivered
  -- in any order, so the REQ, RSP and DAT channels are unordered. Posting into a busy place is an
  -- error. The SNP channel from the slice to one target keeps its order.
  DvmRequest: record
    kind: Kind;
    allowRetry: boolean;
  end;

  -- op is a ghost in every message: the operation's index in the order of acceptance
  SlotId: record
    slot: Slot;
    gen: Gen;
    op: OpId;
  end;

  CompMessage: record
    err: boolean;
    op: OpId;
  end;

  Flit: record
    slot: Slot;
    gen: Gen;
    part: Part;
    op: OpId;
  end;

  -- Requester side of one DVMOp. after and before are ghosts of the Sync rule: a Sync sent while
  -- another DVMOp of its requester was outstanding must be ordered after it.
  OpPhase: enum {OIdle, OSent, ORetried, OAccepted};
  RequesterOp: record
    phase: OpPhase;
    kind: Kind;
    dbid: boolean;
    comp: boolean;
    holdBeat: boolean;
    beatSlot: SlotId;
    id: OpId;
    after: boolean;
    before: OpId;
  end;

  SlotPhase: enum {SFree, SBeat, SReady, SGather, SDone};
  SlotEntry: record
    phase: SlotPhase;
    gen: Gen;
    requester: Rnf;
    txn: Txn;
    kind: Kind;
    op: OpId;
    pending: array [Node] of boolean;
    mayExpire: boolean;
  end;

  -- Per target and operation: flits received, answered
  TargetOp: enum {TNone, TPart1, TReceived, TAnswered};

  WritePhase: enum {WIdle, WSent, WRetried, WAccepted};
  WriteRequest: record
    allowRetry: boolean;
  end;

  TrackerEntry: record
    busy: boolean;
    owner: Node;
  end;

  -- Ghost record of an accepted operation
  OpRecord: record
    requester: Rnf;
    kind: Kind;
    slot: Slot;
    gen: Gen;
    broadcast: boolean;
    expired: boolean;
  end;

var
  -- caching requesters
  rnf: array [Rnf] of array [Txn] of RequesterOp;
  dvmCredits: array [Rnf] of Owed;

  -- messages
  dvmRequest: array [Rnf] of array [Txn] of DvmRequest;
  dvmRetry: array [Rnf] of array [Txn] of boolean;
  dvmGrant: array [Rnf] of Owed;
  dbidResp: array [Rnf] of array [Txn] of SlotId;
  comp: array [Rnf] of array [Txn] of CompMessage;
  beat: array [OpId] of SlotId;
  snpQueue: array [Node] of array [FlitIndex] of Flit;
  snpCount: array [Node] of FlitCount;
  snpResp: array [Node] of array [OpId] of SlotId;

  -- slots, ring and DVM credits
  slot: array [Slot] of SlotEntry;
  oldest: Slot;
  live: SlotCount;
  reserved: SlotCount;
  owed: array [Rnf] of Owed;
  dvmQueue: array [QueueIndex] of Rnf;
  dvmQueued: QueueCount;

  -- targets
  target: array [Node] of array [OpId] of TargetOp;
  late: array [Node] of array [OpId] of boolean;

  -- coherent writes and the tracker
  write: array [Node] of WritePhase;
  writeCredit: array [Node] of boolean;
  writeRequest: array [Node] of WriteRequest;
  writeRetry: array [Node] of boolean;
  writeGrant: array [Node] of boolean;
  writeResp: array [Node] of Entry;
  writeData: array [Node] of Entry;
  writesDone: array [Node] of boolean;
  tracker: array [Entry] of TrackerEntry;
  trackerReserved: EntryCount;
  writeQueue: array [QueueIndex] of Node;
  writeQueued: QueueCount;

  -- ghosts of the round
  issued: OpCount;
  accepted: OpCount;
  ops: array [OpId] of OpRecord;

-- Helpers

function IsWriter(n: Node): boolean;
begin
  return n = RND_NODE | (RNF_WRITE_ON & n = 0);
end;

function Other(t: Txn): Txn;
begin
  return TXN_COUNT - 1 - t;
end;

function Age(s: Slot): SlotCount;
begin
  return (s + SLOT_COUNT - oldest) % SLOT_COUNT;
end;

function IsLive(s: Slot): boolean;
begin
  return Age(s) < live;
end;

function FreeSlots(): SlotCount;
begin
  return SLOT_COUNT - live;
end;

function FreeEntries(): EntryCount;
var count: EntryCount;
begin
  count := 0;
  for e: Entry do
    if !tracker[e].busy then
      count := count + 1;
    end;
  end;
  return count;
end;

function DvmQueueHas(n: Rnf): boolean;
begin
  return exists i: QueueIndex do i < dvmQueued & dvmQueue[i] = n end;
end;

function WriteQueueHas(n: Node): boolean;
begin
  return exists i: QueueIndex do i < writeQueued & writeQueue[i] = n end;
end;

function IsTarget(n: Node; op: OpId): boolean;
begin
  return n >= RNF_COUNT | n != ops[op].requester;
end;

-- An operation has finished at every target once each target has answered it
function DoneEverywhere(op: OpId): boolean;
begin
  return ops[op].expired | forall n: Node do !IsTarget(n, op) | target[n][op] = TAnswered end;
end;

function Waiting(n: Rnf): Owed;
var count: Owed;
begin
  count := 0;
  for t: Txn do
    if rnf[n][t].phase = OSent | rnf[n][t].phase = ORetried then
      count := count + 1;
    end;
  end;
  return count;
end;

-- A message of an earlier use of slot s and generation g is still to reach the slice
function Stale(s: Slot; g: Gen): boolean;
begin
  return exists j: OpId do
    j < accepted & ops[j].slot = s & ops[j].gen = g &
    (!isundefined(beat[j].slot) |
     (exists n: Rnf do exists t: Txn do
        rnf[n][t].phase = OAccepted & rnf[n][t].holdBeat & rnf[n][t].id = j
      end end) |
     (ops[j].broadcast & exists n: Node do
        IsTarget(n, j) & (target[n][j] != TAnswered | !isundefined(snpResp[n][j].slot))
      end))
  end;
end;

-- Requester messages

procedure PostDvmRequest(n: Rnf; t: Txn; allowRetry: boolean);
begin
  if !isundefined(dvmRequest[n][t].kind) then
    error "DVMOp place busy";
  end;
  dvmRequest[n][t].kind := rnf[n][t].kind;
  dvmRequest[n][t].allowRetry := allowRetry;
end;

procedure PostBeat(id: SlotId);
begin
  if !isundefined(beat[id.op].slot) then
    error "data beat place busy";
  end;
  beat[id.op] := id;
end;

procedure CloseOp(n: Rnf; t: Txn);
begin
  if rnf[n][t].dbid & rnf[n][t].comp & !rnf[n][t].holdBeat then
    undefine rnf[n][t];
    rnf[n][t].phase := OIdle;
  end;
end;

-- Slice messages

procedure PostComp(s: Slot; err: boolean);
var n: Rnf; t: Txn;
begin
  n := slot[s].requester;
  t := slot[s].txn;
  if !isundefined(comp[n][t].err) then
    error "Comp place busy";
  end;
  comp[n][t].err := err;
  comp[n][t].op := slot[s].op;
end;

procedure PostFlit(n: Node; s: Slot; part: Part);
begin
  if snpCount[n] = FLIT_LIMIT then
    error "SNP queue full";
  end;
  snpQueue[n][snpCount[n]].slot := s;
  snpQueue[n][snpCount[n]].gen := slot[s].gen;
  snpQueue[n][snpCount[n]].part := part;
  snpQueue[n][snpCount[n]].op := slot[s].op;
  snpCount[n] := snpCount[n] + 1;
end;

-- Sync completion checks
procedure CheckSync(s: Slot);
var op: OpId; n: Rnf; t: Txn;
begin
  op := slot[s].op;
  for j: OpId do
    if j < op & !DoneEverywhere(j) then
      error "Sync completed before an older operation finished at every target";
    end;
  end;
  n := slot[s].requester;
  t := slot[s].txn;
  if rnf[n][t].after then
    if isundefined(rnf[n][t].before) then
      error "Sync completed before an earlier DVMOp of its requester was accepted";
    end;
    if !DoneEverywhere(rnf[n][t].before) then
      error "Sync completed before an earlier DVMOp of its requester finished";
    end;
  end;
end;

procedure Finish(s: Slot; expired: boolean);
var g: Gen;
begin
  if slot[s].kind = Sync & !expired then
    CheckSync(s);
  end;
  if expired then
    ops[slot[s].op].expired := true;
    for k: Slot do
      if IsLive(k) & Age(k) > Age(s) then
        slot[k].mayExpire := true;
      end;
    end;
  end;
  PostComp(s, expired);
  slot[s].phase := SDone;

  -- free finished slots from the oldest on
  while live > 0 & slot[oldest].phase = SDone do
    g := slot[oldest].gen;
    undefine slot[oldest];
    slot[oldest].phase := SFree;
    slot[oldest].gen := g;
    oldest := (oldest + 1) % SLOT_COUNT;
    live := live - 1;
  end;
end;

-- Slot allocation

procedure Allocate(n: Rnf; t: Txn);
var s: Slot; op: OpId;
begin
  s := (oldest + live) % SLOT_COUNT;
  if slot[s].phase != SFree then
    error "allocation pointer on a live slot";
  end;
  op := accepted;
  accepted := accepted + 1;
  live := live + 1;
  slot[s].phase := SBeat;
  slot[s].gen := 1 - slot[s].gen;
  slot[s].requester := n;
  slot[s].txn := t;
  slot[s].kind := rnf[n][t].kind;
  slot[s].op := op;
  for k: Node do
    slot[s].pending[k] := false;
  end;
  slot[s].mayExpire := false;

  -- record the operation
  ops[op].requester := n;
  ops[op].kind := rnf[n][t].kind;
  ops[op].slot := s;
  ops[op].gen := slot[s].gen;
  ops[op].broadcast := false;
  ops[op].expired := false;
  rnf[n][t].id := op;
  if rnf[n][Other(t)].phase != OIdle & rnf[n][Other(t)].after & isundefined(rnf[n][Other(t)].before) then
    rnf[n][Other(t)].before := op;
  end;

  -- send DBIDResp
  if !isundefined(dbidResp[n][t].slot) then
    error "DBIDResp place busy";
  end;
  dbidResp[n][t].slot := s;
  dbidResp[n][t].gen := slot[s].gen;
  dbidResp[n][t].op := op;
end;

procedure DvmRequestArrives(n: Rnf; t: Txn; m: DvmRequest);
begin
  if rnf[n][t].phase != OSent | rnf[n][t].kind != m.kind then
    error "DVMOp that its requester did not send";
  end;
  if m.allowRetry then
    if FreeSlots() > reserved then
      Allocate(n, t);
    else
      if dvmRetry[n][t] then
        error "RetryAck place busy";
      end;
      dvmRetry[n][t] := true;
      owed[n] := owed[n] + 1;
      if !DvmQueueHas(n) then
        dvmQueue[dvmQueued] := n;
        dvmQueued := dvmQueued + 1;
      end;
    end;
  else
    if reserved = 0 then
      error "DVMOp without a DVM credit";
    end;
    reserved := reserved - 1;
    Allocate(n, t);
  end;
end;

-- Slot inputs

procedure BeatArrives(n: Rnf; b: SlotId);
var s: Slot;
begin
  s := b.slot;
  if IsLive(s) & slot[s].gen = b.gen & slot[s].phase = SBeat & slot[s].requester = n then
    if slot[s].op != b.op then
      error "data beat taken for another operation";
    end;
    slot[s].phase := SReady;
  end;
end;

procedure AnswerArrives(n: Node; a: SlotId);
var s: Slot;
begin
  s := a.slot;
  if IsLive(s) & slot[s].gen = a.gen & slot[s].phase = SGather & slot[s].pending[n] then
    if slot[s].op != a.op then
      error "answer counted for another operation";
    end;
    slot[s].pending[n] := false;
    if forall k: Node do !slot[s].pending[k] end then
      Finish(s, false);
    end;
  end;
end;

-- Broadcast order

function OlderBroadcast(s: Slot): boolean;
begin
  return forall k: Slot do
    !(IsLive(k) & Age(k) < Age(s)) | slot[k].phase = SGather | slot[k].phase = SDone
  end;
end;

function OlderFinished(s: Slot): boolean;
begin
  return forall k: Slot do !(IsLive(k) & Age(k) < Age(s)) | slot[k].phase = SDone end;
end;

-- Target side

function Expects(n: Node; f: Flit): boolean;
begin
  if !IsTarget(n, f.op) then
    return false;
  end;
  if f.part = 1 then
    return target[n][f.op] = TNone &
      forall j: OpId do (j <= f.op | target[n][j] = TNone) & target[n][j] != TPart1 end;
  end;
  return target[n][f.op] = TPart1;
end;

function MayAnswer(n: Node; op: OpId): boolean;
begin
  if target[n][op] != TReceived | (late[n][op] & !ops[op].expired) then
    return false;
  end;
  if ops[op].kind = Sync then
    return write[n] = WIdle & forall j: OpId do j >= op | target[n][j] != TReceived end;
  end;
  return true;
end;

-- Coherent writes

procedure WriteArrives(n: Node; allowRetry: boolean);
begin
  if write[n] != WSent then
    error "write that its requester did not send";
  end;
  if allowRetry & FreeEntries() <= trackerReserved then
    if writeRetry[n] then
      error "write RetryAck place busy";
    end;
    writeRetry[n] := true;
    writeQueue[writeQueued] := n;
    writeQueued := writeQueued + 1;
    return;
  end;
  if !allowRetry then
    if trackerReserved = 0 then
      error "write without a credit";
    end;
    trackerReserved := trackerReserved - 1;
  end;
  for e: Entry do
    if !tracker[e].busy then
      tracker[e].busy := true;
      tracker[e].owner := n;
      if !isundefined(writeResp[n]) then
        error "CompDBIDResp place busy";
      end;
      writeResp[n] := e;
      return;
    end;
  end;
  error "no tracker entry for an accepted write";
end;

-- Start

procedure ClearRound();
begin
  undefine ops;
  undefine target;
  undefine late;
  for n: Node do
    for j: OpId do
      target[n][j] := TNone;
    end;
    writesDone[n] := false;
  end;
  issued := 0;
  accepted := 0;
end;

function Quiet(): boolean;
begin
  return live = 0 & reserved = 0 & dvmQueued = 0 & trackerReserved = 0 & writeQueued = 0 &
    (forall n: Rnf do
       dvmCredits[n] = 0 & dvmGrant[n] = 0 & owed[n] = 0 &
       forall t: Txn do
         rnf[n][t].phase = OIdle & isundefined(dvmRequest[n][t].kind) & !dvmRetry[n][t] &
         isundefined(dbidResp[n][t].slot) & isundefined(comp[n][t].err)
       end
     end) &
    (forall n: Node do
       snpCount[n] = 0 & write[n] = WIdle & !writeGrant[n] & !writeRetry[n] &
       isundefined(writeRequest[n].allowRetry) & isundefined(writeResp[n]) & isundefined(writeData[n]) &
       forall j: OpId do
         isundefined(snpResp[n][j].slot) & isundefined(beat[j].slot) &
         (target[n][j] = TNone | target[n][j] = TAnswered)
       end
     end) &
    (forall e: Entry do !tracker[e].busy end);
end;

startstate "reset"
begin
  undefine rnf;
  undefine dvmRequest;
  undefine dbidResp;
  undefine comp;
  undefine beat;
  undefine snpQueue;
  undefine snpResp;
  undefine slot;
  undefine dvmQueue;
  undefine writeRequest;
  undefine writeResp;
  undefine writeData;
  undefine tracker;
  undefine writeQueue;
  for n: Rnf do
    for t: Txn do
      rnf[n][t].phase := OIdle;
      dvmRetry[n][t] := false;
    end;
    dvmCredits[n] := 0;
    dvmGrant[n] := 0;
    owed[n] := 0;
  end;
  for s: Slot do
    slot[s].phase := SFree;
    slot[s].gen := 0;
  end;
  for n: Node do
    snpCount[n] := 0;
    write[n] := WIdle;
    writeCredit[n] := false;
    writeRetry[n] := false;
    writeGrant[n] := false;
  end;
  for e: Entry do
    tracker[e].busy := false;
  end;
  oldest := 0;
  live := 0;
  reserved := 0;
  dvmQueued := 0;
  trackerReserved := 0;
  writeQueued := 0;
  ClearRound();
end;

-- Caching requesters

ruleset n: Rnf; t: Txn; k: Kind do
  rule "send DVMOp"
    rnf[n][t].phase = OIdle & issued < OP_LIMIT & (n = 0 | t = 0) & (t = 0 | rnf[n][0].phase != OIdle) &
    (k = Sync -> (rnf[n][Other(t)].phase = OIdle | rnf[n][Other(t)].dbid))
  ==>
  begin
    -- check the Sync rule as the scoreboard does
    if k = Sync & rnf[n][Other(t)].phase != OIdle & !rnf[n][Other(t)].dbid then
      error "Sync sent before an earlier DVMOp received DBIDResp";
    end;
    issued := issued + 1;
    undefine rnf[n][t];
    rnf[n][t].phase := OSent;
    rnf[n][t].kind := k;
    rnf[n][t].dbid := false;
    rnf[n][t].comp := false;
    rnf[n][t].holdBeat := false;
    rnf[n][t].after := false;
    if k = Sync & rnf[n][Other(t)].phase != OIdle then
      rnf[n][t].after := true;
      if !isundefined(rnf[n][Other(t)].id) then
        rnf[n][t].before := rnf[n][Other(t)].id;
      end;
    end;
    PostDvmRequest(n, t, true);
  end;
end;

ruleset n: Rnf; t: Txn do
  rule "resend DVMOp with a DVM credit"
    rnf[n][t].phase = ORetried & dvmCredits[n] > 0
  ==>
  begin
    dvmCredits[n] := dvmCredits[n] - 1;
    rnf[n][t].phase := OSent;
    PostDvmRequest(n, t, false);
  end;

  rule "requester takes RetryAck"
    dvmRetry[n][t]
  ==>
  begin
    dvmRetry[n][t] := false;
    if rnf[n][t].phase != OSent then
      error "unexpected RetryAck";
    end;
    rnf[n][t].phase := ORetried;
  end;
end;

-- A late beat is held until its slot has expired, which the watchdog event needs
ruleset n: Rnf; t: Txn; hold: boolean do
  rule "requester takes DBIDResp"
    !isundefined(dbidResp[n][t].slot)
  ==>
  var id: SlotId;
  begin
    id := dbidResp[n][t];
    undefine dbidResp[n][t];
    if !(rnf[n][t].phase = OSent | rnf[n][t].phase = OAccepted) | rnf[n][t].dbid then
      error "unexpected DBIDResp";
    end;
    rnf[n][t].phase := OAccepted;
    rnf[n][t].dbid := true;
    if hold & !rnf[n][t].comp then
      rnf[n][t].holdBeat := true;
      rnf[n][t].beatSlot := id;
    else
      PostBeat(id);
    end;
    CloseOp(n, t);
  end;
end;

ruleset n: Rnf; t: Txn do
  rule "requester sends a late beat"
    rnf[n][t].phase = OAccepted & rnf[n][t].holdBeat & ops[rnf[n][t].id].expired
  ==>
  begin
    rnf[n][t].holdBeat := false;
    PostBeat(rnf[n][t].beatSlot);
    undefine rnf[n][t].beatSlot;
    CloseOp(n, t);
  end;

  -- Comp may overtake DBIDResp after an expiry, so the requester then still waits for DBIDResp
  rule "requester takes Comp"
    !isundefined(comp[n][t].err)
  ==>
  var m: CompMessage;
  begin
    m := comp[n][t];
    undefine comp[n][t];
    if !(rnf[n][t].phase = OSent | rnf[n][t].phase = OAccepted) | rnf[n][t].comp |
       (!isundefined(rnf[n][t].id) & rnf[n][t].id != m.op) then
      error "unexpected Comp";
    end;
    rnf[n][t].phase := OAccepted;
    rnf[n][t].comp := true;
    CloseOp(n, t);
  end;
end;

ruleset n: Rnf do
  -- A grant may overtake its RetryAck, so it is kept as a credit
  rule "requester takes DVM credit"
    dvmGrant[n] > 0
  ==>
  begin
    dvmGrant[n] := dvmGrant[n] - 1;
    if dvmCredits[n] >= Waiting(n) then
      error "unexpected DVM PCrdGrant";
    end;
    dvmCredits[n] := dvmCredits[n] + 1;
  end;
end;

-- Slice

ruleset n: Rnf; t: Txn do
  -- The generation bit separates one use of a slot from the next only. The request waits while a
  -- message of the use before the last one is still to arrive, which the specification must require.
  rule "slice takes DVMOp"
    !isundefined(dvmRequest[n][t].kind) &
    !(live < SLOT_COUNT & Stale((oldest + live) % SLOT_COUNT, 1 - slot[(oldest + live) % SLOT_COUNT].gen))
  ==>
  var m: DvmRequest;
  begin
    m := dvmRequest[n][t];
    undefine dvmRequest[n][t];
    DvmRequestArrives(n, t, m);
  end;

end;

ruleset j: OpId do
  rule "slice takes data beat"
    !isundefined(beat[j].slot)
  ==>
  var b: SlotId;
  begin
    b := beat[j];
    undefine beat[j];
    BeatArrives(ops[j].requester, b);
  end;
end;

ruleset n: Node; j: OpId do
  rule "slice takes SnpResp"
    !isundefined(snpResp[n][j].slot)
  ==>
  var a: SlotId;
  begin
    a := snpResp[n][j];
    undefine snpResp[n][j];
    AnswerArrives(n, a);
  end;
end;

ruleset s: Slot do
  rule "broadcast"
    IsLive(s) & slot[s].phase = SReady & OlderBroadcast(s) & (slot[s].kind = Sync -> OlderFinished(s))
  ==>
  begin
    for k: Node do
      if k >= RNF_COUNT | k != slot[s].requester then
        PostFlit(k, s, 1);
        PostFlit(k, s, 2);
        slot[s].pending[k] := true;
      end;
    end;
    ops[slot[s].op].broadcast := true;
    slot[s].phase := SGather;
  end;

  -- The watchdog expires only while the slot waits for a late message of its own, or after it
  -- waited behind an older slot that expired.
  rule "watchdog expires"
    IsLive(s) & slot[s].phase != SDone &
    (slot[s].mayExpire |
     (slot[s].phase = SBeat & rnf[slot[s].requester][slot[s].txn].holdBeat) |
     (slot[s].phase = SGather &
      exists k: Node do slot[s].pending[k] & target[k][slot[s].op] = TReceived & late[k][slot[s].op] end))
  ==>
  begin
    Finish(s, true);
  end;
end;

rule "grant DVM credit"
  dvmQueued > 0 & FreeSlots() > reserved
==>
var n: Rnf;
begin
  n := dvmQueue[0];
  if dvmGrant[n] = TXN_COUNT then
    error "DVM credit place full";
  end;
  dvmGrant[n] := dvmGrant[n] + 1;
  reserved := reserved + 1;
  owed[n] := owed[n] - 1;
  for i: QueueIndex do
    if i + 1 < dvmQueued then
      dvmQueue[i] := dvmQueue[i + 1];
    end;
  end;
  dvmQueued := dvmQueued - 1;
  undefine dvmQueue[dvmQueued];
  if owed[n] > 0 then
    dvmQueue[dvmQueued] := n;
    dvmQueued := dvmQueued + 1;
  end;
end;

-- Targets

ruleset n: Node; hold: boolean do
  rule "target takes SnpDVMOp"
    snpCount[n] > 0 & (hold -> snpQueue[n][0].part = 2)
  ==>
  var f: Flit;
  begin
    f := snpQueue[n][0];
    for i: FlitIndex do
      if i + 1 < snpCount[n] then
        snpQueue[n][i] := snpQueue[n][i + 1];
      end;
    end;
    snpCount[n] := snpCount[n] - 1;
    undefine snpQueue[n][snpCount[n]];
    if !Expects(n, f) then
      error "unexpected SnpDVMOp";
    end;
    if f.part = 1 then
      target[n][f.op] := TPart1;
    else
      target[n][f.op] := TReceived;
      late[n][f.op] := hold;
    end;
  end;
end;

ruleset n: Node; j: OpId do
  rule "target answers"
    !isundefined(target[n][j]) & MayAnswer(n, j)
  ==>
  begin
    target[n][j] := TAnswered;
    if !isundefined(snpResp[n][j].slot) then
      error "SnpResp place busy";
    end;
    snpResp[n][j].slot := ops[j].slot;
    snpResp[n][j].gen := ops[j].gen;
    snpResp[n][j].op := j;
  end;
end;

-- Coherent writes

ruleset n: Node do
  rule "send write"
    IsWriter(n) & write[n] = WIdle & !writesDone[n]
  ==>
  begin
    writesDone[n] := true;
    write[n] := WSent;
    writeRequest[n].allowRetry := true;
  end;

  rule "resend write with a credit"
    write[n] = WRetried & writeCredit[n]
  ==>
  begin
    writeCredit[n] := false;
    write[n] := WSent;
    writeRequest[n].allowRetry := false;
  end;

  rule "slice takes write"
    !isundefined(writeRequest[n].allowRetry)
  ==>
  var allowRetry: boolean;
  begin
    allowRetry := writeRequest[n].allowRetry;
    undefine writeRequest[n];
    WriteArrives(n, allowRetry);
  end;

  rule "writer takes RetryAck"
    writeRetry[n]
  ==>
  begin
    writeRetry[n] := false;
    if write[n] != WSent then
      error "unexpected write RetryAck";
    end;
    write[n] := WRetried;
  end;

  rule "writer takes credit"
    writeGrant[n]
  ==>
  begin
    writeGrant[n] := false;
    if !(write[n] = WSent | write[n] = WRetried) | writeCredit[n] then
      error "unexpected write PCrdGrant";
    end;
    writeCredit[n] := true;
  end;

  -- The write ends for its requester when the data leaves
  rule "writer takes CompDBIDResp"
    !isundefined(writeResp[n])
  ==>
  begin
    if write[n] != WSent | !isundefined(writeData[n]) then
      error "unexpected CompDBIDResp";
    end;
    writeData[n] := writeResp[n];
    undefine writeResp[n];
    write[n] := WIdle;
  end;

  rule "slice takes write data"
    !isundefined(writeData[n])
  ==>
  var e: Entry;
  begin
    e := writeData[n];
    undefine writeData[n];
    if !tracker[e].busy | tracker[e].owner != n then
      error "unexpected write data";
    end;
    undefine tracker[e];
    tracker[e].busy := false;
  end;
end;

rule "grant write credit"
  writeQueued > 0 & FreeEntries() > trackerReserved
==>
var n: Node;
begin
  n := writeQueue[0];
  if writeGrant[n] then
    error "write credit place busy";
  end;
  writeGrant[n] := true;
  trackerReserved := trackerReserved + 1;
  for i: QueueIndex do
    if i + 1 < writeQueued then
      writeQueue[i] := writeQueue[i + 1];
    end;
  end;
  writeQueued := writeQueued - 1;
  undefine writeQueue[writeQueued];
end;

-- End of a round

rule "start a new round"
  issued = OP_LIMIT & (forall n: Node do !IsWriter(n) | writesDone[n] end) & Quiet()
==>
begin
  for j: OpId do
    if !ops[j].broadcast & !ops[j].expired then
      error "operation neither broadcast nor expired";
    end;
    for n: Node do
      if ops[j].broadcast & IsTarget(n, j) & target[n][j] != TAnswered then
        error "target missed an operation";
      end;
    end;
  end;
  ClearRound();
end;

-- Invariants

invariant "slots outside the ring are free"
  forall s: Slot do IsLive(s) | slot[s].phase = SFree end;

invariant "reserved slots are free"
  reserved <= FreeSlots();

invariant "a non-target never receives an operation"
  forall j: OpId do forall n: Node do
    isundefined(ops[j].requester) | IsTarget(n, j) | target[n][j] = TNone
  end end;

-- Cases that must be reached

cover "DVMOp retried"
  SLOT_COUNT >= OP_LIMIT | exists n: Rnf do exists t: Txn do rnf[n][t].phase = ORetried end end;

cover "DVM credit before its RetryAck"
  SLOT_COUNT >= OP_LIMIT | exists n: Rnf do dvmCredits[n] > 0 & exists t: Txn do rnf[n][t].phase = OSent end end;

cover "Sync waits behind an older slot"
  SLOT_COUNT = 1 | exists s: Slot do IsLive(s) & slot[s].phase = SReady & slot[s].kind = Sync & OlderBroadcast(s) & !OlderFinished(s) end;

cover "slot expires after its broadcast"
  exists j: OpId do j < accepted & ops[j].expired & ops[j].broadcast end;

cover "slot expires before its beat"
  exists n: Rnf do exists t: Txn do
    rnf[n][t].phase = OAccepted & rnf[n][t].holdBeat & ops[rnf[n][t].id].expired
  end end;

cover "late answer while its slot is used again"
  SLOT_COUNT >= OP_LIMIT | exists n: Node do exists j: OpId do
    !isundefined(snpResp[n][j].slot) & ops[j].expired & IsLive(ops[j].slot) & slot[ops[j].slot].op != j
  end end;

cover "RN-D holds its Sync answer for its own write"
  exists j: OpId do target[RND_NODE][j] = TReceived & ops[j].kind = Sync & write[RND_NODE] != WIdle end;

cover "RN-D write retried"
  !RNF_WRITE_ON | write[RND_NODE] = WRetried;

cover "Comp before DBIDResp"
  SLOT_COUNT = 1 | exists n: Rnf do exists t: Txn do rnf[n][t].phase = OAccepted & rnf[n][t].comp & !rnf[n][t].dbid end end;
