// Soft-output export at the top level: exports of both codes and modes, checked byte for byte
// against the model

task run_test_se(input string name, output bit found);
  found = 1'b1;
  case (name)
    "se_decode": test_se_decode();
    "se_stop": test_se_stop();
    "se_saturated": test_se_saturated();
    "se_combine": test_se_combine();
    "se_writeback": test_se_writeback();
    "se_validation": test_se_validation();
    "se_caps": test_se_caps();
    "se_mixed": test_se_mixed();
    "se_random_mixed": begin
      hr_reorder_on();
      lm_pct = 50;
      se_pct = 50;
      test_random();
    end
    default: found = 1'b0;
  endcase
endtask

typedef struct {
  bit code;
  bit log_map;
  int k;
  int e;
  int rv;
  int max_iter;
  bit early_term;
  real margin;
} se_case_t;

task se_setup(input int queues = NumQueues, input int size = 16);
  bus_setup(30, 10, 10, 2);
  block_enable();
  sb_setup();
  for (int q = 0; q < queues; q++) queue_setup(q, size);
  service_on = 1'b1;
endtask

function se_case_t se_case(bit code, bit log_map, int k, int e, int rv, int max_iter,
                           bit early_term, real margin);
  se_case_t c;
  c.code = code;
  c.log_map = log_map;
  c.k = k;
  c.e = e;
  c.rv = rv;
  c.max_iter = max_iter;
  c.early_term = early_term;
  c.margin = margin;
  return c;
endfunction

function bit se_wraps(wk_top_job job);
  int length = ncb(job.k, job.code);
  return job.rv * length / 4 + job.e > length;
endfunction

