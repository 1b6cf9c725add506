-- Tag pipe cycle model

const
  ENTRY_COUNT: 3;
  SET_COUNT: 2;
  WAY_COUNT: 2;
  LINE_COUNT: 4;
  VICTIM_COUNT: 1;
  BUFFER_COUNT: 2;
  BANK_COUNT: 1;

type
  EntryId: scalarset(ENTRY_COUNT);
  SetId: 0..SET_COUNT - 1;
  WayId: 0..WAY_COUNT - 1;
  LineId: 0..LINE_COUNT - 1;
  VictimId: 0..VICTIM_COUNT - 1;
  StageId: 1..6;
  QueueIndex: 0..ENTRY_COUNT - 1;
  QueueCount: 0..ENTRY_COUNT;
  BufferCount: 0..BUFFER_COUNT;

  PassKind: enum {PInit, PResult, PVictim, PMaint, PReplay, PRequest};

  Pass: record
    kind: PassKind;
    entry: EntryId;
    victim: VictimId;
    set: SetId;
    stale: boolean;
    write: boolean;
    locked: array [WayId] of boolean;
    way: WayId;
    evict: boolean;
  end;

  EntryPhase: enum {
    EFree, EWantRequest, EInPipe, EVictimWait, EReplayWait, EReplayReady,
    EWaitEvent, EWantResult, EHolding
  };
  Lack: enum {LackBuffer, LackVictim, LackWay};

  Entry: record
    phase: EntryPhase;
    line: LineId;
    lack: Lack;
    buffer: boolean;
  end;

  VictimPhase: enum {VFree, VReserved, VSnoop, VWantPass, VInPipe};
  VictimEntry: record
    phase: VictimPhase;
    line: LineId;
  end;

  Way: record
    valid: boolean;
    line: LineId;
  end;

  CyclePhase: enum {Outside, Arbitrate};
  ArbiterClass: enum {AInit, AResult, AVictim, AMaint, AReplay, ARequest, ANone};

var
  stage: array [StageId] of Pass;
  row: array [SetId] of array [WayId] of Way;
  lock: array [SetId] of array [WayId] of EntryId;
  entry: array [EntryId] of Entry;
  victim: array [VictimId] of VictimEntry;
  freeBuffers: BufferCount;
  claimBuffer: EntryId;
  claimVictim: EntryId;
  replayQueue: array [QueueIndex] of EntryId;
  replayCount: QueueCount;
  initIssued: 0..SET_COUNT;
  initDone: 0..SET_COUNT;
  maintPending: boolean;
  maintIssued: boolean;
  maintSet: SetId;
  maintWrite: boolean;
  cycle: CyclePhase;

-- Addresses

-- Every line maps to set 0, where the requests meet. Set 1 takes the scrub passes.
function SetOf(l: LineId): SetId;
begin
  return 0;
end;

function BankOf(s: SetId): 0..BANK_COUNT - 1;
begin
  return s % BANK_COUNT;
end;

function Busy(s: StageId): boolean;
begin
  return !isundefined(stage[s].kind);
end;

function Live(l: LineId): boolean;
begin
  return exists e: EntryId do entry[e].phase != EFree & entry[e].line = l end;
end;

-- an entry that has been through its request pass owns its line in the snoop filter
function Passed(l: LineId): boolean;
begin
  return exists e: EntryId do
    entry[e].phase != EFree & entry[e].line = l &
    (entry[e].phase = EWaitEvent | entry[e].phase = EWantResult | entry[e].phase = EHolding |
     (entry[e].phase = EInPipe &
      exists k: StageId do Busy(k) & stage[k].kind = PResult & stage[k].entry = e end))
  end;
end;

function VictimMatch(l: LineId; own: VictimId; isVictim: boolean): boolean;
begin
  return exists v: VictimId do
    (!isVictim | v != own) & victim[v].phase != VFree & victim[v].phase != VReserved &
    victim[v].line = l
  end;
