-- Scheduler, input buffers, loader and completion slots, one rule per clock

const
  NumJobs: 4;
  NumQueues: 2;
  NumStaging: 2;
  NumBuffers: 2;

type
  JobId: 0..NumJobs-1;
  QueueId: 0..NumQueues-1;
  BufId: 0..NumBuffers-1;
  StageId: 0..NumStaging-1;
  Pid: 0..1;
  JobState: enum { Posted, Staged, Loading, Ready, Decoding, WriteBack, Encoding, Done, Completed };
  BufState: enum { Free, BufLoading, BufReady, BufDecoding, BufWriteBack };
  Owner: enum { NoJob, Job0, Job1, Job2, Job3 };

  Job: record
    queue: QueueId;
    pid: Pid;
    harq: boolean;
    encode: boolean;
    state: JobState;
    buffer: BufId;
    failed: boolean;
    age: 0..NumJobs;
    loaded: boolean;
  end;

  Buffer: record
    state: BufState;
    owner: Owner;
  end;

var
  jobs: array[JobId] of Job;
  bufs: array[BufId] of Buffer;
  staging: array[StageId] of Owner;
  loader_busy: boolean;
  loader_writeback: boolean;
  decoder_busy: boolean;
  encoder_busy: boolean;
  fetched: 0..NumJobs;
  written: array[QueueId] of 0..NumJobs;

function OwnerOf(j: JobId): Owner;
begin
  switch j
  case 0: return Job0;
  case 1: return Job1;
  case 2: return Job2;
  else return Job3;
  endswitch;
end;

function JobOf(o: Owner): JobId;
begin
  switch o
  case Job0: return 0;
  case Job1: return 1;
  case Job2: return 2;
  else return 3;
  endswitch;
end;

-- Jobs of one queue are fetched in index order
function QueueRank(j: JobId): 0..NumJobs;
var n: 0..NumJobs;
begin
  n := 0;
  for k: JobId do
    if k < j & jobs[k].queue = jobs[j].queue then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function NextToFetch(q: QueueId): 0..NumJobs;
begin
  for j: JobId do
    if jobs[j].queue = q & jobs[j].state = Posted then
      return j;
    endif;
  endfor;
  return NumJobs;
end;

function InFlight(j: JobId): boolean;
begin
  return jobs[j].state != Posted & jobs[j].state != Done & jobs[j].state != Completed;
end;

-- An older job of the same process has not finished, write-back included
function InterlockHeld(j: JobId): boolean;
begin
  return exists k: JobId do
    k != j & jobs[k].pid = jobs[j].pid & jobs[k].harq & jobs[j].harq &
    InFlight(k) & jobs[k].age < jobs[j].age
  endexists;
end;

function FreeBuffer(): 0..NumBuffers;
begin
  for b: BufId do
    if bufs[b].state = Free then
      return b;
    endif;
  endfor;
  return NumBuffers;
end;

ruleset h0: boolean; h1: boolean; e3: boolean; p2: Pid; q1: QueueId do
startstate "start"
  undefine jobs;
  for j: JobId do
    jobs[j].queue := (j < 2 ? 0 : 1);
    jobs[j].pid := 0;
    jobs[j].harq := true;
    jobs[j].encode := false;
    jobs[j].state := Posted;
    jobs[j].failed := false;
    jobs[j].age := 0;
    jobs[j].loaded := false;
  endfor;
  fetched := 0;
  jobs[1].queue := q1;
  jobs[0].harq := h0;
  jobs[1].harq := h1;
  jobs[2].pid := p2;
  jobs[3].encode := e3;
  jobs[3].harq := !e3;
  jobs[3].pid := 1;
  for b: BufId do
    bufs[b].state := Free;
    bufs[b].owner := NoJob;
  endfor;
  for s: StageId do
    staging[s] := NoJob;
  endfor;
  loader_busy := false;
  loader_writeback := false;
  decoder_busy := false;
  encoder_busy := false;
  for q: QueueId do
    written[q] := 0;
  endfor;
endstartstate;
endruleset;

-- One clock: every unit steps once, with the delays and outcomes chosen freely
ruleset fetch_queue: QueueId; load_ends: boolean; load_error: boolean;
        decode_ends: boolean; decode_fails: boolean; readout_ends: boolean; encode_ends: boolean do
rule "clock"
  !(forall j: JobId do jobs[j].state = Completed endforall)
