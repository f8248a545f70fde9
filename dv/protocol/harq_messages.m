-- HARQ record protocol as messages between the block and memory

const
  NumJobs: 3;
  NumPids: 2;
  MaxMsgs: 4;
  MaxVer: 6;

type
  JobId: 0..NumJobs-1;
  PidId: 0..NumPids-1;
  -- packet 0 is an older packet already in memory, 1..NumJobs the jobs' packets
  Packet: 0..NumJobs;
  Version: 0..MaxVer;
  Owner: enum { OwnerPacket0, OwnerPacket1, OwnerPacket2, OwnerPacket3, OwnerMixed };

  JobState: enum {
    Staged, HeaderWait, PayloadWait, Decoding, PayloadWriteWait, HeaderWriteWait, Finished
  };

  Slot: 0..MaxMsgs-1;
  MsgKind: enum { ReadHeader, ReadPayload, WritePayload, WriteHeader,
                  HeaderData, PayloadData, WriteResp };

  Message: record
    used: boolean;
    kind: MsgKind;
    job: JobId;
    pid: PidId;
    seq: Packet;
    ver: Version;
    owner: Owner;
    failed: boolean;
  end;

  Job: record
    pid: PidId;
    seq: Packet;
    combine: boolean;
    harq: boolean;
    state: JobState;
    stopped: boolean;
    header_ok: boolean;
    header_ver: Version;
    combined: boolean;
    content: Owner;
    writes_out: 0..2;
  end;

  SoftRecord: record
    hdr_seq: Packet;
    hdr_ver: Version;
    hdr_valid: boolean;
    pay_owner: Owner;
    pay_ver: Version;
  end;

var
  jobs: array[JobId] of Job;
  mem: array[PidId] of SoftRecord;
  net: array[Slot] of Message;
  next_ver: Version;

function OwnerOf(p: Packet): Owner;
begin
  switch p
  case 0: return OwnerPacket0;
  case 1: return OwnerPacket1;
  case 2: return OwnerPacket2;
  else return OwnerPacket3;
  endswitch;
end;

procedure Send(kind: MsgKind; j: JobId; seq: Packet; ver: Version; owner: Owner; failed: boolean);
var m: Message;
begin
  undefine m;
  m.kind := kind;
  m.job := j;
  m.pid := jobs[j].pid;
  m.seq := seq;
  m.ver := ver;
  m.owner := owner;
  m.failed := failed;
  m.used := true;
  for i: Slot do
    if !net[i].used then
      net[i] := m;
      return;
    endif;
  endfor;
  error "message buffer too small";
end;

procedure Free(i: Slot);
begin
  undefine net[i];
  net[i].used := false;
end;

function NewVersion(): Version;
begin
  assert next_ver < MaxVer "version counter too small";
  next_ver := next_ver + 1;
  return next_ver;
end;

-- An older job of the same process is still in flight or has record writes on the wire
function InterlockHeld(j: JobId): boolean;
begin
  for k: JobId do
    if k < j & jobs[k].pid = jobs[j].pid then
      if jobs[k].state != Finished | jobs[k].writes_out > 0 then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

function WritesInFlight(p: PidId): boolean;
begin
  return exists i: Slot do
    net[i].used & (net[i].kind = WritePayload | net[i].kind = WriteHeader) & net[i].pid = p
  endexists;
end;

procedure Finish(j: JobId);
begin
  jobs[j].state := Finished;
end;

procedure StartDecode(j: JobId);
begin
  jobs[j].state := Decoding;
end;

-- Initial memory: no record, a stale record of packet 0, or a torn one
ruleset stale: boolean; torn: boolean; retrans: boolean; c1: boolean; h0: boolean; h1: boolean do
startstate "start"
  undefine jobs;
  undefine mem;
  for i: Slot do
    Free(i);
  endfor;
  next_ver := 1;
  for p: PidId do
    mem[p].hdr_seq := 0;
    mem[p].hdr_ver := 0;
    mem[p].hdr_valid := stale;
    mem[p].pay_owner := OwnerPacket0;
    mem[p].pay_ver := (torn ? 1 : 0);
  endfor;
  -- jobs 0 and 1 share process 0, job 2 is process 1
  for j: JobId do
    jobs[j].pid := (j = 2 ? 1 : 0);
    jobs[j].seq := j + 1;
    jobs[j].combine := false;
    jobs[j].harq := true;
    jobs[j].state := Staged;
    jobs[j].stopped := false;
    jobs[j].header_ok := false;
    jobs[j].header_ver := 0;
    jobs[j].combined := false;
    jobs[j].content := OwnerOf(j + 1);
    jobs[j].writes_out := 0;
  endfor;
  -- job 1 is a retransmission of job 0's packet or a new packet
  if retrans then
    jobs[1].seq := 1;
    jobs[1].content := OwnerPacket1;
  endif;
  jobs[1].combine := c1;
  jobs[0].combine := h0;
  jobs[2].combine := h1;
endstartstate;
endruleset;