end;

-- Resources

function FreeVictims(): 0..VICTIM_COUNT;
var count: 0..VICTIM_COUNT;
begin
  count := 0;
  for v: VictimId do
    if victim[v].phase = VFree then
      count := count + 1;
    end;
  end;
  return count;
end;

-- A unit under first claim is not available to any other entry.
function BuffersFor(e: EntryId): BufferCount;
begin
  if !isundefined(claimBuffer) & claimBuffer != e & freeBuffers > 0 then
    return freeBuffers - 1;
  end;
  return freeBuffers;
end;

function VictimsFor(e: EntryId): 0..VICTIM_COUNT;
begin
  if !isundefined(claimVictim) & claimVictim != e & FreeVictims() > 0 then
    return FreeVictims() - 1;
  end;
  return FreeVictims();
end;

procedure Enqueue(e: EntryId);
begin
  for i: QueueIndex do
    if i < replayCount & replayQueue[i] = e then
      return;
    end;
  end;
  replayQueue[replayCount] := e;
  replayCount := replayCount + 1;
end;

procedure Dequeue(e: EntryId);
var found: boolean;
begin
  found := false;
  for i: QueueIndex do
    if i < replayCount then
      if replayQueue[i] = e then
        found := true;
      end;
      if found & i + 1 < replayCount then
        replayQueue[i] := replayQueue[i + 1];
      end;
    end;
  end;
  if found then
    replayCount := replayCount - 1;
    undefine replayQueue[replayCount];
  end;
  if !isundefined(claimBuffer) & claimBuffer = e then
    undefine claimBuffer;
  end;
  if !isundefined(claimVictim) & claimVictim = e then
    undefine claimVictim;
  end;
end;

-- Hand a freed unit to the oldest replaying entry and wake every entry that lacked it.
procedure Freed(kind: Lack);
var given: boolean;
begin
  given := false;
  for i: QueueIndex do
    if i < replayCount then
      if entry[replayQueue[i]].lack = kind | (kind = LackBuffer & entry[replayQueue[i]].lack = LackVictim) then
        if !given then
          given := true;
          if kind = LackBuffer & isundefined(claimBuffer) then
            claimBuffer := replayQueue[i];
          elsif kind = LackVictim & isundefined(claimVictim) then
            claimVictim := replayQueue[i];
          end;
        end;
        if entry[replayQueue[i]].phase = EReplayWait then
          entry[replayQueue[i]].phase := EReplayReady;
        end;
      end;
    end;
  end;
end;

procedure WakeWays(s: SetId);
begin
  for i: QueueIndex do
    if i < replayCount then
      if entry[replayQueue[i]].lack = LackWay & SetOf(entry[replayQueue[i]].line) = s &
         entry[replayQueue[i]].phase = EReplayWait then
        entry[replayQueue[i]].phase := EReplayReady;
      end;
    end;
  end;
end;

-- S1 arbitration

function OldestReady(): EntryId;
var e: EntryId;
begin
  for i: QueueIndex do
    if i < replayCount then
      e := replayQueue[i];
      if entry[e].phase = EReplayReady then
        return e;
      end;
    end;
  end;
  error "no replay ready";
end;

function AnyPhase(p: EntryPhase): boolean;
begin
  return exists e: EntryId do entry[e].phase = p end;
end;

function WantsVictimPass(): boolean;
begin
  return exists v: VictimId do victim[v].phase = VWantPass end;
end;

function NewPass(k: PassKind; s: SetId): Pass;
var p: Pass;
begin
  undefine p;
  p.kind := k;
  p.set := s;
  p.stale := false;
  p.write := false;
  p.evict := false;
  return p;
end;

procedure EntryPass(k: PassKind; e: EntryId);
begin
  assert !Busy(1) "two passes in S1";
  stage[1] := NewPass(k, SetOf(entry[e].line));
  stage[1].entry := e;
  entry[e].phase := EInPipe;
end;

-- S4 decision