==>
var j: 0..NumJobs; b: 0..NumBuffers; taken: boolean;
begin

  -- completion slots drain in order per queue
  for q: QueueId do
    for k: JobId do
      if jobs[k].queue = q & jobs[k].state = Done & QueueRank(k) = written[q] then
        jobs[k].state := Completed;
        written[q] := written[q] + 1;
      endif;
    endfor;
  endfor;

  -- loader: write-back read-out first, then loads
  if loader_busy & loader_writeback & readout_ends then
    for c: BufId do
      if bufs[c].state = BufWriteBack then
        jobs[JobOf(bufs[c].owner)].state := Done;
        bufs[c].state := Free;
        bufs[c].owner := NoJob;
      endif;
    endfor;
    loader_busy := false;
    loader_writeback := false;
  elsif loader_busy & !loader_writeback & load_ends then
    for c: BufId do
      if bufs[c].state = BufLoading then
        j := JobOf(bufs[c].owner);
        if load_error then
          jobs[j].state := Done;
          jobs[j].failed := true;
          bufs[c].state := Free;
          bufs[c].owner := NoJob;
        else
          jobs[j].state := Ready;
          bufs[c].state := BufReady;
        endif;
      endif;
    endfor;
    loader_busy := false;
  endif;

  -- decoder
  if decoder_busy & decode_ends then
    for c: BufId do
      if bufs[c].state = BufDecoding then
        j := JobOf(bufs[c].owner);
        if decode_fails & jobs[j].harq then
          jobs[j].state := WriteBack;
          bufs[c].state := BufWriteBack;
        else
          jobs[j].state := Done;
          bufs[c].state := Free;
          bufs[c].owner := NoJob;
        endif;
      endif;
    endfor;
    decoder_busy := false;
  endif;
  if !decoder_busy then
    taken := false;
    for c: BufId do
      if !taken & bufs[c].state = BufReady then
        bufs[c].state := BufDecoding;
        jobs[JobOf(bufs[c].owner)].state := Decoding;
        decoder_busy := true;
        taken := true;
      endif;
    endfor;
  endif;

  -- a buffer waiting for write-back takes the loader before any load
  if !loader_busy then
    for c: BufId do
      if !loader_busy & bufs[c].state = BufWriteBack then
        loader_busy := true;
        loader_writeback := true;
      endif;
    endfor;
  endif;

  -- encoder
  if encoder_busy & encode_ends then
    for k: JobId do
      if jobs[k].state = Encoding then
        jobs[k].state := Done;
      endif;
    endfor;
    encoder_busy := false;
  endif;

  -- staging: oldest first; encode jobs may pass a decode job waiting for a buffer
  for s: StageId do
    if staging[s] != NoJob then
      j := JobOf(staging[s]);
      if jobs[j].encode then
        if !encoder_busy then
          jobs[j].state := Encoding;
          encoder_busy := true;
          staging[s] := NoJob;
        endif;
      elsif !InterlockHeld(j) & !loader_busy then
        b := FreeBuffer();
        if b < NumBuffers then
          bufs[b].state := BufLoading;
          bufs[b].owner := OwnerOf(j);
          jobs[j].state := Loading;
          jobs[j].buffer := b;
          jobs[j].loaded := true;
          loader_busy := true;
          staging[s] := NoJob;
        endif;
      endif;
    endif;
  endfor;

  -- fetch into a free staging slot
  j := NextToFetch(fetch_queue);
  if j < NumJobs then
    taken := false;
    for s: StageId do
      if !taken & staging[s] = NoJob then
        staging[s] := OwnerOf(j);
        jobs[j].state := Staged;
        jobs[j].age := fetched;
        fetched := fetched + 1;
        taken := true;
      endif;
    endfor;
  endif;
endrule;
endruleset;

rule "all completed"
  forall j: JobId do jobs[j].state = Completed endforall
==>
  loader_busy := false;
endrule;

liveness "every job completes"
  forall j: JobId do jobs[j].state = Completed endforall;

invariant "each buffer has one owner, in a legal state"
  forall b: BufId do
    ((bufs[b].state = Free) = (bufs[b].owner = NoJob)) &
    (bufs[b].owner != NoJob ->
      (jobs[JobOf(bufs[b].owner)].buffer = b &
       ((bufs[b].state = BufLoading & jobs[JobOf(bufs[b].owner)].state = Loading) |
        (bufs[b].state = BufReady & jobs[JobOf(bufs[b].owner)].state = Ready) |
        (bufs[b].state = BufDecoding & jobs[JobOf(bufs[b].owner)].state = Decoding) |
        (bufs[b].state = BufWriteBack & jobs[JobOf(bufs[b].owner)].state = WriteBack))))
  endforall;

invariant "no two buffers share a job"
  forall a: BufId do forall c: BufId do
    (a != c & bufs[a].owner != NoJob) -> bufs[a].owner != bufs[c].owner
  endforall endforall;

invariant "completions in order within a queue"
  forall k: JobId do
    jobs[k].state = Completed -> QueueRank(k) < written[jobs[k].queue]
  endforall &
  forall k: JobId do forall m: JobId do
    (jobs[k].queue = jobs[m].queue & k < m & jobs[m].state = Completed) -> jobs[k].state = Completed
  endforall endforall;

invariant "two jobs of one process never hold buffers at once"
  forall k: JobId do forall m: JobId do
    (k != m & jobs[k].pid = jobs[m].pid & jobs[k].harq & jobs[m].harq &
     (jobs[k].state = Loading | jobs[k].state = Ready | jobs[k].state = Decoding | jobs[k].state = WriteBack)) ->
    !(jobs[m].state = Loading | jobs[m].state = Ready | jobs[m].state = Decoding | jobs[m].state = WriteBack)
  endforall endforall;

invariant "jobs of one process take the loader in fetch order"
  forall k: JobId do forall m: JobId do
    (k != m & jobs[k].pid = jobs[m].pid & jobs[k].harq & jobs[m].harq &
     jobs[m].loaded & jobs[k].state != Posted & jobs[k].age < jobs[m].age) ->
    (jobs[k].loaded | jobs[k].state = Done | jobs[k].state = Completed)
  endforall endforall;
