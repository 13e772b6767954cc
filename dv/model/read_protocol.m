-- Read port protocol at message level: ID pool, reorder ring, timeout, quarantine and drop.

const
  NumIds: 3;
  NumSlots: 3;
  NumJobs: 2;       -- job 0 runs and can be aborted, job 1 is a prefetched descriptor
  MaxBursts: 4;     -- requests of one run, refused ones included
  MaxLen: 2;        -- beats a burst
  MaxStray: 1;

type
  IdIndex: 0..NumIds-1;
  SlotIndex: 0..NumSlots-1;
  JobIndex: 0..NumJobs-1;
  BurstIndex: 0..MaxBursts-1;
  BurstCount: 0..MaxBursts;
  BeatCount: 0..MaxLen;
  BurstLen: 1..MaxLen;

  IdState: enum { IdFree, IdBusy, IdQuarantined };
  BurstState: enum { NotIssued, Refused, Outstanding, Delivered, Discarded, TimedOut };

  SlotRecord: record
    id: IdIndex;
    job: JobIndex;
    len: BurstLen;
    landed: BeatCount;
    dropped: boolean;
    burst: BurstIndex;
  end;

  IdRecord: record
    state: IdState;
    slot: SlotIndex;
    count: BeatCount;
    len: BurstLen;
    burst: BurstIndex;
  end;

var
  -- PORT
  slot: array[SlotIndex] of SlotRecord;
  live: array[SlotIndex] of boolean;
  head: SlotIndex;
  tail: SlotIndex;
  used: 0..NumSlots;
  id: array[IdIndex] of IdRecord;
  stray_count: 0..MaxStray;

  -- CLIENT AND SEQUENCER
  req_valid: boolean;
  req_job: JobIndex;
  req_len: BurstLen;
  drop: array[JobIndex] of boolean;
  ended: array[JobIndex] of boolean;

  -- MEMORY
  owed: array[IdIndex] of BeatCount;
  owed_burst: array[IdIndex] of BurstIndex;

  -- GHOST
  state: array[BurstIndex] of BurstState;
  beats: array[BurstIndex] of BeatCount;
  burst_len: array[BurstIndex] of BurstLen;
  burst_job: array[BurstIndex] of JobIndex;
  next_burst: BurstCount;

-- HELPERS
function job_busy(j: JobIndex): boolean;
begin
  if req_valid & req_job = j then return true; endif;
  for s: SlotIndex do
    if live[s] & slot[s].job = j then return true; endif;
  endfor;
  return false;
end;

function free_id_exists(): boolean;
begin
  for i: IdIndex do
    if id[i].state = IdFree then return true; endif;
  endfor;
  return false;
end;

function older_outstanding(b: BurstIndex): boolean;
begin
  for o: BurstIndex do
    if o < b & state[o] = Outstanding then return true; endif;
  endfor;
  return false;
end;

procedure retire(final: BurstState);
var b: BurstIndex;
begin
  b := slot[head].burst;
  assert state[b] = Outstanding "burst retired twice";
  assert !older_outstanding(b) "retire out of issue order";
  state[b] := final;
  live[head] := false;
  undefine slot[head];
  head := (head + 1) % NumSlots;
  used := used - 1;
end;

procedure reset_all();
begin
  for s: SlotIndex do
    live[s] := false;
    undefine slot[s];
  endfor;
  for i: IdIndex do
    id[i].state := IdFree;
    undefine id[i].slot;
    undefine id[i].count;
    undefine id[i].len;
    undefine id[i].burst;
    owed[i] := 0;
    undefine owed_burst[i];
  endfor;
  for b: BurstIndex do
    state[b] := NotIssued;
    undefine beats[b];
    undefine burst_len[b];
    undefine burst_job[b];
  endfor;
  for j: JobIndex do
    drop[j] := false;
    ended[j] := false;
  endfor;
  head := 0;
  tail := 0;
  used := 0;
  stray_count := 0;
  req_valid := false;
  undefine req_job;
  undefine req_len;
  next_burst := 0;
end;

startstate "reset"
  reset_all();
endstartstate;

-- CLIENT REQUEST
ruleset j: JobIndex; l: BurstLen do
  rule "client request"
    !req_valid & next_burst < MaxBursts
  ==>
    req_valid := true;
    req_job := j;
    req_len := l;
  endrule;
endruleset;

-- REQUEST OF A DROPPED JOB
rule "refuse dropped request"
  req_valid & drop[req_job]
==>
  state[next_burst] := Refused;
  burst_job[next_burst] := req_job;
  next_burst := next_burst + 1;
  req_valid := false;
  undefine req_job;
  undefine req_len;
endrule;

-- ISSUE
ruleset i: IdIndex do
  rule "issue"
    req_valid & !drop[req_job] & used < NumSlots & id[i].state = IdFree &
    forall k: IdIndex do k < i -> id[k].state != IdFree endforall
  ==>
  var b: BurstIndex;
  begin
    assert owed[i] = 0 "ID reused while a response is owed";
    b := next_burst;
    next_burst := next_burst + 1;
    state[b] := Outstanding;
    beats[b] := 0;
    burst_len[b] := req_len;
    burst_job[b] := req_job;

    slot[tail].id := i;
    slot[tail].job := req_job;
    slot[tail].len := req_len;
    slot[tail].landed := 0;
    slot[tail].dropped := false;
    slot[tail].burst := b;
    live[tail] := true;
    id[i].state := IdBusy;
    id[i].slot := tail;
    id[i].count := 0;
    id[i].len := req_len;
    id[i].burst := b;
    tail := (tail + 1) % NumSlots;
    used := used + 1;

    owed[i] := req_len;
    owed_burst[i] := b;
    req_valid := false;
    undefine req_job;
    undefine req_len;
  endrule;