procedure Replay(s: StageId; kind: Lack);
var e: EntryId;
begin
  e := stage[s].entry;
  entry[e].phase := EReplayWait;
  entry[e].lack := kind;
  Enqueue(e);
  undefine stage[s];
end;

procedure Decide(s: StageId);
var e: EntryId; l: LineId; set: SetId; hit: boolean; free: boolean; spare: boolean;
    way: WayId; need: BufferCount;
begin
  set := stage[s].set;

  if stage[s].kind = PInit then
    stage[s].write := true;
    return;
  elsif stage[s].kind = PMaint then
    stage[s].write := maintWrite;
    return;
  elsif stage[s].kind = PVictim then
    return;
  end;

  e := stage[s].entry;
  l := entry[e].line;
  assert !VictimMatch(l, 0, false) "a pass reached S4 on a line in the victim buffer";
  hit := false;
  for w: WayId do
    if row[set][w].valid & row[set][w].line = l then
      hit := true;
      way := w;
    end;
  end;

  if stage[s].kind = PResult then
    assert hit "a locked line left the snoop filter";
    stage[s].way := way;
    stage[s].write := true;
    return;
  end;

  -- request or replay pass
  need := 0;
  if !entry[e].buffer then
    need := 1;
  end;
  if hit then
    if BuffersFor(e) < need then
      Replay(s, LackBuffer);
      return;
    end;
    -- a hit leaves the row to the result pass, which writes the final state
    stage[s].way := way;
    stage[s].write := false;
  else
    free := false;
    for w: WayId do
      if !free & !row[set][w].valid then
        free := true;
        way := w;
      end;
    end;
    if free then
      if BuffersFor(e) < need then
        Replay(s, LackBuffer);
        return;
      end;
      stage[s].way := way;
      stage[s].write := true;
    else
      spare := false;
      for w: WayId do
        if !spare & !stage[s].locked[w] then
          spare := true;
          way := w;
        end;
      end;
      if !spare then
        Replay(s, LackWay);
        return;
      end;
      -- the victim takes a buffer entry and a data-buffer line of its own
      if VictimsFor(e) = 0 then
        Replay(s, LackVictim);
        return;
      end;
      if BuffersFor(e) < need + 1 then
        Replay(s, LackBuffer);
        return;
      end;
      for v: VictimId do
        if isundefined(victim[v].line) & victim[v].phase = VFree & !stage[s].evict then
          victim[v].phase := VReserved;
          stage[s].victim := v;
          stage[s].evict := true;
        end;
      end;
      if !isundefined(claimVictim) & claimVictim = e then
        undefine claimVictim;
      end;
      freeBuffers := freeBuffers - 1;
      stage[s].way := way;
      stage[s].write := true;
    end;
  end;

  -- claim everything at once
  if need = 1 then
    freeBuffers := freeBuffers - 1;
    entry[e].buffer := true;
  end;
  Dequeue(e);
end;

-- S6 write