ruleset j: JobId do

  rule "leave staging"
    jobs[j].state = Staged & !jobs[j].stopped & !InterlockHeld(j)
  ==>
    -- a record is never read while an older job of the process may write it
    assert !WritesInFlight(jobs[j].pid) "record read while a write is in flight";
    if jobs[j].combine then
      Send(ReadHeader, j, 0, 0, OwnerMixed, false);
      jobs[j].state := HeaderWait;
    else
      StartDecode(j);
    endif;
  endrule;

  rule "queue reset stops the job"
    jobs[j].state != Finished & !jobs[j].stopped
  ==>
    jobs[j].stopped := true;
  endrule;

  -- a stopped job completes at once and leaves its transfers to drain
  rule "stopped job finishes"
    jobs[j].stopped & jobs[j].state != Finished
  ==>
    Finish(j);
  endrule;

  ruleset pass: boolean do
    rule "decode ends"
      jobs[j].state = Decoding & !jobs[j].stopped
    ==>
      if !pass & jobs[j].harq then
        -- write-back: payload first, header last
        jobs[j].header_ver := NewVersion();
        Send(WritePayload, j, jobs[j].seq, jobs[j].header_ver, jobs[j].content, false);
        jobs[j].writes_out := jobs[j].writes_out + 1;
        jobs[j].state := PayloadWriteWait;
      else
        Finish(j);
      endif;
    endrule;
  endruleset;

endruleset;

-- Memory serves requests, with an OKAY or error response
ruleset i: MsgKind do
ruleset m: Slot do
ruleset failed: boolean do
  rule "memory serves"
    net[m].used & net[m].kind = i &
    (i = ReadHeader | i = ReadPayload | i = WritePayload | i = WriteHeader)
  ==>
  var msg: Message; p: PidId;
  begin
    msg := net[m];
    p := msg.pid;
    Free(m);
    switch i
    case ReadHeader:
      Send(HeaderData, msg.job, mem[p].hdr_seq, mem[p].hdr_ver, OwnerMixed,
           failed | !mem[p].hdr_valid);
    case ReadPayload:
      Send(PayloadData, msg.job, 0, mem[p].pay_ver, mem[p].pay_owner, failed);
    case WritePayload:
      -- a failed write may have changed part of the payload
      mem[p].pay_ver := msg.ver;
      mem[p].pay_owner := (failed ? OwnerMixed : msg.owner);
      Send(WriteResp, msg.job, 0, 0, OwnerMixed, failed);
    case WriteHeader:
      if failed then
        mem[p].hdr_valid := false;
      else
        mem[p].hdr_seq := msg.seq;
        mem[p].hdr_ver := msg.ver;
        mem[p].hdr_valid := true;
      endif;
      Send(WriteResp, msg.job, 0, 0, OwnerMixed, failed);
    endswitch;
  endrule;
endruleset;
endruleset;
endruleset;

-- The block takes responses, also for stopped jobs, whose late beats are discarded
ruleset m: Slot do
  rule "block takes a response"
    net[m].used &
    (net[m].kind = HeaderData | net[m].kind = PayloadData | net[m].kind = WriteResp)
  ==>
  var msg: Message; j: JobId;
  begin
    msg := net[m];
    j := msg.job;
    Free(m);
    if jobs[j].state = Finished then
      -- late response of a stopped job: discarded
      assert jobs[j].stopped "response for a finished job";
      if msg.kind = WriteResp then
        assert jobs[j].writes_out > 0 "unexpected write response";
        jobs[j].writes_out := jobs[j].writes_out - 1;
      endif;
      return;
    endif;
    switch msg.kind
    case HeaderData:
      assert jobs[j].state = HeaderWait "unexpected header data";
      if jobs[j].stopped | msg.failed then
        Finish(j);
      elsif msg.seq = jobs[j].seq then
        jobs[j].header_ok := true;
        jobs[j].header_ver := msg.ver;
        Send(ReadPayload, j, 0, 0, OwnerMixed, false);
        jobs[j].state := PayloadWait;
      else
        -- wrong process, K, new-data flag or sequence: decode from a fresh buffer
        StartDecode(j);
      endif;
    case PayloadData:
      assert jobs[j].state = PayloadWait "unexpected payload data";
      if jobs[j].stopped | msg.failed then
        Finish(j);
      elsif jobs[j].header_ver = msg.ver then
        -- the record CRC matches: combine
        assert msg.owner = jobs[j].content "combined with another packet's LLRs";
        jobs[j].combined := true;
        StartDecode(j);
      else
        -- torn record: walk again with the burst alone
        StartDecode(j);
      endif;
    case WriteResp:
      assert jobs[j].writes_out > 0 "unexpected write response";
      jobs[j].writes_out := jobs[j].writes_out - 1;
      if jobs[j].state = PayloadWriteWait then
        if jobs[j].stopped | msg.failed then
          Finish(j);
        else
          Send(WriteHeader, j, jobs[j].seq, jobs[j].header_ver, OwnerMixed, false);
          jobs[j].writes_out := jobs[j].writes_out + 1;
          jobs[j].state := HeaderWriteWait;
        endif;
      elsif jobs[j].state = HeaderWriteWait then
        Finish(j);
      endif;
    else
      error "unexpected message";
    endswitch;
  endrule;
endruleset;

rule "all done"
  forall j: JobId do jobs[j].state = Finished & jobs[j].writes_out = 0 endforall &
  forall i: Slot do !net[i].used endforall
==>
  next_ver := next_ver;
endrule;

invariant "a finished job has no record write outstanding unless stopped"
  forall j: JobId do
    (jobs[j].state = Finished & jobs[j].writes_out > 0) -> jobs[j].stopped
  endforall;

invariant "a combining job reads only its own process record"
  forall m: Slot do
    net[m].used -> net[m].pid = jobs[net[m].job].pid
  endforall;