endruleset;

-- MEMORY RESPONSE, ANY ORDER ACROSS IDS
ruleset i: IdIndex do
  rule "response beat"
    owed[i] > 0
  ==>
  var b: BurstIndex;
  var s: SlotIndex;
  begin
    b := owed_burst[i];
    owed[i] := owed[i] - 1;
    if owed[i] = 0 then undefine owed_burst[i]; endif;

    assert id[i].state != IdFree "beat of an owed burst taken as stray";
    assert id[i].burst = b "beat landed on the wrong burst";
    assert beats[b] < burst_len[b] "more beats than the burst length";
    beats[b] := beats[b] + 1;

    if id[i].state = IdBusy then
      s := id[i].slot;
      assert live[s] & slot[s].id = i & slot[s].burst = b "ID bound to a stale slot";
      slot[s].landed := slot[s].landed + 1;
    endif;

    id[i].count := id[i].count + 1;
    if id[i].count = id[i].len then
      id[i].state := IdFree;
      undefine id[i].slot;
      undefine id[i].count;
      undefine id[i].len;
      undefine id[i].burst;
    endif;
  endrule;
endruleset;

-- STRAY RESPONSE
ruleset i: IdIndex do
  rule "stray beat"
    owed[i] = 0 & stray_count < MaxStray
  ==>
    assert id[i].state = IdFree "stray beat matched an ID";
    stray_count := stray_count + 1;
  endrule;
endruleset;

-- DROP LATCH
ruleset s: SlotIndex do
  rule "latch drop"
    live[s] & drop[slot[s].job] & !slot[s].dropped
  ==>
    slot[s].dropped := true;
  endrule;
endruleset;

-- RETIRE IN ORDER
rule "deliver head"
  used > 0 & slot[head].landed = slot[head].len &
  !slot[head].dropped & !drop[slot[head].job]
==>
  retire(Delivered);
endrule;

rule "discard dropped head"
  used > 0 & slot[head].landed = slot[head].len &
  (slot[head].dropped | drop[slot[head].job])
==>
  retire(Discarded);
endrule;

-- TIMEOUT OF THE HEAD, TIMER ABSTRACTED
rule "head timeout"
  used > 0 & slot[head].landed < slot[head].len
==>
var i: IdIndex;
var j: JobIndex;
var was_dropped: boolean;
begin
  i := slot[head].id;
  j := slot[head].job;
  was_dropped := slot[head].dropped | drop[j];
  assert id[i].state = IdBusy "timed-out head has no busy ID";
  id[i].state := IdQuarantined;
  undefine id[i].slot;
  retire(TimedOut);
  if !was_dropped then ended[j] := true; endif;
endrule;

-- TIMEOUT OF A REQUEST WAITING FOR AN ID
rule "wait timeout"
  used = 0 & req_valid & !drop[req_job] & !free_id_exists()
==>
  ended[req_job] := true;
endrule;

-- SEQUENCER
rule "abort running job"
  !drop[0]
==>
  drop[0] := true;
endrule;

ruleset j: JobIndex do
  rule "end job on timeout"
    ended[j] & !drop[j]
  ==>
    drop[j] := true;
  endrule;

  rule "post dropped job"
    drop[j] & !job_busy(j)
  ==>
    drop[j] := false;
    ended[j] := false;
  endrule;
endruleset;

-- NEW RUN ONCE QUIET
rule "restart"
  next_burst = MaxBursts & used = 0 & !req_valid &
  (forall i: IdIndex do owed[i] = 0 endforall) &
  (forall j: JobIndex do !drop[j] & !ended[j] endforall)
==>
  for b: BurstIndex do
    assert state[b] != Outstanding "burst never retired";
    if state[b] != Refused then
      assert beats[b] = burst_len[b] "burst not consumed from the bus";
    endif;
  endfor;
  reset_all();
endrule;

-- INVARIANTS
invariant "ID held exactly while the memory owes beats"
  forall i: IdIndex do
    (id[i].state = IdFree) = (owed[i] = 0)
  endforall;

invariant "incomplete slot bound to its busy ID"
  forall s: SlotIndex do
    (live[s] & slot[s].landed < slot[s].len) ->
      (id[slot[s].id].state = IdBusy & id[slot[s].id].slot = s)
  endforall;

invariant "busy ID bound to a live slot"
  forall i: IdIndex do
    id[i].state = IdBusy -> (live[id[i].slot] & slot[id[i].slot].id = i)
  endforall;

invariant "live slots form the ring from head"
  forall s: SlotIndex do
    live[s] = (((s + NumSlots - head) % NumSlots) < used)
  endforall;

invariant "dropped slot only while its job is dropped"
  forall s: SlotIndex do
    (live[s] & slot[s].dropped) -> drop[slot[s].job]
  endforall;