procedure Complete(s: StageId);
var set: SetId; e: EntryId; way: WayId; l: LineId; v: VictimId; old: LineId;
begin
  set := stage[s].set;

  if stage[s].write then
    assert !stage[s].stale "lost update: row written from a read older than its last write";
    -- the same-set hold keeps every younger pass of the set in S1
    for k: StageId do
      if k >= 2 & k <= 5 & Busy(k) & stage[k].set = set then
        stage[k].stale := true;
      end;
    end;
  end;

  if stage[s].kind = PInit then
    for w: WayId do
      row[set][w].valid := false;
      undefine row[set][w].line;
    end;
    initDone := initDone + 1;

  elsif stage[s].kind = PMaint then
    maintPending := false;
    maintIssued := false;

  elsif stage[s].kind = PVictim then
    v := stage[s].victim;
    l := victim[v].line;
    undefine victim[v];
    victim[v].phase := VFree;
    freeBuffers := freeBuffers + 1;
    for f: EntryId do
      if entry[f].phase = EVictimWait & entry[f].line = l then
        entry[f].phase := EWantRequest;
      end;
    end;
    Freed(LackVictim);
    Freed(LackBuffer);

  elsif stage[s].kind = PResult then
    e := stage[s].entry;
    entry[e].phase := EHolding;

  else
    e := stage[s].entry;
    l := entry[e].line;
    way := stage[s].way;
    if stage[s].evict then
      old := row[set][way].line;
      assert !isundefined(row[set][way].valid) & row[set][way].valid "victim taken from an empty way";
      assert isundefined(lock[set][way]) "victim taken from a locked way";
      assert !Passed(old) "victim taken from a line with a live entry";
      v := stage[s].victim;
      assert victim[v].phase = VReserved "victim entry not reserved";
      victim[v].phase := VSnoop;
      victim[v].line := old;
    end;
    if stage[s].write then
      assert row[set][way].valid -> (row[set][way].line = l | stage[s].evict)
        "way allocated twice";
      row[set][way].valid := true;
      row[set][way].line := l;
    end;
    assert row[set][way].valid & row[set][way].line = l "lock on a way without the line";
    assert isundefined(lock[set][way]) "way locked twice";
    lock[set][way] := e;
    entry[e].phase := EWaitEvent;
  end;

  undefine stage[s];
end;

-- Start

startstate "reset"
begin
  undefine stage;
  undefine row;
  undefine lock;
  undefine entry;
  undefine victim;
  undefine claimBuffer;
  undefine claimVictim;
  undefine replayQueue;
  undefine maintSet;
  undefine maintWrite;
  for e: EntryId do
    entry[e].phase := EFree;
  end;
  for v: VictimId do
    victim[v].phase := VFree;
  end;
  freeBuffers := BUFFER_COUNT;
  replayCount := 0;
  initIssued := 0;
  initDone := 0;
  maintPending := false;
  maintIssued := false;
  cycle := Outside;
end;

-- One clock edge

procedure Clock();
var advance: boolean; cancel: boolean; p: Pass; lastBusy: boolean; lastSet: SetId; lastWrite: boolean;
begin
  -- S4 decides and claims resources from the state at the start of the cycle
  if Busy(4) then
    Decide(4);
  end;

  -- S6 writes the row, takes way locks and reports the outcome
  lastBusy := Busy(6);
  if lastBusy then
    lastSet := stage[6].set;
    lastWrite := stage[6].write;
    Complete(6);
  end;

  -- S2 takes the way-lock mask of its set from the tracker
  if Busy(2) then
    for w: WayId do
      stage[2].locked[w] := !isundefined(lock[stage[2].set][w]);
    end;
  end;

  -- S1 victim-buffer compare, same-set hold and bank-port stall
  advance := false;
  cancel := false;
  if Busy(1) then
    p := stage[1];
    if p.kind = PRequest | p.kind = PReplay | p.kind = PResult then
      cancel := VictimMatch(entry[p.entry].line, 0, false);
    elsif p.kind = PVictim then
      cancel := VictimMatch(victim[p.victim].line, p.victim, true);
      assert !cancel "victim pass matched another victim entry";
    end;
    if cancel then
      if p.kind = PResult then
        error "result pass on a line in the victim buffer";
      end;
      Dequeue(p.entry);
      entry[p.entry].phase := EVictimWait;
      undefine stage[1];
    elsif (lastBusy & lastSet = p.set) |
          (exists k: StageId do k >= 2 & k <= 5 & Busy(k) & stage[k].set = p.set end) then
      advance := false;
    elsif lastBusy & lastWrite & BankOf(lastSet) = BankOf(p.set) then
      advance := false;
    else
      advance := true;
    end;
  end;

  -- shift
  stage[6] := stage[5];
  stage[5] := stage[4];
  stage[4] := stage[3];
  stage[3] := stage[2];
  if advance then
    stage[2] := stage[1];
    undefine stage[1];
  else
    undefine stage[2];
  end;