// Counts of the model's exported bytes at full scale and at zero
function void se_saturation(wk_top_job job, output int full, output int zero);
  full = 0;
  zero = 0;
  foreach (job.expect_soft[j]) begin
    if (job.expect_soft[j] == 8'd31 || job.expect_soft[j] == 8'hE1) full++;
    if (job.expect_soft[j] == 8'd0) zero++;
  end
endfunction

// Reads of a job's burst between its posting and its record, as the least and the most reads
// of one 32-byte line. The lines at the ends and at the split between the two pieces are left
// out, because both pieces may read them.
function void se_burst_reads(wk_top_job job, output int least, output int most);
  addr_t first_line = job.in_addr >> 5;
  addr_t last_line = (job.in_addr + addr_t'(job.e - 1)) >> 5;
  int length = ncb(job.k, job.code);
  int split = length - job.rv * length / 4;
  addr_t split_line = (job.in_addr + addr_t'(split)) >> 5;
  longint unsigned stop = record_cycle(job.queue, job.index);
  int reads[];
  reads = new[int'(last_line - first_line) + 1];
  foreach (ar_events[i]) begin
    if (ar_events[i].cycle < job.posted_cycle || ar_events[i].cycle > stop) continue;
    for (int n = 0; n <= ar_events[i].len; n++) begin
      addr_t line = (ar_events[i].addr >> 5) + addr_t'(n);
      if (line >= first_line && line <= last_line) begin
        int slot = int'(line - first_line);
        reads[slot] = reads[slot] + 1;
      end
    end
  end
  least = -1;
  most = 0;
  foreach (reads[n]) begin
    addr_t line = first_line + addr_t'(n);
    if (line == first_line || line == last_line || line == split_line ||
        line + 1 == split_line)
      continue;
    if (least < 0 || reads[n] < least) least = reads[n];
    if (reads[n] > most) most = reads[n];
  end
endfunction

// Decodes of both codes and modes, several K, every rv, E at Ncb and at ceil(6K/5)

task test_se_decode();
  se_case_t cases[$];
  wk_top_job jobs[$];
  int passes = 0;
  int fails = 0;
  int wrapped = 0;
  se_setup();
  for (int mode = 0; mode < 2; mode++) begin
    cases.push_back(se_case(1'b0, mode, 256, ncb(256), 0, 8, 1'b1, 2.0));
    cases.push_back(se_case(1'b0, mode, 256, 308, 3, 8, 1'b1, 3.0));
    cases.push_back(se_case(1'b0, mode, 1024, ncb(1024), 3, 6, 1'b1, 0.5));
    cases.push_back(se_case(1'b0, mode, 1024, e_for_rate(1024, 4), 2, 6, 1'b0, -2.0));
    cases.push_back(se_case(1'b0, mode, 6144, ncb(6144), 1, 4, 1'b1, 2.0));
    cases.push_back(se_case(1'b0, mode, 6144, e_for_rate(6144, 4), 3, 4, 1'b1, 2.5));
    cases.push_back(se_case(1'b0, mode, 8192, e_for_rate(8192, 4), 2, 3, 1'b1, -3.0));
    cases.push_back(se_case(1'b0, mode, 8192, ncb(8192), 3, 3, 1'b1, 2.0));
    cases.push_back(se_case(1'b1, mode, 1024, ncb(1024, 1'b1), 0, 6, 1'b1, 2.0));
    cases.push_back(se_case(1'b1, mode, 1024, e_for_rate(1024, 4, 1'b1), 3, 6, 1'b1, 3.0));
    cases.push_back(se_case(1'b1, mode, 2048, ncb(2048, 1'b1), 2, 4, 1'b0, -3.0));
    cases.push_back(se_case(1'b1, mode, 6144, e_for_rate(6144, 4, 1'b1), 1, 4, 1'b1, 2.0));
    cases.push_back(se_case(1'b1, mode, 8192, e_for_rate(8192, 4, 1'b1), 3, 3, 1'b1, 2.0));
  end
  foreach (cases[n]) begin
    se_case_t c = cases[n];
    wk_top_job job = export_decode(
        n % NumQueues,
        c.k,
        c.e,
        c.rv,
        c.max_iter,
        c.early_term,
        ChanAwgn,
        snr_for(c.k, c.e, c.margin),
        n % 32,
        c.code,
        c.log_map,
        (7 * n + 1) % 64
    );
    if (job.status == StatusOk) passes++;
    else fails++;
    if (se_wraps(job)) wrapped++;
    post(job);
    jobs.push_back(job);
  end
  // Soft outputs around a 4 KB boundary: starting in its last byte, ending in its first byte,
  // and starting mid-line before it
  begin
    addr_t area = alloc(4 * 8192, 0);
    int offsets[3] = '{4095, 4096 - 1228, 4096 - 45};
    area = ((area >> 12) + 1) << 12;
    foreach (offsets[n]) begin
      wk_top_job job = export_decode(
          n, 1024, 1229, n + 1, 6, 1'b1, ChanAwgn, snr_for(1024, 1229, 2.0), 3 * n, 1'b0, n % 2
      );
      soft_move(job, area + addr_t'(n * 8192 + offsets[n]));
      if (job.status == StatusOk) passes++;
      else fails++;
      if (se_wraps(job)) wrapped++;
      post(job);
      jobs.push_back(job);
    end
  end
  note($sformatf(
       "%0d export jobs, %0d passing and %0d failing in the model, %0d wrapped",
       jobs.size(),
       passes,
       fails,
       wrapped
       ));
  check(passes > 0 && fails > 0, "the model passes some jobs and fails others");
  wait_done(2_000_000);

  // Without COMBINE the read-out reads nothing
  foreach (jobs[n]) begin
    int least;
    int most;
    se_burst_reads(jobs[n], least, most);
    check(least == 1 && most == 1, $sformatf(
          "%s: burst lines read %0d to %0d times, expected once", jobs[n].name(), least, most));
  end
endtask

// Early termination on decoder 1 and on decoder 2, and decodes to the limit (SE-1). Bursts are
// drawn until the model stops each way.

task test_se_stop();
  int max_iter = 6;
  se_setup();
  for (int code = 0; code < 2; code++) begin
    for (int mode = 0; mode < 2; mode++) begin
      // 0 stop on decoder 1, 1 stop on decoder 2, 2 limit with early termination on, 3 limit
      // with it off
      bit found[4] = '{default: 1'b0};
      int k = code != 0 ? 1024 : 1088;
      int e = e_for_rate(k, 2, code);
      for (int attempt = 0; attempt < 400 && !(found[0] && found[1] && found[2]); attempt++) begin
        real margin = -1.5 + real'($urandom_range(50)) / 10.0;
        string stop;
        wk_top_job job = decode_job(
            attempt % NumQueues,
            k,
            e,
            attempt % 4,
            max_iter,
            1'b1,
            ChanAwgn,
            snr_for(k, e, margin),
            attempt % 32,
            code,
            mode
        );
        int half_iters = int'(job.half_iters);
        int kind = half_iters == 2 * max_iter ? 2 : half_iters % 2 == 1 ? 0 : 1;
        if (found[kind]) continue;
        found[kind] = 1'b1;
        se_arm();
        se_attach(job, 1'b0);
        if (kind == 0) stop = "on decoder 1";
        else if (kind == 1) stop = "on decoder 2";
        else stop = "at the limit";
        note($sformatf("%s: model stops %s after %0d half-iterations", job.name(), stop,
                       half_iters));
        post(job);
      end
      post(export_decode(code + 2 * mode, k, e, 1, 2, 1'b0, ChanAwgn, snr_for(k, e, 3.0), 5, code,
                         mode));
      found[3] = 1'b1;
      check(found[0] && found[1] && found[2], $sformatf(
            "%smode %0d: the model gave stops on decoder 1 %0b, decoder 2 %0b, limit %0b",
            code_label(code),
            mode,
            found[0],
            found[1],
            found[2]
            ));
      wait_done(1_000_000);
    end
  end
endtask

// Full-scale and erased bursts, so that exports saturate

task test_se_saturated();
  int full_total = 0;
  se_setup();
  for (int code = 0; code < 2; code++) begin
    for (int mode = 0; mode < 2; mode++) begin
      int k = code != 0 ? 2048 : 1088;
      wk_top_job job;
      int full;
      int zero;
      job = export_decode(0, k, ncb(k, code), 2, 4, 1'b1, ChanSaturated, 0.0, 3, code, mode);
      se_saturation(job, full, zero);
      full_total += full;
      post(job);
      job = export_decode(1, k, e_for_rate(k, 4, code), 3, 4, 1'b0, ChanSaturated, 0.0, 0, code,
                          mode);
      se_saturation(job, full, zero);
      full_total += full;
      post(job);
      job = export_decode(2, k, e_for_rate(k, 2, code), 1, 3, 1'b1, ChanRandom, 0.0, 17, code,
                          mode);
      post(job);
      job = export_decode(3, k, e_for_rate(k, 1, code), 0, 2, 1'b1, ChanZero, 0.0, 9, code, mode);
      se_saturation(job, full, zero);
      note($sformatf("%s: erased burst, %0d of %0d exported bytes zero in the model", job.name(),
                     zero, job.e));
      post(job);
    end
  end
  check(full_total > 0, $sformatf("%0d exported bytes at full scale in the model", full_total));
  wait_done(1_500_000);
endtask

// HARQ job with a burst of the given magnitude on every position, its sign from the code bit
// and wrong for wrong_pct of the positions. Built as harq_job builds its jobs, with EXPORT.
function wk_top_job se_crafted_job(int q, wk_top_packet pkt, int rv, int e, int max_iter,
                                   bit combine, bit harq, int magnitude, int wrong_pct,
                                   bit log_map);
  wk_top_job job = new_job(q, pkt.k, e, rv, max_iter, 1'b1, $urandom_range(31));
  int discarded;
  job.log_map = log_map;
  job.code = pkt.code;
  job.pid = pkt.pid;
  job.ndi = pkt.ndi;
  job.seq = pkt.seq;
  job.combine = combine;
  job.harq = harq;
  packet_burst(pkt, rv, e, 0.0, ChanZero, 0);
  for (int i = 0; i < e; i++) begin
    bit wrong = $urandom_range(99) < wrong_pct;
    hq_llr[i] = byte'((hq_bits[i] ^ wrong) != 0 ? -magnitude : magnitude);
    mem_write_byte(job.in_addr + addr_t'(i), 8'(hq_llr[i]));
  end
  record_in(pkt);
  se_keep_stored(pkt.k, pkt.code);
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
  se_arm();
  se_attach(job, 1'b1);
  return job;
endfunction

// Record of a packet whose every position holds the given magnitude, signed by its code bit
function void se_crafted_record(wk_top_packet pkt, int magnitude, int wrong_pct);
  int index = pkt.k / KStep - 1;
  int p;
  int q[4];
  table_entry(pkt.code, index, p, q);
  foreach (pkt.payload[i]) hq_payload[i] = pkt.payload[i];
  wk_top_hq_encode(int'(pkt.code), pkt.k, p, q[0], q[1], q[2], q[3], hq_payload, hq_cbits);
  for (int i = 0; i < ncb(pkt.k, pkt.code); i++) begin
    bit wrong = $urandom_range(99) < wrong_pct;
    hq_cb[i] = byte'((hq_cbits[i] ^ wrong) != 0 ? -magnitude : magnitude);
  end
  wk_top_hq_record_build(int'(pkt.code), int'(pkt.pid), int'(pkt.ndi), pkt.k, int'(pkt.seq), hq_cb,
                         hq_record);
  record_out(pkt);
endfunction

// Positions of a combining job whose combined LLR saturates, from the model's buffers
function int se_saturated_sums(wk_top_job job);
  int count = 0;
  for (int j = 0; j < job.e; j++) begin
    int p = soft_position(job, j);
    if ((hq_cb[p] == 31 || hq_cb[p] == -31) && hq_llr[j] != hq_cb[p]) count++;
  end
  return count;
endfunction

// HARQ combining with export (SE-3): stored 25 and burst 20 saturate the combined LLR, also
// with wrong signs, write-back after a failed decode, and refused records

task test_se_combine();
  wk_top_job combined[$];
  int passes[$];
  se_setup();
  for (int code = 0; code < 2; code++) begin
    for (int mode = 0; mode < 2; mode++) begin
      int k = code != 0 ? 1024 : 1088;
      int e = e_for_rate(k, 2, code);
      wk_top_packet pkt;
      wk_top_job job;
      int sums;

      // Stored 25 and burst 20 of the right signs
      pkt = new_packet(k, -1, code);
      se_crafted_record(pkt, 25, 0);
      job = se_crafted_job(0, pkt, 2, e, 4, 1'b1, 1'b1, 20, 0, mode);
      sums = se_saturated_sums(job);
      check(sums == e, $sformatf("%s: %0d of %0d combined LLRs saturate", job.name(), sums, e));
      post(job);
      combined.push_back(job);
      passes.push_back(2);

      // A third of each with wrong signs, so that the decode fails and writes back
      pkt = new_packet(k, -1, code);
      se_crafted_record(pkt, 25, 35);
      job = se_crafted_job(1, pkt, 3, ncb(k, code), 3, 1'b1, 1'b1, 20, 35, mode);
      sums = se_saturated_sums(job);
      note($sformatf("%s: %0d combined LLRs saturate, model status %0d", job.name(), sums,
                     job.status));
      check(sums > 0, $sformatf("%s: no combined LLR saturates", job.name()));
      post(job);
      combined.push_back(job);
      passes.push_back(2);

      // AWGN record and burst, then the next redundancy version combines with the write-back
      pkt = new_packet(k, -1, code);
      preset_record(pkt, RecValid, snr_for(k, ncb(k, code), -2.0));
      job = export_harq(2, pkt, 1, e, 3, 1'b1, 1'b1, 1'b1, snr_for(k, e, -2.0), ChanAwgn, -1, 5,
                        mode);
      post(job);
      if (job.rec_written) begin
        post(export_harq(2, pkt, 3, e, 4, 1'b1, 1'b1, 1'b1, snr_for(k, e, 0.5), ChanAwgn, -1, 11,
                         mode));
      end

      // Refused records: another sequence number, and a CRC-32 mismatch that repeats the walk
      pkt = new_packet(k, -1, code);
      preset_record(pkt, RecStale, snr_for(k, ncb(k, code), 1.0));
      job = export_harq(3, pkt, 0, e, 4, 1'b1, 1'b1, 1'b1, snr_for(k, e, 1.0), ChanAwgn, -1, 1,
                        mode);
      check(job.flags[FlagSbDiscarded], $sformatf("%s: model refuses the stale record", job.name()));
      post(job);
      combined.push_back(job);
      passes.push_back(2);
      pkt = new_packet(k, -1, code);
      preset_record(pkt, RecBadCrc, snr_for(k, ncb(k, code), 1.0));
      job = export_harq(3, pkt, 2, e, 4, 1'b1, 1'b1, 1'b0, snr_for(k, e, 1.0), ChanAwgn, -1, 2,
                        mode);
      check(job.flags[FlagSbDiscarded], $sformatf("%s: model refuses the torn record", job.name()));
      post(job);
      combined.push_back(job);
      passes.push_back(3);
      wait_done(1_500_000);
    end
  end

  // A job that combines and exports reads its burst again in the read-out, also after a refused
  // record, and after a CRC-32 mismatch also in the repeated walk
  foreach (combined[n]) begin
    int least;
    int most;
    se_burst_reads(combined[n], least, most);
    check(least >= passes[n], $sformatf(
          "%s: burst lines read at least %0d times, expected %0d", combined[n].name(), least,
          passes[n]));
  end
endtask

// A failed HARQ decode with EXPORT writes back its record in the read-out that writes its soft
// output, and the next job of the process combines with that record. The response to the last
// soft-output burst is held for most of a watchdog window, so that it comes well after the
// record's. The record ends with its header, written last, so the response to the first write of
// the header is the end of the older job's record; the younger job writes its own record only
// after reading this one. We check that the next job reads the record after that response and
// no later than shortly after the read-out's end.

task test_se_writeback();
  se_setup();
  for (int code = 0; code < 2; code++) begin
    int k = code != 0 ? 2048 : 2048 + 64;
    int e = ncb(k, code);
    wk_top_packet pkt = new_packet(k, -1, code);
    wk_top_job older;
    wk_top_job younger;
    wk_top_fault hold;
    longint unsigned soft_end;
    longint unsigned record_end;
    longint unsigned younger_read;
    older = export_harq(code, pkt, 0, e, 2, 1'b1, 1'b0, 1'b1, snr_for(k, e, -3.0), ChanAwgn, -1,
                        3, code);
    check(older.rec_written, $sformatf("%s: model fails the decode", older.name()));
    hold = add_fault(1'b1, older.soft_addr + addr_t'(e - 1), older.soft_addr + addr_t'(e), 1,
                     AxiRespOkay, 1500);
    younger = export_harq(code, pkt, 2, e, 3, 1'b1, 1'b1, 1'b1, snr_for(k, e, 0.0), ChanAwgn, -1,
                          7, 1 - code);
    post(older);
    post(younger);
    wait_done(1_500_000);
    check(hold.fired, $sformatf("%s: last soft-output burst never held", older.name()));
    check_after(older, younger, "record write-back with export");
    soft_end = soft_last_response(older);
    record_end = 0;
    foreach (b_events[i]) begin
      if (record_end == 0 && burst_touches(b_events[i].addr, b_events[i].len, older.rec_addr,
                                           older.rec_addr + addr_t'(SbHeaderBytes)))
        record_end = b_events[i].cycle;
    end
    younger_read = first_read(younger.rec_addr, younger.rec_addr + addr_t'(younger.rec_bytes),
                              record_end);
    note($sformatf(
         "%s: record written by %0d, soft output by %0d, next job reads the record at %0d",
         older.name(),
         record_end,
         soft_end,
         younger_read
         ));
    check(younger_read > record_end && soft_end > record_end, $sformatf(
          "%s: record read at %0d, record of %s written by %0d and its soft output by %0d",
          younger.name(),
          younger_read,
          older.name(),
          record_end,
          soft_end
          ));
    check(younger_read != 0 && younger_read <= soft_end + OrderSlack, $sformatf(
          "%s: record read at %0d, more than %0d cycles after the read-out of %s ended at %0d",
          younger.name(),
          younger_read,
          OrderSlack,
          older.name(),
          soft_end
          ));
    faults.delete();
  end

  // Slow memory with responses reordered across IDs, so that the read-out of record and soft
  // output at K=6144 outlasts a watchdog window while its responses keep coming
  bus_setup(78, 6, 28, 2);
  reorder = 1'b1;
  reorder_delay = 120;
  reorder_interleave = 1'b1;
  for (int code = 0; code < 2; code++) begin
    int k = 6144;
    int e = ncb(k, code);
    wk_top_job job = export_harq(0, new_packet(k, -1, code), 0, e, 2, 1'b1, 1'b0, 1'b1,
                                 snr_for(k, e, -3.0), ChanAwgn, -1, 3, 0);
    check(job.rec_written, $sformatf("%s: model fails the decode", job.name()));
    post(job);
    wait_done(400_000);
  end
endtask

// EXPORT in validation: its field code, SOFT_ADDR as a reserved field without it, the address
// check at the top of the address space, and the order of the field codes

function wk_top_job se_invalid(int q, logic [7:0] opcode, bit code, int k, int e,
                               logic [7:0] field);
  wk_top_job job = new_job(q, k, e, 0, 4, 1'b0);
  job.code = code;
  job.opcode = opcode;
  job.export_soft = 1'b1;
  job.soft_addr = alloc(e, 5);
  if (opcode == OpEncode) job.out_bytes = (e + 7) / 8;
  job.status = StatusDescInvalid;
  job.detail = field;
  job.flags = '0;
  job.half_iters = '0;
  job.crc_rem = '0;
  job.check_output = 1'b0;
  return job;
endfunction

task test_se_validation();
  wk_top_job job;
  logic [31:0] result;
  addr_t top = 48'hFFFF_FFFF_FFFF;
  se_setup(2, 64);

  // EXPORT on an encode of either code, with and without SOFT_ADDR
  job = se_invalid(0, OpEncode, 1'b0, 1088, 2 * 1088, FieldExport);
  job.soft_addr = '0;
  post(job);
  job = se_invalid(0, OpEncode, 1'b1, 1088, 3 * 1088, FieldExport);
  job.soft_addr = '0;
  job.max_iter = 0;
  job.ndi = 1'b1;
  post(job);
  job = se_invalid(0, OpEncode, 1'b0, 1088, 2 * 1088, FieldReserved);
  post(job);

  // SOFT_ADDR without EXPORT, on a decode and on an encode
  job = se_invalid(0, OpDecode, 1'b0, 1088, 2 * 1088, FieldReserved);
  job.export_soft = 1'b0;
  post(job);
  job = se_invalid(0, OpDecode, 1'b1, 1088, 2 * 1088, FieldReserved);
  job.export_soft = 1'b0;
  job.soft_addr = 48'h0001_0000_0000;
  post(job);
  job = se_invalid(0, OpEncode, 1'b0, 1088, 2 * 1088, FieldReserved);
  job.export_soft = 1'b0;
  post(job);

  // Word 9 bits 31:16 with EXPORT
  for (int b = 16; b < 32; b += 5) begin
    job = se_invalid(0, OpDecode, 1'b0, 1088, 2 * 1088, FieldReserved);
    job.extra_word[9] = 32'(1) << b;
    post(job);
  end

  // SOFT_ADDR + E - 1 one past 2^48 - 1
  job = se_invalid(0, OpDecode, 1'b0, 1088, 2 * 1088, FieldAddress);
  job.soft_addr = top - addr_t'(job.e) + 2;
  post(job);
  job = se_invalid(0, OpDecode, 1'b1, 1088, 3 * 1088, FieldAddress);
  job.soft_addr = top;
  post(job);

  // The lower field code wins
  job = se_invalid(0, OpEncode, 1'b0, 1088, 2 * 1088, FieldLogMap);
  job.soft_addr = '0;
  job.log_map = 1'b1;
  post(job);
  job = se_invalid(0, OpEncode, 1'b0, 1088, 2 * 1088, FieldHarq);
  job.soft_addr = '0;
  job.harq = 1'b1;
  post(job);
  job = se_invalid(0, OpEncode, 1'b1, 896, 2 * 896, FieldCirculation);
  job.soft_addr = '0;
  post(job);
  job = se_invalid(0, OpEncode, 1'b0, 1088, 2 * 1088, FieldAddress);
  job.soft_addr = '0;
  job.out_addr = top - addr_t'(job.out_bytes) + 2;
  post(job);
  job = se_invalid(0, OpDecode, 1'b0, 192, 2 * 192, FieldK);
  job.soft_addr = top;
  post(job);
  job = se_invalid(0, OpDecode, 1'b0, 1088, 2 * 1088, FieldIterations);
  job.max_iter = 0;
  job.soft_addr = top;
  post(job);
  job = se_invalid(0, OpDecode, 1'b0, 1088, 2 * 1088, FieldReserved);
  job.extra_word[12] = 32'h0000_0001;
  job.soft_addr = top;
  post(job);
  job = se_invalid(0, OpDecode, 1'b1, 896, 2 * 896, FieldAddress);
  job.soft_addr = top;
  post(job);
  job = se_invalid(0, OpDecode, 1'b0, 1088, 2 * 1088, FieldAddress);
  job.in_addr = top - addr_t'(job.e) + 2;
  post(job);
  wait_done(100_000);

  // DESC_INVALID before TABLE_INVALID
  tbl_commit(7, 2, '{0, 1, 2, 3}, result);
  check(!result[1], "P=2 commits as not a bijection");
  job = se_invalid(0, OpDecode, 1'b0, 512, 2 * 512, FieldAddress);
  job.soft_addr = top;
  post(job);
  job = se_invalid(0, OpDecode, 1'b0, 512, 2 * 512, FieldNone);
  job.status = StatusTableInvalid;
  post(job);
  wait_done(50_000);
  tbl_restore(7);

  // Buffers that end exactly at 2^48 - 1, one of each code and mode, one after the other
  for (int n = 0; n < 4; n++) begin
    bit code = n[0];
    int k = code ? 1024 : 320;
    int e = e_for_rate(k, 1, code);
    job = export_decode(1, k, e, n, 4, 1'b1, ChanAwgn, snr_for(k, e, 2.0), 0, code, n[1]);
    soft_move(job, top - addr_t'(e) + 1);
    post(job);
    wait_done(200_000);
  end
endtask

// CAPS of release 1.3 with SOFT_OUT advertised

task test_se_caps();
  logic [31:0] caps;
  logic [31:0] want = num_siso == 8 ? 32'h1380_3408 : 32'h1380_3402;
  bus_setup(20, 0, 0, 2);
  reg_read(RegCaps, caps);
  check(caps == want, $sformatf("CAPS reads %08h, expected %08h", caps, want));
  check(caps[13], "CAPS.SOFT_OUT set");
  check(caps[12], "CAPS.LOG_MAP set");
  check(caps[15:14] == 2'd0, $sformatf("CAPS[15:14] reads %0d", caps[15:14]));
  check(caps[27:24] == 4'd3, $sformatf("CAPS minor version %0d", caps[27:24]));
  reg_write(RegCaps, ~want);
  read_check(RegCaps, 32'hFFFF_FFFF, want, "CAPS after a write");

  // The advertised export runs
  block_enable();
  queue_setup(0, 4);
  service_on = 1'b1;
  post(export_decode(0, 320, 2 * 320, 3, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 3));
  wait_done(100_000);
endtask

// Jobs with and without EXPORT back to back on every queue: decodes of both codes and modes,
// HARQ jobs and encodes

task test_se_mixed();
  int count = 0;
  se_setup(NumQueues, 8);
  for (int round = 0; round < 3; round++) begin
    for (int q = 0; q < NumQueues; q++) begin
      for (int slot = 0; slot < 4; slot++) begin
        int roll = $urandom_range(99);
        int k = roll < 40 ? 256 + 64 * $urandom_range(10) : roll < 80 ? 1024 : 4096;
        bit code = (q + slot + round) % 3 == 0 && k % 448 != 0;
        bit export_soft = (slot + round + q) % 2 == 0;
        int mode = (slot + q) % 2;
        wk_top_job job;
        if (export_soft) se_arm();
        case ((slot + round) % 4)
          0, 1: begin
            int e = e_for_rate(k, $urandom_range(4), code);
            job = decode_job(q, k, e, $urandom_range(3), $urandom_range(1, 6), 1'($urandom()),
                             ChanAwgn, snr_for(k, e, real'($urandom_range(30)) / 10.0),
                             $urandom_range(63), code, mode);
          end
          2: begin
            wk_top_packet pkt = new_packet(k, -1, code);
            int e = e_for_rate(k, $urandom_range(4), code);
            preset_record(pkt, RecValid, snr_for(k, ncb(k, code), -2.0));
            job = harq_job(q, pkt, $urandom_range(3), e, $urandom_range(1, 4), 1'b1, 1'b1, 1'b1,
                           snr_for(k, e, -1.0 + real'($urandom_range(30)) / 10.0), ChanAwgn, -1,
                           $urandom_range(63), mode);
          end
          default: begin
            se_armed = 1'b0;
            job = encode_job(q, k, e_for_rate(k, $urandom_range(4), code), $urandom_range(3),
                             $urandom_range(31), $urandom_range(31), code);
          end
        endcase
        if (job.export_soft) count++;
        post(job);
      end
    end
  end
  note($sformatf("%0d of %0d jobs export", count, 3 * NumQueues * 4));
  wait_done(3_000_000);
endtask
