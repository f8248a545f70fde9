// HARQ tests of the top-level testbench: record read, combining, record checks and write-back

task run_test_harq(input string name, output bit found);
  found = 1'b1;
  case (name)
    "harq_ir": test_harq_ir();
    "harq_corner": test_harq_corner();
    "harq_torn": test_harq_torn();
    "harq_seq": test_harq_seq();
    "harq_back_to_back": test_harq_back_to_back(1'b1);
    "harq_back_to_back_plain": test_harq_back_to_back(1'b0);
    "harq_dr3": test_harq_dr3();
    "harq_errors": test_harq_errors();
    "harq_resets": test_harq_resets();
    "harq_walk": test_harq_walk();
    "perf_harq": test_perf_harq(6144, 6, 1.0);
    default: found = 1'b0;
  endcase
endtask

localparam addr_t SbBaseDefault = 48'h0000_4000_0000;
localparam int unsigned SbStrideDefault = 32768;
localparam int RecordMax = SbHeaderBytes + NcbMax;
localparam int HoldLong = 6000;

addr_t sb_base = SbBaseDefault;
int unsigned sb_stride = SbStrideDefault;
int next_pid = 0;

// Model buffers, of fixed size for the DPI open arrays
byte unsigned hq_payload[KMax/8];
byte unsigned hq_cbits[NcbMax];
byte unsigned hq_bits[NcbMax];
byte hq_llr[NcbMax];
byte hq_cb[NcbMax];
byte unsigned hq_record[RecordMax];
byte unsigned hq_temp[RecordMax];
byte unsigned hq_decoded[KMax/8];
logic [7:0] hq_kept[];

// Soft-buffer registers and record layout

task sb_setup(input addr_t base = SbBaseDefault, input int unsigned stride = SbStrideDefault);
  sb_base   = base;
  sb_stride = stride;
  reg_write(RegSbBaseLo, base[31:0]);
  reg_write(RegSbBaseHi, 32'(base[47:32]));
  reg_write(RegSbStride, stride);
endtask

function addr_t sb_addr(logic [7:0] pid);
  return addr_t'(wk_model_dpi_pkg::wk_dpi_record_addr(64'(sb_base), sb_stride, int'(pid)));
endfunction

function int record_bytes(int k, bit code = 1'b0);
  return SbHeaderBytes + ncb(k, code);
endfunction

// A packet of a process that no other packet of the test uses, unless pid is given
function wk_top_packet new_packet(int k, int pid = -1, bit code = 1'b0);
  wk_top_packet pkt = new();
  pkt.k = k;
  pkt.code = code;
  if (pid < 0) begin
    pid = next_pid;
    next_pid = (next_pid + 1) % NumProcesses;
  end
  pkt.pid = 8'(pid);
  pkt.ndi = 1'($urandom());
  pkt.seq = 16'($urandom());
  pkt.payload = new[(k - 24) / 8];
  foreach (pkt.payload[i]) pkt.payload[i] = 8'($urandom());
  void'(watch_record(sb_addr(pkt.pid), record_bytes(k, code)));
  allow(sb_addr(pkt.pid), record_bytes(k, code));
  return pkt;
endfunction

// A new packet of the same process, K and NDI, as firmware would send after a decode
function wk_top_packet next_packet(wk_top_packet old);
  wk_top_packet pkt = new_packet(old.k, int'(old.pid), old.code);
  pkt.ndi = old.ndi;
  pkt.seq = old.seq + 16'd1;
  pkt.record = old.record;
  return pkt;
endfunction

// One redundancy version of a packet through the channel into hq_llr
function void packet_burst(wk_top_packet pkt, int rv, int e, real snr, channel_e channel, int seed,
                           real scale = LlrScaleMaxLog);
  int index = pkt.k / KStep - 1;
  int p;
  int q[4];
  table_entry(pkt.code, index, p, q);
  foreach (pkt.payload[i]) hq_payload[i] = pkt.payload[i];
  wk_top_hq_encode(int'(pkt.code), pkt.k, p, q[0], q[1], q[2], q[3], hq_payload, hq_cbits);
  wk_top_hq_rate_match(int'(pkt.code), pkt.k, rv, e, hq_cbits, hq_bits);
  if (channel == ChanZero) begin
    for (int i = 0; i < e; i++) hq_llr[i] = 0;
  end else begin
    wk_model_dpi_pkg::wk_dpi_awgn(64'(seed), snr, scale, e, hq_bits, hq_llr);
  end
endfunction

// The record bytes a job will read into hq_record: the packet's, or memory's when unknown
function void record_in(wk_top_packet pkt);
  addr_t addr = sb_addr(pkt.pid);
  int bytes = record_bytes(pkt.k, pkt.code);
  for (int i = 0; i < bytes; i++) begin
    hq_record[i] = pkt.record.size() == bytes ? pkt.record[i] : mem_read_byte(addr + addr_t'(i));
  end
endfunction

function void record_out(wk_top_packet pkt);
  addr_t addr = sb_addr(pkt.pid);
  pkt.record = new[record_bytes(pkt.k, pkt.code)];
  foreach (pkt.record[i]) begin
    pkt.record[i] = hq_record[i];
    mem_write_byte(addr + addr_t'(i), hq_record[i]);
  end
endfunction

// Record check of the model on what memory holds now
function int record_state(wk_top_packet pkt);
  addr_t addr = sb_addr(pkt.pid);
  for (int i = 0; i < record_bytes(pkt.k, pkt.code); i++) begin
    hq_temp[i] = mem_read_byte(addr + addr_t'(i));
  end
  return wk_top_hq_record_check(
      int'(pkt.code), hq_temp, int'(pkt.pid), int'(pkt.ndi), pkt.k, int'(pkt.seq)
  );
endfunction

// CRC-32 of hq_record after a header field was changed
function void record_recrc(int k, bit code = 1'b0);
  int unsigned crc;
  int length = ncb(k, code);
  for (int i = 0; i < 28; i++) hq_temp[i] = hq_record[i];
  for (int i = 0; i < length; i++) hq_temp[28+i] = hq_record[SbHeaderBytes+i];
  crc = wk_model_dpi_pkg::wk_dpi_crc32(hq_temp, 28 + length, 0);
  for (int i = 0; i < 4; i++) hq_record[28+i] = crc[8*i+:8];
endfunction

// Writes a record of rv 0 of the packet at an SNR into memory, spoiled as kind says
function void preset_record(wk_top_packet pkt, rec_kind_e kind, real snr, int e = 0);
  int k = pkt.k;
  int pid = int'(pkt.pid);
  int ndi = int'(pkt.ndi);
  int seq = int'(pkt.seq);
  int spot;
  bit code = pkt.code;
  if (e == 0) e = ncb(k, code);
  packet_burst(pkt, 0, e, snr, ChanAwgn, int'($urandom()));
  wk_top_hq_derate(int'(code), k, 0, e, hq_llr, hq_llr, 0, hq_cb);
  case (kind)
    RecStale: seq = (seq + 1 + int'($urandom_range(100))) % 65536;
    RecWrongPid: pid = (pid + 1) % NumProcesses;
    RecWrongNdi: ndi = 1 - ndi;
    default: ;
  endcase
  // A record of the other code holds the same packet's first buffer positions under a header
  // that is valid in every field but CODE, with the other code's length and CRC-32
  wk_top_hq_record_build(int'(kind == RecOtherCode ? !code : code), pid, ndi, k, seq, hq_cb,
                         hq_record);
  spot = SbHeaderBytes + $urandom_range(ncb(k, code) - 1);
  case (kind)
    RecNone:   for (int i = 0; i < record_bytes(k, code); i++) hq_record[i] = 0;
    RecBadCrc: hq_record[spot] = hq_record[spot] ^ 8'(1 << $urandom_range(7));
    RecWrongK: begin
      hq_record[6] = 8'(k == KMax ? k - KStep : k + KStep);
      hq_record[7] = 8'((k == KMax ? k - KStep : k + KStep) >> 8);
      record_recrc(k, code);
    end
    RecBadMagic: begin
      hq_record[3] = 8'h32;
      record_recrc(k, code);
    end
    RecCodeFlag: begin
      hq_record[5] = hq_record[5] ^ 8'h02;
      record_recrc(k, code);
    end
    default:   ;
  endcase
  record_out(pkt);
  if (kind == RecOtherCode) begin
    addr_t addr = sb_addr(pkt.pid);
    for (int i = 0; i < record_bytes(k, !code); i++)
    mem_write_byte(addr + addr_t'(i), hq_record[i]);
  end
endfunction

// Spoils the model's copy of a record the way an interrupted write-back does: the header
// stays and a payload byte changes, so the CRC-32 no longer matches
function void expect_torn(wk_top_packet pkt);
  int spot = SbHeaderBytes + 3;
  if (pkt.record.size() > spot) pkt.record[spot] = pkt.record[spot] ^ 8'h01;
endfunction

// Decode of hq_cb in the model, as the job's expected record and output
function void expect_decode(wk_top_job job);
  int index = job.k / KStep - 1;
  int half_iters;
  int crc_pass;
  int crc_rem;
  int conflict;
  int rc;
  int p;
  int q[4];
  if (job.log_map) begin
    expect_mode_decode(job);
    return;
  end
  table_entry(job.code, index, p, q);
  rc = wk_top_hq_decode(
      int'(job.code),
      job.k,
      nwin,
      p,
      q[0],
      q[1],
      q[2],
      q[3],
      job.max_iter,
      int'(job.early_term),
      hq_cb,
      hq_decoded,
      half_iters,
      crc_pass,
      crc_rem,
      conflict
  );
  check(rc >= 0, $sformatf("model refused %s", job.name()));
  job.expect_out = new[job.out_bytes];
  foreach (job.expect_out[i]) job.expect_out[i] = hq_decoded[i];
  job.half_iters = 8'(half_iters);
  job.crc_rem = 24'(crc_rem);
  job.status = crc_pass != 0 ? StatusOk : StatusCrcFail;
  job.flags = '0;
  job.flags[FlagCrcPass] = crc_pass != 0;
  job.flags[FlagIlConflict] = conflict != 0;
  job.detail = FieldNone;
  job.check_output = 1'b1;
  allow(job.out_addr, job.out_bytes);
endfunction

// Model decode of hq_cb in the job's own mode, as its expected record and output
function void expect_mode_decode(wk_top_job job);
  int index = job.k / KStep - 1;
  int half_iters;
  int crc_pass;
  int crc_rem;
  int conflict;
  int rc;
  int p;
  int q[4];
  table_entry(job.code, index, p, q);
  rc = wk_model_dpi_pkg::wk_dpi_decode_mode(
      int'(job.code),
      int'(job.log_map),
      job.k,
      nwin,
      p,
      q[0],
      q[1],
      q[2],
      q[3],
      job.max_iter,
      int'(job.early_term),
      hq_cb,
      hq_decoded,
      half_iters,
      crc_pass,
      crc_rem,
      conflict
  );
  check(rc >= 0, $sformatf("model refused %s", job.name()));
  job.expect_out = new[job.out_bytes];
  foreach (job.expect_out[i]) job.expect_out[i] = hq_decoded[i];
  job.half_iters = 8'(half_iters);
  job.crc_rem = 24'(crc_rem);
  job.status = crc_pass != 0 ? StatusOk : StatusCrcFail;
  job.flags = '0;
  job.flags[FlagCrcPass] = crc_pass != 0;
  job.flags[FlagIlConflict] = conflict != 0;
  job.detail = FieldNone;
  job.check_output = 1'b1;
  allow(job.out_addr, job.out_bytes);
endfunction

// A decode job of one redundancy version of a packet. The model combines the burst with the
// record the job will find, decodes, and on a failed decode with HARQ set builds the record
// that the job writes back, which the packet then expects in memory. The mode is drawn from
// lm_pct unless given, and the burst scale follows the mode unless given.
function wk_top_job harq_job(int q, wk_top_packet pkt, int rv, int e, int max_iter, bit early_term,
                             bit combine, bit harq, real snr, channel_e channel = ChanAwgn,
                             int seed = -1, int misalign = 0, int mode = -1, real scale = 0.0);
  wk_top_job job = new_job(q, pkt.k, e, rv, max_iter, early_term, misalign);
  int discarded;
  job.log_map = job_mode(mode);
  if (scale == 0.0) scale = job.log_map ? LlrScaleLogMap : LlrScaleMaxLog;
  job.code = pkt.code;
  job.pid = pkt.pid;
  job.ndi = pkt.ndi;
  job.seq = pkt.seq;
  job.combine = combine;
  job.harq = harq;
  packet_burst(pkt, rv, e, snr, channel, seed < 0 ? int'($urandom()) : seed, scale);
  for (int i = 0; i < e; i++) mem_write_byte(job.in_addr + addr_t'(i), 8'(hq_llr[i]));
  record_in(pkt);
  discarded = wk_top_hq_record_load(
      int'(pkt.code),
      pkt.k,
      rv,
      e,
      hq_llr,
      int'(combine),
      hq_record,
      int'(pkt.pid),
      int'(pkt.ndi),
      int'(pkt.seq),
      hq_cb
  );
  expect_decode(job);
  job.flags[FlagSbDiscarded] = discarded != 0;
  job.rec_addr = sb_addr(pkt.pid);
  job.rec_bytes = record_bytes(pkt.k, pkt.code);
  job.rec_check = 1'b1;
  job.packet = pkt;
  job.rec_written = harq && !job.flags[FlagCrcPass];
  if (job.rec_written) begin
    wk_top_hq_record_build(int'(pkt.code), int'(pkt.pid), int'(pkt.ndi), pkt.k, int'(pkt.seq),
                           hq_cb, hq_record);
    job.expect_rec = new[job.rec_bytes];
    foreach (job.expect_rec[i]) job.expect_rec[i] = hq_record[i];
    pkt.record = job.expect_rec;
  end
  se_attach(job, 1'b1);
  return job;
endfunction

// A job that stops in a record phase. After a decode we leave SB_DISCARDED and WRITES_PENDING
// unchecked, because the record of a stopped job need not carry them.
function void expect_record_fault(wk_top_job job, logic [7:0] status, logic [7:0] detail,
                                  bit decoded);
  expect_fault(job, status, detail, decoded);
  job.rec_written = 1'b0;
  if (decoded) begin
    job.flag_mask = job.flag_mask & ~8'(1 << FlagSbDiscarded) & ~8'(1 << FlagWritesPending);
  end
endfunction

// Scoreboard: the record of a finished job, byte for byte from the header write's snapshot
function void check_harq_record(wk_top_job job);
  int region = rec_region(job.rec_addr);
  longint unsigned start = job.posted_cycle;
  longint unsigned stop = record_cycle(job.queue, job.index);
  longint unsigned llr_first = 0;
  longint unsigned llr_last = 0;
  wk_top_snap found[$];
  int bad = 0;
  if (stop == 0) stop = cycle;
  foreach (ar_events[i]) begin
    if (ar_events[i].cycle >= job.posted_cycle && burst_touches(
            ar_events[i].addr, ar_events[i].len, job.in_addr, job.in_addr + addr_t'(job.e)
        )) begin
      if (llr_first == 0) llr_first = ar_events[i].cycle;
      llr_last = ar_events[i].cycle;
    end
  end
  // Older jobs of the process have written back before this job reads its burst
  if (llr_first != 0) start = llr_first;
  foreach (snaps[i]) begin
    if (snaps[i].region == region && !snaps[i].taken && snaps[i].cycle >= start &&
        snaps[i].cycle <= stop)
      found.push_back(snaps[i]);
  end
  if (!job.combine && llr_first != 0) begin
    int reads = 0;
    foreach (ar_events[i]) begin
      if (ar_events[i].cycle >= llr_first && ar_events[i].cycle <= llr_last && burst_touches(
              ar_events[i].addr,
              ar_events[i].len,
              job.rec_addr,
              job.rec_addr + addr_t'(job.rec_bytes)
          ))
        reads++;
    end
    check(reads == 0, $sformatf("%s: COMBINE clear, but %0d record reads", job.name(), reads));
  end
  if (!job.rec_written) begin
    check(found.size() == 0, $sformatf(
          "%s: record header written %0d times, expected no complete write-back",
          job.name(),
          found.size()
          ));
    return;
  end
  check(found.size() == 1, $sformatf(
        "%s: record header written %0d times, expected one write-back", job.name(), found.size()));
  if (found.size() == 0) return;
  found[0].taken = 1'b1;
  for (int i = 0; i < job.rec_bytes; i++) begin
    logic [7:0] seen = i < found[0].bytes.size() ? found[0].bytes[i] : 8'hxx;
    if (seen !== job.expect_rec[i]) begin
      if (bad < 4) begin
        note($sformatf(
             "%s: record byte %0d is %02h, expected %02h", job.name(), i, seen, job.expect_rec[i]));
      end
      bad++;
    end
  end
  check(bad == 0, $sformatf(
        "%s: %0d of %0d record bytes differ from the model's write-back",
        job.name(),
        bad,
        job.rec_bytes
        ));
endfunction

// Bus history

function longint unsigned first_read(addr_t lo, addr_t hi, longint unsigned since);
  foreach (ar_events[i]) begin
    if (ar_events[i].cycle >= since && burst_touches(ar_events[i].addr, ar_events[i].len, lo, hi))
      return ar_events[i].cycle;
  end
  return 0;
endfunction

function longint unsigned last_write(addr_t lo, addr_t hi, longint unsigned limit);
  longint unsigned found = 0;
  foreach (b_events[i]) begin
    if (b_events[i].cycle < limit && burst_touches(b_events[i].addr, b_events[i].len, lo, hi))
      found = b_events[i].cycle;
  end
  return found;
endfunction

function longint unsigned fetch_cycle(wk_top_job job);
  addr_t addr = dq_base[job.queue] + addr_t'(job.index * DescBytes);
  longint unsigned found = 0;
  foreach (ar_events[i])
  if (ar_events[i].addr == addr && ar_events[i].cycle >= job.posted_cycle)
    return ar_events[i].cycle;
  return found;
endfunction

// Bursts of a read of bytes at addr, in 128-byte pieces
function int bursts_of(addr_t addr, int bytes);
  return int'(((addr + addr_t'(bytes) + addr_t'(BurstBytes - 1)) >> 7) - (addr >> 7));
endfunction

// The younger job of a process must not read before the older one has finished
function void check_after(wk_top_job older, wk_top_job younger, string what);
  longint unsigned younger_read = first_read(
      younger.in_addr, younger.in_addr + addr_t'(younger.e), younger.posted_cycle
  );
  longint unsigned older_end = record_cycle(older.queue, older.index);
  longint unsigned older_load = 0;
  longint unsigned record_read;
  longint unsigned older_write = last_write(
      older.out_addr, older.out_addr + addr_t'(older.out_bytes), older_end
  );
  if (older.rec_written) begin
    longint unsigned header = last_write(older.rec_addr, older.rec_addr + SbHeaderBytes, older_end);
    if (header > older_write) older_write = header;
  end
  // Record reads of the older job end with its own walk
  foreach (ar_events[i]) begin
    if (ar_events[i].cycle < older_end && burst_touches(
            ar_events[i].addr, ar_events[i].len, older.in_addr, older.in_addr + addr_t'(older.e)
        ))
      older_load = ar_events[i].cycle;
  end
  record_read =
      first_read(younger.rec_addr, younger.rec_addr + addr_t'(younger.rec_bytes), older_load + 1);
  if (younger.combine && record_read != 0 && record_read < younger_read) younger_read = record_read;
  check(older_write != 0 && younger_read > older_write, $sformatf(
        "%s: %s reads from %0d, %s wrote last at %0d",
        what,
        younger.name(),
        younger_read,
        older.name(),
        older_write
        ));
endfunction

// Queue reset that waits for RESET_DONE and enables the queue again
task harq_queue_reset(input int q, input longint unsigned released, input string what);
  longint unsigned start;
  longint unsigned seen;
  string label = {what, ": queue reset done"};
  queue_polled[q] = 1'b0;
  reg_write(qreg(q, QrCtrl), 32'h3);
  start = lite.aw_cycle;
  wait_bits(qreg(q, QrStatus), 32'hC, 32'h4, 40_000, label, seen);
  note($sformatf("%s: queue %0d reset took %0d cycles", what, q, seen - start));
  if (released < start) released = start;
  check(
      seen <= released + FaultBound, $sformatf(
      "%s: RESET_DONE at %0d, reset at %0d, last held response at %0d", what, seen, start, released
      ));
  check(records_written_since(q, start) == 0, $sformatf(
        "%s: %0d records of queue %0d written after its reset",
        what,
        records_written_since(
            q, start
        ),
        q
        ));
  queue_cleared(q);
  reg_write(qreg(q, QrStatus), 32'h4);
  reg_write(qreg(q, QrIntCause), 32'hF);
  reg_write(qreg(q, QrCtrl), 32'h1);
  queue_polled[q] = 1'b1;
endtask

task wait_fired(input wk_top_fault fault, input int limit, input string what);
  longint unsigned start = cycle;
  while (!fault.fired && cycle - start < limit) @(posedge vif.clk);
  check(fault.fired, {what, ": fault never reached the bus"});
endtask

// Es/N0 for an Eb/N0 of -3 dB, which fails, and of +3 dB, which decodes
function real snr_fail(int k, int e);
  return snr_for(k, e, -3.0);
endfunction

function real snr_pass(int k, int e);
  return snr_for(k, e, 3.0);
endfunction

// Incremental redundancy: rv 0 fails, then rv 2, 1 and 3 are combined until it decodes

function int ir_model_steps(wk_top_packet pkt, int e, real snr, int seed, int max_iter);
  int order[4] = '{0, 2, 1, 3};
  int index = pkt.k / KStep - 1;
  int p;
  int q[4];
  table_entry(pkt.code, index, p, q);
  for (int n = 0; n < 4; n++) begin
    int discarded;
    int half_iters;
    int crc_pass;
    int crc_rem;
    int conflict;
    packet_burst(pkt, order[n], e, snr, ChanAwgn, seed + n);
    discarded = wk_top_hq_record_load(
        int'(pkt.code),
        pkt.k,
        order[n],
        e,
        hq_llr,
        int'(n > 0),
        hq_record,
        int'(pkt.pid),
        int'(pkt.ndi),
        int'(pkt.seq),
        hq_cb
    );
    void'(wk_top_hq_decode(
        int'(pkt.code),
        pkt.k,
        nwin,
        p,
        q[0],
        q[1],
        q[2],
        q[3],
        max_iter,
        1,
        hq_cb,
        hq_decoded,
        half_iters,
        crc_pass,
        crc_rem,
        conflict
    ));
    if (crc_pass != 0) return n + 1;
    wk_top_hq_record_build(int'(pkt.code), int'(pkt.pid), int'(pkt.ndi), pkt.k, int'(pkt.seq),
                           hq_cb, hq_record);
  end
  return 0;
endfunction

task test_harq_ir();
  int k = 1088;
  int e = e_for_rate(k, 4);
  int order[4] = '{0, 2, 1, 3};
  int seed = 7100;
  int best = 0;
  real snr = 0.0;
  wk_top_packet pkt;
  wk_top_job job;
  bus_setup(30, 10, 5, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 8);
  service_on = 1'b1;

  // The SNR at which the model needs the most versions
  pkt = new_packet(k);
  for (int step = 0; step <= 32 && best < 4; step++) begin
    real margin = -5.0 + 0.25 * real'(step);
    int  steps = ir_model_steps(pkt, e, snr_for(k, e, margin), seed, 8);
    if (steps > best) begin
      best = steps;
      snr  = snr_for(k, e, margin);
    end
  end
  note($sformatf("K=%0d E=%0d decodes after %0d versions at Es/N0 %0.2f dB", k, e, best, snr));
  check(best >= 2, "the model finds an SNR where rv 0 fails and a combination decodes");

  // One job at a time, so every written record is checked before the next is read
  for (int n = 0; n < best; n++) begin
    job = harq_job(0, pkt, order[n], e, 8, 1'b1, n > 0, 1'b1, snr, ChanAwgn, seed + n);
    check(job.status == (n == best - 1 ? StatusOk : StatusCrcFail), $sformatf(
          "rv %0d: model status %0d", order[n], job.status));
    post(job);
    wait_done(100_000);
  end

  // The same at K=256 with rv 3 first, whose burst wraps, at the full rate-1/3 length
  pkt = new_packet(256);
  job = harq_job(0, pkt, 3, 780, 4, 1'b0, 1'b0, 1'b1, snr_fail(256, 780));
  check(job.rec_written, "K=256 rv 3 alone fails in the model");
  post(job);
  wait_done(50_000);
  job = harq_job(0, pkt, 1, 780, 4, 1'b0, 1'b1, 1'b1, snr_fail(256, 780));
  post(job);
  wait_done(50_000);
endtask

// Corner cases: refused records, a combined wrapped burst, no write-back after a pass

task test_harq_corner();
  rec_kind_e kinds[8] = '{
      RecWrongPid,
      RecBadCrc,
      RecStale,
      RecWrongK,
      RecWrongNdi,
      RecBadMagic,
      RecNone,
      RecValid
  };
  wk_top_packet pkt;
  wk_top_job job;
  int k;
  int e;
  bus_setup(20, 10, 5, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 16);
  queue_setup(1, 16);
  service_on = 1'b1;

  // Every refusal: once with a failing decode that writes back the burst alone, once passing
  foreach (kinds[i]) begin
    for (int pass = 0; pass < 2; pass++) begin
      k   = i % 2 == 0 ? 320 : 1088;
      e   = e_for_rate(k, 1);
      pkt = new_packet(k);
      preset_record(pkt, kinds[i], snr_fail(k, 3 * k + 12));
      job = harq_job(pass, pkt, 2, e, 6, 1'b1, 1'b1, 1'b1,
                     pass != 0 ? snr_pass(k, e) : snr_fail(k, e));
      check(job.flags[FlagSbDiscarded] == (kinds[i] != RecValid), $sformatf(
            "record kind %0d: model flag %0b", kinds[i], job.flags[FlagSbDiscarded]));
      post(job);
    end
  end

  // An rv whose start wraps, combined with a stored record
  k   = 1088;
  pkt = new_packet(k);
  preset_record(pkt, RecValid, snr_fail(k, e_for_rate(k, 4)), e_for_rate(k, 4));
  job = harq_job(1, pkt, 3, e_for_rate(k, 1), 6, 1'b1, 1'b1, 1'b1, snr_for(k, 2 * k, 0.0));
  check(!job.flags[FlagSbDiscarded] && 3 * ((3 * k + 12) / 4) + job.e > 3 * k + 12,
        "rv 3 burst wraps and is combined in the model");
  post(job);

  // HARQ without COMBINE writes back the burst alone, COMBINE without HARQ never writes
  pkt = new_packet(320);
  preset_record(pkt, RecValid, snr_fail(320, 972));
  post(harq_job(0, pkt, 1, 2 * 320, 4, 1'b0, 1'b0, 1'b1, snr_fail(320, 640)));
  pkt = new_packet(320);
  preset_record(pkt, RecValid, snr_fail(320, 972));
  post(harq_job(1, pkt, 1, 2 * 320, 4, 1'b0, 1'b1, 1'b0, snr_fail(320, 640)));

  // The largest and the smallest record, with an unaligned burst
  pkt = new_packet(8192);
  preset_record(pkt, RecValid, snr_fail(8192, 3 * 8192 + 12));
  post(harq_job(
       0, pkt, 2, e_for_rate(8192, 2), 3, 1'b0, 1'b1, 1'b1, snr_fail(8192, 12288), ChanAwgn, -1, 13
       ));
  pkt = new_packet(256);
  preset_record(pkt, RecValid, snr_fail(256, 780));
  post(harq_job(
       1, pkt, 1, e_for_rate(256, 4), 4, 1'b0, 1'b1, 1'b1, snr_fail(256, 308), ChanAwgn, -1, 31));
  wait_done(400_000);

  // Another base and a wide stride, both with bits 4:0 set, which the block ignores
  sb_setup(48'h0000_5000_001F, 32'h0010_001F);
  for (int n = 0; n < 2; n++) begin
    pkt = new_packet(1088, n == 0 ? 255 : 1);
    preset_record(pkt, RecValid, snr_fail(1088, 3276));
    post(harq_job(n, pkt, 2, 2 * 1088, 4, 1'b1, 1'b1, 1'b1, snr_fail(1088, 2176)));
  end
  wait_done(100_000);
endtask

// Records torn by a write error and by a queue reset in mid write-back, refused next time

task test_harq_torn(input bit code = 1'b0);
  int k = 1088;
  int e = 2 * k;
  wk_top_packet torn_error;
  wk_top_packet torn_reset;
  wk_top_job writer;
  wk_top_job reader;
  wk_top_job victim;
  wk_top_job late_reader;
  wk_top_fault fault;
  wk_top_fault hold;
  addr_t rec;
  bus_setup(20, 5, 5, 2);
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;

  // SLVERR on the second payload burst of the write-back, with the next job of the process
  // right behind it on the same queue
  torn_error = new_packet(k, -1, code);
  preset_record(torn_error, RecValid, snr_fail(k, ncb(k, code)));
  writer = harq_job(0, torn_error, 2, e, 4, 1'b0, 1'b1, 1'b1, snr_fail(k, e));
  check(writer.rec_written, "write-back job fails its decode in the model");
  expect_record_fault(writer, StatusDmaWriteError, PhaseRecordWrite, 1'b1);
  rec = sb_addr(torn_error.pid);
  fault =
      add_fault(1'b1, rec + SbHeaderBytes, rec + addr_t'(record_bytes(k, code)), 2, AxiRespSlvErr);
  expect_torn(torn_error);
  reader = harq_job(0, torn_error, 1, e, 4, 1'b0, 1'b1, 1'b0, snr_pass(k, e));
  check(reader.flags[FlagSbDiscarded], "torn record refused in the model");
  post(writer);
  post(reader);
  wait_done(100_000);
  check_bound(writer, fault.fire_cycle);
  check(record_state(torn_error) == wk_model_dpi_pkg::RecordCrc,
        "record torn by the write error fails its CRC-32 in memory");

  // Queue reset while a payload response of the write-back is held. The next job of the
  // process, on another queue, must wait for the response and then refuse the record.
  torn_reset = new_packet(k, -1, code);
  preset_record(torn_reset, RecValid, snr_fail(k, ncb(k, code)));
  victim = harq_job(2, torn_reset, 2, e, 4, 1'b0, 1'b1, 1'b1, snr_fail(k, e));
  check(victim.rec_written, "reset victim fails its decode in the model");
  rec = sb_addr(torn_reset.pid);
  hold = add_fault(1'b1, rec + SbHeaderBytes, rec + addr_t'(record_bytes(k, code)), 2, AxiRespOkay,
                   HoldLong);
  expect_torn(torn_reset);
  late_reader = harq_job(3, torn_reset, 3, e, 4, 1'b0, 1'b1, 1'b0, snr_pass(k, e));
  post(victim);
  wait_fired(hold, 100_000, "held write-back response");
  post(late_reader);
  repeat (20) @(posedge vif.clk);
  harq_queue_reset(2, hold.release_cycle, "reset in mid write-back");
  wait_done(100_000);
  check(first_read(rec, rec + addr_t'(record_bytes(k, code)), hold.fire_cycle) > hold.release_cycle,
        $sformatf("record read again only after the held response at %0d", hold.release_cycle));
  check(record_state(torn_reset) == wk_model_dpi_pkg::RecordCrc,
        "record torn by the queue reset fails its CRC-32 in memory");
endtask

// Second review, case 1: a stale record of an older packet with the same PID, K and NDI

task test_harq_seq();
  int k = 1088;
  int e = e_for_rate(k, 3);
  wk_top_packet old_packet;
  wk_top_packet fresh;
  wk_top_job job;
  wk_top_fault fault;
  bus_setup(20, 5, 5, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 8);
  service_on = 1'b1;

  // The old packet fails and leaves its record
  old_packet = new_packet(k);
  job = harq_job(0, old_packet, 0, e, 4, 1'b1, 1'b0, 1'b1, snr_fail(k, e));
  check(job.rec_written, "old packet fails in the model");
  post(job);

  // The new packet's first job stops on an LLR read error, so nothing is written back
  fresh = next_packet(old_packet);
  job   = harq_job(0, fresh, 0, e, 4, 1'b1, 1'b0, 1'b1, snr_fail(k, e));
  expect_fault(job, StatusDmaReadError, PhaseLlrRead, 1'b0);
  job.rec_written = 1'b0;
  fresh.record = old_packet.record;
  fault = add_fault(1'b0, job.in_addr, job.in_addr + addr_t'(job.e), 1, AxiRespSlvErr);
  post(job);

  // Its retransmission must not combine with the old packet's record
  job = harq_job(0, fresh, 2, e, 4, 1'b1, 1'b1, 1'b1, snr_fail(k, e));
  check(job.flags[FlagSbDiscarded], "stale SEQ refused in the model");
  post(job);
  job = harq_job(0, fresh, 1, e, 4, 1'b1, 1'b1, 1'b1, snr_for(k, e, 1.0));
  check(!job.flags[FlagSbDiscarded], "the new packet's own record combines in the model");
  post(job);
  wait_done(100_000);
endtask

// Two jobs of one process back to back, on one queue and on two, with COMBINE and HARQ set or
// with both clear

task test_harq_back_to_back(input bit with_harq);
  int k = 1088;
  int e = e_for_rate(k, 4);
  wk_top_packet pkt;
  wk_top_job older;
  wk_top_job younger;
  longint unsigned seen;
  bus_setup(20, 5, 5, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 8);
  queue_setup(1, 8);
  service_on = 1'b1;

  // With HARQ both jobs use the record; without, at most one of them does
  for (int variant = 0; variant < (with_harq ? 2 : 4); variant++) begin
    bit two_queues = variant == 1;
    bit older_flags = with_harq || variant == 2;
    bit younger_flags = with_harq || variant == 3;
    string what = $sformatf(
        "%s, %s",
        two_queues ? "two queues" : "one queue",
        with_harq ? "HARQ" :
        variant == 2 ? "older job with HARQ" : variant == 3 ? "younger job with HARQ" : "no HARQ"
    );
    pkt = new_packet(k);
    older = harq_job(0, pkt, 0, e, 6, 1'b1, 1'b0, older_flags, snr_fail(k, e));
    younger = harq_job(two_queues ? 1 : 0, pkt, 2, e, 6, 1'b1, younger_flags, younger_flags,
                       snr_for(k, e, 0.0));
    if (older_flags) check(older.rec_written, {what, ": older job fails in the model"});
    post(older);
    // Fetch order decides, so the younger job is posted once the older one is fetched
    if (two_queues) begin
      string label = {what, ": older job fetched"};
      wait_bits(qreg(0, QrDqHead), 32'hFFF, 32'(dq_tail[0]), 20_000, label, seen);
    end
    post(younger);
    wait_done(100_000);
    if (older_flags && younger_flags) check_after(older, younger, what);
    else check_overlap(older, younger, what);
  end
endtask

// A job with neither COMBINE nor HARQ neither waits nor holds others back, so the younger job
// loads while the older one still decodes
function void check_overlap(wk_top_job older, wk_top_job younger, string what);
  longint unsigned younger_read = first_read(
      younger.in_addr, younger.in_addr + addr_t'(younger.e), younger.posted_cycle
  );
  longint unsigned older_end = record_cycle(older.queue, older.index);
  longint unsigned older_write = last_write(
      older.out_addr, older.out_addr + addr_t'(older.out_bytes), older_end
  );
  check(younger_read != 0 && younger_read < older_write, $sformatf(
        "%s: %s reads from %0d, after %s wrote its output at %0d",
        what,
        younger.name(),
        younger_read,
        older.name(),
        older_write
        ));
endfunction

// Design review DR-3: the younger job of a process must wait while staged, not in the loader,
// so the older job's write-back read-out can use the rate recovery unit

task test_harq_dr3(input bit held_fetch = 1'b0);
  int k = 6144;
  int e = 3 * k + 12;
  int younger_q = held_fetch ? 1 : 0;
  wk_top_packet pkt;
  wk_top_packet other;
  wk_top_job older;
  wk_top_job younger;
  wk_top_job bystander;
  wk_top_fault fetch_hold;
  longint unsigned seen;
  bus_setup(20, 5, 5, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 8);
  queue_setup(1, 8);
  service_on = 1'b1;
  pkt = new_packet(k);
  preset_record(pkt, RecValid, snr_fail(k, e));
  older = harq_job(0, pkt, 2, e, 4, 1'b0, 1'b1, 1'b1, snr_fail(k, e));
  check(older.rec_written, "older job fails in the model");
  younger = harq_job(younger_q, pkt, 1, e, 4, 1'b0, 1'b1, 1'b1, snr_for(k, e, 0.5));

  // With held_fetch the older job's descriptor read is held for three quarters of a window
  // while the younger one, on another queue, is already posted
  if (held_fetch) fetch_hold = hold_next_descriptor(0, WdogLimitReset * 3 / 4);
  post(older);
  post(younger);
  wait_bits(qreg(0, QrDqHead), 32'hFFF, 32'(dq_tail[0]), 20_000, "both jobs fetched", seen);
  if (held_fetch) begin
    wait_bits(qreg(1, QrDqHead), 32'hFFF, 32'(dq_tail[1]), 20_000, "younger job fetched", seen);
    check(fetch_hold.fired && fetch_cycle(younger) > fetch_hold.release_cycle, $sformatf(
          "younger descriptor read at %0d, older one held until %0d",
          fetch_cycle(
              younger
          ),
          fetch_hold.release_cycle
          ));
  end

  // Jobs of other processes behind them may load while the younger one waits
  for (int n = 0; n < 3; n++) begin
    other = new_packet(n == 1 ? 6144 : 1088);
    bystander = harq_job(1, other, n, 2 * other.k, 4, 1'b1, 1'b0, n == 1,
                         snr_for(other.k, 2 * other.k, 1.5));
    post(bystander);
  end
  wait_done(300_000);
  check_after(older, younger, held_fetch ? "HR-3" : "DR-3");
  note($sformatf(
       "%s: older job written at %0d, younger at %0d",
       held_fetch ? "HR-3" : "DR-3",
       record_cycle(
           0, older.index
       ),
       record_cycle(
           younger.queue, younger.index
       )
       ));
endtask

// Errors in every record phase, each within the fault bound, and the next job of the process

task test_harq_errors();
  int k = 1088;
  int e = 2 * k;
  int wdog = WdogLimitReset;
  wk_top_packet pkt[6];
  wk_top_job stopped[6];
  wk_top_fault fault[6];
  wk_top_fault watch[6];
  addr_t rec;
  bus_setup(20, 5, 5, 2);
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 16, 32'h100, 1, 0, 32'h0);
  service_on = 1'b1;
  reg_write(RegWdogLimit, wdog);
  foreach (pkt[i]) begin
    pkt[i] = new_packet(k);
    preset_record(pkt[i], RecValid, snr_fail(k, 3 * k + 12));
  end

  // Queue 0: SLVERR on the header read, after which the next job combines with the record
  rec = sb_addr(pkt[0].pid);
  stopped[0] = harq_job(0, pkt[0], 2, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
  expect_record_fault(stopped[0], StatusDmaReadError, PhaseRecordRead, 1'b0);
  fault[0] = add_fault(1'b0, rec, rec + SbHeaderBytes, 1, AxiRespSlvErr);
  post(stopped[0]);
  post(harq_job(0, pkt[0], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));

  // Queue 1: DECERR on the third burst of the record read, in the combining walk
  rec = sb_addr(pkt[1].pid);
  stopped[1] = harq_job(1, pkt[1], 2, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
  expect_record_fault(stopped[1], StatusDmaReadError, PhaseRecordRead, 1'b0);
  fault[1] = add_fault(1'b0, rec, rec + addr_t'(record_bytes(k)), 3, AxiRespDecErr);
  post(stopped[1]);
  post(harq_job(1, pkt[1], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));

  // Queue 2: SLVERR on the second payload write of the write-back, then a refused record. The
  // first burst has landed by then, so the record is torn.
  rec = sb_addr(pkt[2].pid);
  stopped[2] = harq_job(2, pkt[2], 2, e, 4, 1'b0, 1'b1, 1'b1, snr_fail(k, e));
  check(stopped[2].rec_written, "payload write error job fails in the model");
  expect_record_fault(stopped[2], StatusDmaWriteError, PhaseRecordWrite, 1'b1);
  fault[2] = add_fault(1'b1, rec + SbHeaderBytes, rec + addr_t'(record_bytes(k)), 2, AxiRespSlvErr);
  expect_torn(pkt[2]);
  post(stopped[2]);
  post(harq_job(2, pkt[2], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));

  // Queue 3: DECERR on the header write, after every payload byte has landed
  rec = sb_addr(pkt[3].pid);
  stopped[3] = harq_job(3, pkt[3], 2, e, 4, 1'b0, 1'b1, 1'b1, snr_fail(k, e));
  check(stopped[3].rec_written, "header write error job fails in the model");
  expect_record_fault(stopped[3], StatusDmaWriteError, PhaseRecordWrite, 1'b1);
  fault[3] = add_fault(1'b1, rec, rec + SbHeaderBytes, 1, AxiRespDecErr);
  expect_torn(pkt[3]);
  post(stopped[3]);
  post(harq_job(3, pkt[3], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));
  wait_done(200_000);
  for (int i = 0; i < 4; i++) begin
    check(fault[i].fired, $sformatf("%s: fault never reached the bus", stopped[i].name()));
    check_bound(stopped[i], fault[i].fire_cycle);
  end
  check(record_state(pkt[2]) == wk_model_dpi_pkg::RecordCrc,
        "record cut by a payload write error fails its CRC-32 in memory");
  check(record_state(pkt[3]) == wk_model_dpi_pkg::RecordCrc,
        "record whose header write failed fails its CRC-32 in memory");

  // Queue 0: the header read held past the watchdog
  rec = sb_addr(pkt[4].pid);
  stopped[4] = harq_job(0, pkt[4], 2, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
  expect_record_fault(stopped[4], StatusTimeout, PhaseRecordRead, 1'b0);
  fault[4] = add_fault(1'b0, rec, rec + addr_t'(record_bytes(k)), 1, AxiRespOkay, 3 * wdog);
  watch[4] = add_fault(1'b0, stopped[4].in_addr, stopped[4].in_addr + addr_t'(e), -1, AxiRespOkay);
  post(stopped[4]);
  post(harq_job(0, pkt[4], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));

  // Queue 1: a payload write response held past the watchdog. The next job of the process,
  // on queue 2, waits for the response and refuses the torn record.
  rec = sb_addr(pkt[5].pid);
  stopped[5] = harq_job(1, pkt[5], 2, e, 4, 1'b0, 1'b1, 1'b1, snr_fail(k, e));
  check(stopped[5].rec_written, "held write-back job fails in the model");
  expect_record_fault(stopped[5], StatusTimeout, PhaseRecordWrite, 1'b1);
  fault[5] = add_fault(1'b1, rec, rec + addr_t'(record_bytes(k)), 2, AxiRespOkay, 3 * wdog);
  expect_torn(pkt[5]);
  post(stopped[5]);
  post(harq_job(2, pkt[5], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));
  wait_done(200_000);
  wait_released();
  for (int i = 4; i < 6; i++) begin
    longint unsigned written = record_cycle(stopped[i].queue, stopped[i].index);
    longint unsigned last = fault[i].last_beat_before(written);
    if (watch[i] != null && watch[i].last_beat_before(written) > last)
      last = watch[i].last_beat_before(written);
    check(fault[i].fired && last != 0 && written >= last + longint'(wdog), $sformatf(
          "%s: TIMEOUT record at %0d, last beat at %0d", stopped[i].name(), written, last));
    check_bound(stopped[i], last + longint'(wdog));
  end
  check(record_state(pkt[5]) == wk_model_dpi_pkg::RecordCrc,
        "record of the timed-out write-back fails its CRC-32 in memory");

  // Queue 3: SLVERR on the decoded output of a K=6144 job while its write-back runs. The
  // write-back stops without its header, and the next job finds whatever part of it landed.
  pkt[0] = new_packet(6144);
  preset_record(pkt[0], RecValid, snr_fail(6144, 3 * 6144 + 12));
  stopped[0] = harq_job(3, pkt[0], 2, 2 * 6144, 2, 1'b0, 1'b1, 1'b1, snr_fail(6144, 2 * 6144));
  check(stopped[0].rec_written, "output error job fails in the model");
  expect_record_fault(stopped[0], StatusDmaWriteError, PhaseOutputWrite, 1'b1);
  fault[0] = add_fault(
      1'b1,
      stopped[0].out_addr,
      stopped[0].out_addr + addr_t'(stopped[0].out_bytes),
      1,
      AxiRespSlvErr
  );
  post(stopped[0]);
  wait_done(100_000);
  check(fault[0].fired, $sformatf("%s: fault never reached the bus", stopped[0].name()));
  check_bound(stopped[0], fault[0].fire_cycle);
  pkt[0].record.delete();
  post(harq_job(3, pkt[0], 1, 2 * 6144, 2, 1'b0, 1'b1, 1'b0, snr_pass(6144, 2 * 6144)));
  wait_done(100_000);
endtask

// Queue reset in the record read, the combining walk and the repeated walk, and a global
// reset in mid write-back

task test_harq_resets(input bit code = 1'b0);
  int k = 1088;
  int e = 2 * k;
  wk_top_packet pkt;
  wk_top_job victim;
  wk_top_fault hold;
  addr_t rec;
  string what;
  bus_setup(20, 0, 0, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 8);
  queue_setup(1, 8);
  service_on = 1'b1;

  for (int phase = 0; phase < 3; phase++) begin
    pkt = new_packet(k, -1, code);
    preset_record(pkt, phase == 2 ? RecBadCrc : RecValid, snr_fail(k, ncb(k, code)));
    rec = sb_addr(pkt.pid);
    hq_kept = pkt.record;
    victim = harq_job(0, pkt, 2, e, 4, 1'b1, 1'b1, 1'b1, snr_fail(k, e));
    pkt.record = hq_kept;
    what = phase == 0 ? "reset in the record read" : phase == 1 ?
        "reset in the combining walk" : "reset in the repeated walk";
    case (phase)
      0: hold = add_fault(1'b0, rec, rec + SbHeaderBytes, 1, AxiRespOkay, 1500);
      1: hold = add_fault(1'b0, victim.in_addr, victim.in_addr + addr_t'(e), 3, AxiRespOkay, 1500);
      default:
      hold = add_fault(
          1'b0,
          victim.in_addr,
          victim.in_addr + addr_t'(e),
          bursts_of(
              victim.in_addr, e
          ) + 3,
          AxiRespOkay,
          1500
      );
    endcase
    post(victim);
    wait_fired(hold, 50_000, what);
    harq_queue_reset(0, hold.release_cycle, what);

    // The record is untouched, so the next job of the process finds it as it was
    post(harq_job(1, pkt, 1, e, 4, 1'b1, 1'b1, 1'b0, snr_for(k, e, 1.0)));
    wait_done(100_000);
    wait_released();
  end

  // Global reset while a payload write response of a write-back is held
  pkt = new_packet(k, -1, code);
  preset_record(pkt, RecValid, snr_fail(k, ncb(k, code)));
  rec = sb_addr(pkt.pid);
  victim = harq_job(0, pkt, 2, e, 4, 1'b0, 1'b1, 1'b1, snr_fail(k, e));
  check(victim.rec_written, "global reset victim fails its decode in the model");
  hold = add_fault(1'b1, rec + SbHeaderBytes, rec + addr_t'(record_bytes(k, code)), 2, AxiRespOkay,
                   HoldLong);
  post(victim);
  wait_fired(hold, 100_000, "held write-back response");
  service_stop();
  for (int q = 0; q < NumQueues; q++) begin
    queue_cleared(q);
    queue_polled[q] = 1'b0;
  end
  vif.rst_n <= 1'b0;
  repeat (10) @(posedge vif.clk);
  vif.rst_n <= 1'b1;
  @(posedge vif.clk);
  b_events.delete();
  for (int q = 0; q < NumQueues; q++) consumed[q] = 0;
  block_enable();
  sb_setup();
  queue_setup(1, 8);
  service_on = 1'b1;

  // Memory now holds the old header over a partly new payload
  pkt.record.delete();
  check(record_state(pkt) == wk_model_dpi_pkg::RecordCrc,
        "record cut by the global reset fails its CRC-32 in memory");
  victim = harq_job(1, pkt, 1, e, 4, 1'b1, 1'b1, 1'b1, snr_for(k, e, 1.0));
  check(victim.flags[FlagSbDiscarded], "torn record refused in the model");
  post(victim);
  wait_done(100_000);
endtask

// The repeated walk after a CRC-32 mismatch at K=8192, against the fault bound

task test_harq_walk();
  int k = 8192;
  int e = 3 * k + 12;
  wk_top_packet pkt;
  wk_top_job job[3];
  longint unsigned took[3];
  string what[3] = '{"accepted", "CRC-32 mismatch", "header refused"};
  bus_setup(20, 0, 0, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 8);
  service_on = 1'b1;
  pkt = new_packet(k);
  for (int n = 0; n < 3; n++) begin
    preset_record(pkt, n == 0 ? RecValid : n == 1 ? RecBadCrc : RecStale, snr_fail(k, e));
    job[n] = harq_job(0, pkt, 2, e, 1, 1'b0, 1'b1, 1'b0, snr_fail(k, e));
    check(job[n].flags[FlagSbDiscarded] == (n != 0), $sformatf("%s in the model", what[n]));
    post(job[n]);
    wait_done(100_000);
    took[n] = record_cycle(0, job[n].index) - fetch_cycle(job[n]);
    note($sformatf(
         "K=%0d, %s: %0d cycles from the descriptor read to the record", k, what[n], took[n]));
  end
  for (int n = 1; n < 3; n++) begin
    longint signed added = longint'(took[n]) - longint'(took[0]);
    $display("perf K=%0d %s: %0d cycles added to the job (bound %0d)", k, what[n], added,
             FaultBound);
    check(added <= FaultBound, $sformatf(
          "K=%0d %s adds %0d cycles, over %0d", k, what[n], added, FaultBound));
  end
endtask

// Throughput with COMBINE on every job and a write-back after every job

task test_perf_harq(input int k, input int count, input real target);
  int e = 3 * k + 12;
  wk_top_job jobs[$];
  longint unsigned first;
  longint unsigned last;
  real rate;
  bus_setup(80, 0, 0, 0);
  poll_gap = 64;
  block_enable();
  sb_setup();
  queue_setup(0, 32);
  service_on = 1'b1;

  // Every process holds rv 0 of its packet; rv 2 at an Eb/N0 of -4 dB, twice combined, still
  // fails, which the model confirms job by job
  for (int n = 0; n < count; n++) begin
    wk_top_packet pkt = new_packet(k);
    wk_top_job job;
    preset_record(pkt, RecValid, snr_for(k, e, -4.0));
    job = harq_job(0, pkt, 2, e, 6, 1'b0, 1'b1, 1'b1, snr_for(k, e, -4.0));
    check(job.rec_written && !job.flags[FlagSbDiscarded], $sformatf(
          "job %0d combines and fails in the model", n));
    jobs.push_back(job);
  end
  foreach (jobs[i]) post(jobs[i]);
  wait_done(longint'(count) * longint'(k) * 6 + 100_000);
  first = record_cycle(0, jobs[1].index);
  last  = record_cycle(0, jobs[count-1].index);
  check(first != 0 && last > first, "records of the throughput run seen");
  if (last > first) begin
    rate = real'(k) * real'(count - 2) / real'(last - first);
    $display("perf K=%0d, write-back: %0.3f decoded bits per clock over %0d jobs (target %0.2f)",
             k, rate, count - 2, target);
    check(rate >= target, $sformatf(
          "K=%0d with COMBINE and write-back: throughput %0.3f below %0.2f", k, rate, target));
  end
endtask

// Random traffic: a HARQ job of a process of its own, with a record of a random kind, or the
// retransmission of the last packet of the queue when that one failed and wrote back. Each
// process stays on one queue, so its jobs are fetched in the order the model saw them.
wk_top_job harq_last[NumQueues];

function wk_top_job random_harq(int q, int k);
  wk_top_packet pkt;
  wk_top_job job;
  int rate = $urandom_range(4);
  int e;
  int roll = $urandom_range(9);
  rec_kind_e kind = roll < 5 ? RecValid : rec_kind_e'(roll - 3);
  real snr;
  if (harq_last[q] != null && harq_last[q].rec_written && harq_last[q].status == StatusCrcFail &&
      $urandom_range(
          1
      ) != 0) begin
    pkt = harq_last[q].packet;
    e = e_for_rate(pkt.k, rate, pkt.code);
    snr = snr_for(pkt.k, e, -1.0 + real'($urandom_range(40)) / 10.0);
    job = harq_job(
        q,
        pkt,
        (harq_last[q].rv + 2) % 4,
        e,
        $urandom_range(
            1, 6
        ),
        1'($urandom_range(
            1
        )),
        1'b1,
        $urandom_range(
            3
        ) != 0,
        snr,
        ChanAwgn,
        -1,
        $urandom_range(
            63)
    );
  end else begin
    bit code = pick_code(k);
    // A double-binary process sometimes finds a record of the binary code
    if (code && kind == RecWrongNdi && $urandom_range(1) != 0) kind = RecOtherCode;
    pkt = new_packet(k, -1, code);
    e   = e_for_rate(k, rate, code);
    snr = snr_for(k, e, -1.0 + real'($urandom_range(40)) / 10.0);
    preset_record(pkt, kind, snr_for(k, ncb(k, code), -2.0 + real'($urandom_range(30)) / 10.0));
    job = harq_job(
        q,
        pkt,
        $urandom_range(
            3
        ),
        e,
        $urandom_range(
            1, 6
        ),
        1'($urandom_range(
            1
        )),
        $urandom_range(
            3
        ) != 0,
        $urandom_range(
            3
        ) != 0,
        snr,
        ChanAwgn,
        -1,
        $urandom_range(
            63)
    );
  end
  harq_last[q] = job;
  return job;
endfunction

// A record-phase fault for a random HARQ job, or null when the job has no record phase
function wk_top_fault harq_fault(wk_top_job job, logic [1:0] resp);
  if (!job.rec_check || !(job.combine || job.rec_written) || $urandom_range(2) == 0) return null;
  // A rule on the record's addresses would also hit an older job of the same process that has
  // not reached its record yet
  for (int q = 0; q < NumQueues; q++) begin
    foreach (pending[q][i]) begin
      if ((pending[q][i].combine || pending[q][i].harq) && pending[q][i].rec_addr == job.rec_addr)
        return null;
    end
  end
  if (job.combine && (!job.rec_written || $urandom_range(1) != 0)) begin
    expect_record_fault(job, StatusDmaReadError, PhaseRecordRead, 1'b0);
    return add_fault(1'b0, job.rec_addr, job.rec_addr + SbHeaderBytes, 1, resp);
  end
  expect_record_fault(job, StatusDmaWriteError, PhaseRecordWrite, 1'b1);
  return add_fault(
      1'b1, job.rec_addr + SbHeaderBytes, job.rec_addr + addr_t'(job.rec_bytes), 1, resp
  );
endfunction