end;


-- S1 arbitration: initialization, result, victim, maintenance, replay, request

function ArbClass(): ArbiterClass;
begin
  if initIssued < SET_COUNT then
    return AInit;
  elsif AnyPhase(EWantResult) then
    return AResult;
  elsif WantsVictimPass() then
    return AVictim;
  elsif maintPending & !maintIssued then
    return AMaint;
  elsif AnyPhase(EReplayReady) then
    return AReplay;
  elsif AnyPhase(EWantRequest) then
    return ARequest;
  else
    return ANone;
  end;
end;

function Candidates(p: EntryPhase): QueueCount;
var count: QueueCount;
begin
  count := 0;
  for e: EntryId do
    if entry[e].phase = p then
      count := count + 1;
    end;
  end;
  return count;
end;

-- Fill an empty S1 by the fixed priority and clock the pipe. Two entries of the winning
-- class go to the arbiter, which may choose either.
procedure Tick();
var class: ArbiterClass;
begin
  if !Busy(1) then
    class := ArbClass();
    if (class = AResult & Candidates(EWantResult) > 1) |
       (class = ARequest & Candidates(EWantRequest) > 1) then
      cycle := Arbitrate;
      return;
    end;
    if class = AInit then
      stage[1] := NewPass(PInit, initIssued);
      initIssued := initIssued + 1;
    elsif class = AResult then
      for e: EntryId do
        if entry[e].phase = EWantResult then
          EntryPass(PResult, e);
        end;
      end;
    elsif class = ARequest then
      for e: EntryId do
        if entry[e].phase = EWantRequest then
          EntryPass(PRequest, e);
        end;
      end;
    elsif class = AVictim then
      for v: VictimId do
        if victim[v].phase = VWantPass & !Busy(1) then
          stage[1] := NewPass(PVictim, SetOf(victim[v].line));
          stage[1].victim := v;
          victim[v].phase := VInPipe;
        end;
      end;
    elsif class = AMaint then
      stage[1] := NewPass(PMaint, maintSet);
      maintIssued := true;
    elsif class = AReplay then
      EntryPass(PReplay, OldestReady());
    end;
  end;
  Clock();
  cycle := Outside;
end;

ruleset pick: EntryId do
  rule "arbiter picks an entry"
    cycle = Arbitrate &
    ((ArbClass() = AResult & entry[pick].phase = EWantResult) |
     (ArbClass() = ARequest & entry[pick].phase = EWantRequest))
  ==>
  begin
    if entry[pick].phase = EWantResult then
      EntryPass(PResult, pick);
    else
      EntryPass(PRequest, pick);
    end;
    Clock();
    cycle := Outside;
  end;
end;

-- Outside events, at most one a cycle, each followed by the clock edge

ruleset e: EntryId; l: LineId do
  rule "request arrives"
    cycle = Outside & initDone = SET_COUNT & entry[e].phase = EFree & !Live(l)
  ==>
  begin
    entry[e].line := l;
    entry[e].buffer := false;
    if VictimMatch(l, 0, false) then
      entry[e].phase := EVictimWait;
    else
      entry[e].phase := EWantRequest;
    end;
    Tick();
  end;
end;

ruleset e: EntryId do
  rule "snoops and data arrive"
    cycle = Outside & entry[e].phase = EWaitEvent
  ==>
  begin
    entry[e].phase := EWantResult;
    Tick();
  end;

  rule "entry retires"
    cycle = Outside & entry[e].phase = EHolding
  ==>
  var l: LineId;
  begin
    l := entry[e].line;
    for s: SetId do
      for w: WayId do
        if !isundefined(lock[s][w]) & lock[s][w] = e then
          undefine lock[s][w];
        end;
      end;
    end;
    undefine entry[e];
    entry[e].phase := EFree;
    freeBuffers := freeBuffers + 1;
    WakeWays(SetOf(l));
    Freed(LackBuffer);
    Tick();
  end;
end;

ruleset v: VictimId do
  rule "back-invalidation completes"
    cycle = Outside & victim[v].phase = VSnoop
  ==>
  begin
    victim[v].phase := VWantPass;
    Tick();
  end;
end;

-- A scrub step corrects a bit in set 1, the set without requests, and writes the row back.
rule "scrubber step"
  cycle = Outside & initDone = SET_COUNT & !maintPending
==>
begin
  maintPending := true;
  maintSet := 1;
  maintWrite := true;
  Tick();
end;

rule "quiet cycle"
  cycle = Outside
==>
begin
  Tick();
end;

-- Invariants

invariant "a line sits in at most one way"
  forall s: SetId do forall a: WayId do forall b: WayId do
    (a != b & !isundefined(row[s][a].valid) & !isundefined(row[s][b].valid) &
     row[s][a].valid & row[s][b].valid) -> row[s][a].line != row[s][b].line
  end end end;

invariant "a line is in the snoop filter or the victim buffer, never both"
  forall v: VictimId do
    (victim[v].phase = VFree | victim[v].phase = VReserved) |
    !(exists s: SetId do exists w: WayId do
        !isundefined(row[s][w].valid) & row[s][w].valid & row[s][w].line = victim[v].line
      end end)
  end;

invariant "a lock covers its entry's line"
  forall s: SetId do forall w: WayId do
    isundefined(lock[s][w]) |
    (entry[lock[s][w]].phase != EFree & row[s][w].valid & row[s][w].line = entry[lock[s][w]].line)
  end end;

function BuffersHeld(): 0..ENTRY_COUNT + VICTIM_COUNT;
var count: 0..ENTRY_COUNT + VICTIM_COUNT;
begin
  count := 0;
  for e: EntryId do
    if entry[e].phase != EFree & entry[e].buffer then
      count := count + 1;
    end;
  end;
  for v: VictimId do
    if victim[v].phase != VFree then
      count := count + 1;
    end;
  end;
  return count;
end;

invariant "data-buffer lines are conserved"
  freeBuffers + BuffersHeld() = BUFFER_COUNT;

liveness "every pass leaves and every entry retires"
  initDone = SET_COUNT & !maintPending &
  (forall e: EntryId do entry[e].phase = EFree end) &
  (forall v: VictimId do victim[v].phase = VFree end) &
  (forall k: StageId do !Busy(k) end);

-- Cases that must be reached

cover "replay for a data-buffer line"
  exists e: EntryId do entry[e].phase = EReplayWait & entry[e].lack = LackBuffer end;

cover "replay for a victim-buffer entry"
  exists e: EntryId do entry[e].phase = EReplayWait & entry[e].lack = LackVictim end;

cover "replay for an unlocked way"
  exists e: EntryId do entry[e].phase = EReplayWait & entry[e].lack = LackWay end;

cover "first claim on a freed data-buffer line"
  !isundefined(claimBuffer) & freeBuffers > 0;

cover "request waits for a victim entry"
  exists e: EntryId do entry[e].phase = EVictimWait end;

cover "victim pass beside a request pass"
  (exists k: StageId do Busy(k) & stage[k].kind = PVictim end) &
  (exists k: StageId do Busy(k) & (stage[k].kind = PRequest | stage[k].kind = PReplay) end);

cover "same-set hold behind a row write"
  Busy(1) & Busy(6) & stage[6].write & stage[6].set = stage[1].set;

cover "bank-port stall of the other set"
  Busy(1) & Busy(6) & stage[6].write & stage[6].set != stage[1].set &
  !(exists k: StageId do k >= 2 & k <= 5 & Busy(k) & stage[k].set = stage[1].set end);

cover "scrub pass beside a request pass"
  Busy(1) & (stage[1].kind = PRequest | stage[1].kind = PReplay) &
  (exists k: StageId do Busy(k) & stage[k].kind = PMaint end);
