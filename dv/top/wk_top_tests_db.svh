// Double-binary tail-biting code at the top level: decodes, encodes, loopback, HARQ, table bank,
// validation, faults and resets, each checked bit for bit against the model

task run_test_db(input string name, output bit found);
  found = 1'b1;
  case (name)
    "db_decode": test_db_decode();
    "db_encode": test_db_encode();
    "db_loopback": test_db_loopback(1'b0);
    "db_loopback_rv12": test_db_loopback(1'b1);
    "db_random_mixed": begin
      db_pct = 50;
      test_random();
    end
    "db_random_errors": begin
      db_pct = 50;
      test_random(1'b1);
    end
    "db_random_encode": begin
      db_pct = 50;
      test_encode_random(1'b0);
    end
    "db_harq_ir": test_db_harq_ir();
    "db_harq_torn": test_harq_torn(1'b1);
    "db_harq_resets": test_harq_resets(1'b1);
    "db_record_code": test_db_record_code();
    "db_k896": test_db_k896();
    "db_erased": test_db_erased();
    "db_rv_wrap": test_db_rv_wrap();
    "db_table_bank": test_db_table_bank();
    "db_errors": test_db_errors();
    "db_watchdog": test_db_watchdog();
    "db_queue_reset": test_db_queue_reset();
    "db_global_reset": test_db_global_reset();
    "db_spec_example": test_db_spec_example();
    "db_cover": test_db_cover();
    "db_encode_queue_reset": test_encode_reset(1'b0, 1'b1);
    "db_encode_global_reset": test_encode_reset(1'b1, 1'b1);
    "db_perf_6144": test_perf(6144, 6, 1.0, 1'b1);
    "db_perf_512": test_perf(512, 14, 0.45, 1'b1);
    "db_perf_encode_6144": test_perf_encode(6144, 10, 1'b1);
    "db_perf_encode_512": test_perf_encode(512, 40, 1'b1);
    default: found = 1'b0;
  endcase
endtask

// Job builders

function wk_top_job db_decode(int q, int k, int e, int rv, int max_iter, bit early_term,
                              channel_e channel, real snr, int misalign = 0);
  return decode_job(q, k, e, rv, max_iter, early_term, channel, snr, misalign, 1'b1);
endfunction

function wk_top_job db_encode(int q, int k, int e, int rv, int in_misalign = 0,
                              int out_misalign = 0);
  return encode_job(q, k, e, rv, in_misalign, out_misalign, 1'b1);
endfunction

// A double-binary job that validation refuses, with no data in memory
function wk_top_job db_invalid(int q, logic [7:0] opcode, int k, int e, logic [7:0] field);
  wk_top_job job = new_job(q, k, e, 0, 4, 1'b0);
  job.code   = 1'b1;
  job.opcode = opcode;
  if (opcode == OpEncode) job.out_bytes = (e + 7) / 8;
  job.status = StatusDescInvalid;
  job.detail = field;
  job.flags = '0;
  job.half_iters = '0;
  job.crc_rem = '0;
  job.check_output = 1'b0;
  return job;
endfunction

// A job whose table entry is not a bijection, left out of the model
function wk_top_job table_invalid(int q, logic [7:0] opcode, int k, int e, bit code);
  wk_top_job job = new_job(q, k, e, 0, 4, 1'b1);
  job.code   = code;
  job.opcode = opcode;
  if (opcode == OpEncode) job.out_bytes = (e + 7) / 8;
  job.status = StatusTableInvalid;
  job.detail = FieldNone;
  job.flags = '0;
  job.half_iters = '0;
  job.crc_rem = '0;
  job.check_output = 1'b0;
  return job;
endfunction

// A bijective double-binary entry drawn at random, P and Q below N = K/2
function void random_db_entry(int k, output int p, output int q[4]);
  int n = k / 2;
  int ok = 0;
  int tries = 0;
  do begin
    p = 2 * $urandom_range((n - 2) / 2) + 1;
    for (int r = 0; r < 4; r++) q[r] = $urandom_range(n - 1);
    ok = wk_top_db_tbl_check(k, p, q[0], q[1], q[2], q[3]);
    tries++;
  end while (ok <= 0 && tries < 100_000);
  check(ok > 0, $sformatf("no random double-binary entry for K=%0d", k));
endfunction

// Reads an entry of one bank and compares it with what the firmware committed
task check_entry(input int index, input bit bank, input string what);
  int p;
  int q[4];
  int ok;
  int cf;
  int k = KStep * (index + 1);
  table_entry(bank, index, p, q);
  if (bank) begin
    ok = wk_top_db_tbl_check(k, p, q[0], q[1], q[2], q[3]);
    cf = ok;
  end else begin
    ok = wk_top_tbl_check(k, p, q[0], q[1], q[2], q[3], cf);
  end
  reg_write(RegTblIndex, index | (int'(bank) << 7));
  read_check(RegTblIndex, 32'hFF, index | (int'(bank) << 7), {what, ": TBL_INDEX"});
  read_check(RegTblRdP, 32'h3_1FFF, p | (int'(ok > 0) << 16) | (int'(ok > 0 && cf != 0) << 17),
             $sformatf("%s: bank %0d entry %0d P", what, bank, index));
  read_check(RegTblRdQ01, 32'h1FFF_1FFF, q[0] | (q[1] << 16), $sformatf(
             "%s: bank %0d entry %0d Q01", what, bank, index));
  read_check(RegTblRdQ23, 32'h1FFF_1FFF, q[2] | (q[3] << 16), $sformatf(
             "%s: bank %0d entry %0d Q23", what, bank, index));
endtask

// Monitor of the bursts that touch a buffer, without changing a response
function wk_top_fault watch_reads(addr_t addr, int bytes);
  return add_fault(1'b0, addr, addr + addr_t'(bytes), 0, AxiRespOkay);
endfunction

function wk_top_fault watch_writes(addr_t addr, int bytes);
  return add_fault(1'b1, addr, addr + addr_t'(bytes), 0, AxiRespOkay);
endfunction

task wait_beats(input wk_top_fault monitor, input int beats, input int limit, input string what);
  longint unsigned start = cycle;
  while (monitor.beat_cycles.size() < beats && cycle - start < limit) @(posedge vif.clk);
  check(monitor.beat_cycles.size() >= beats, $sformatf(
        "%s: %0d of %0d beats within %0d cycles", what, monitor.beat_cycles.size(), beats, limit));
endtask

// Decodes at every size class, rate, redundancy version and iteration setting

task test_db_decode();
  int sizes[8] = '{256, 320, 512, 576, 1088, 2048, 6144, 8192};
  wk_top_job job;
  int k;
  int e;
  bus_setup(20, 10, 5, 2);
  block_enable();
  queue_setup(0, 32);
  queue_setup(1, 32);
  service_on = 1'b1;

  // Rate 1/3 at every size class, which the model decodes
  foreach (sizes[i]) begin
    k = sizes[i];
    job =
        db_decode(i % 2, k, 3 * k, i % 4, 8, 1'b1, ChanAwgn, snr_for(k, 3 * k, 3.0), (7 * i) % 64);
    check(job.status == StatusOk, $sformatf("%s decodes in the model", job.name()));
    post(job);
  end
  wait_done(600_000);

  // K=576 has a last sub-window of 4 couples: every rv at three rates
  k = 576;
  for (int rv = 0; rv < 4; rv++) begin
    for (int kind = 0; kind < 3; kind++) begin
      e = kind == 0 ? (6 * k + 4) / 5 : kind == 1 ? 2 * k : 3 * k;
      post(db_decode(
           (rv + kind) % 2, k, e, rv, 4, 1'b1, ChanAwgn, snr_for(k, e, 2.0), $urandom_range(63)));
    end
  end

  // Iteration limits: all 32 half-iterations of a failing block, one iteration, early stops
  post(db_decode(0, 256, 3 * 256, 0, 16, 1'b0, ChanAwgn, snr_fail(256, 768), 9));
  post(db_decode(1, 256, 2 * 256, 1, 16, 1'b1, ChanAwgn, snr_fail(256, 512), 10));
  post(db_decode(0, 320, 2 * 320, 2, 1, 1'b1, ChanAwgn, snr_for(320, 640, 4.0), 11));
  post(db_decode(
       1,
       1088,
       e_for_rate(
           1088, 3
       ),
       3,
       6,
       1'b1,
       ChanAwgn,
       snr_for(
           1088, e_for_rate(1088, 3), 1.0
       ),
       12
       ));
  post(db_decode(0, 2048, (6 * 2048 + 4) / 5, 1, 3, 1'b0, ChanAwgn, snr_fail(2048, 2458), 13));

  // Saturated and random bytes, so the extrinsics and a-priori values reach their clips
  post(db_decode(1, 1088, 2 * 1088, 0, 16, 1'b0, ChanSaturated, 0.0, 14));
  post(db_decode(0, 512, 3 * 512, 1, 8, 1'b0, ChanSaturated, 0.0, 15));
  post(db_decode(1, 320, 2 * 320, 2, 4, 1'b1, ChanRandom, 0.0, 16));
  post(db_decode(0, 8192, (6 * 8192 + 4) / 5, 3, 3, 1'b1, ChanRandom, 0.0, 17));

  // Both codes in turn on one queue, at one K
  for (int n = 0; n < 6; n++) begin
    k = n < 4 ? 1088 : 320;
    e = 2 * k;
    post(decode_job(0, k, e, n % 4, 4, 1'b1, ChanAwgn, snr_for(k, e, 2.0), n, n % 2 == 0));
  end

  // Buffers that end exactly at the top of the address space
  job = db_decode(1, 320, 2 * 320, 0, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 0);
  relocate(job, 48'hFFFF_FFFF_FFFF - addr_t'(job.e) + 1,
           48'hFFFF_FFFF_FFFF - addr_t'(job.out_bytes) + 1);
  post(job);
  wait_done(600_000);
endtask

// Encodes at every rv and three lengths, random sizes and alignments

task test_db_encode();
  int sizes[4] = '{256, 320, 576, 8192};
  wk_top_job job;
  addr_t top;
  int k;
  int e;
  bus_setup(20, 10, 5, 2);
  block_enable();
  queue_setup(0, 32);
  queue_setup(1, 32);
  service_on = 1'b1;

  // K=256, rv=3, E=308 starts at 576 and wraps after position 767
  post(db_encode(0, 256, 308, 3, 0, 0));

  foreach (sizes[s]) begin
    for (int rv = 0; rv < 4; rv++) begin
      for (int kind = 0; kind < 3; kind++) begin
        if (sizes[s] == 8192 && kind != (rv + 1) % 3) continue;
        k = sizes[s];
        e = encode_e(k, kind, 1'b1);
        post(db_encode((rv + kind) % 2, k, e, rv, $urandom_range(31), $urandom_range(31)));
      end
    end
  end

  // Random sizes with a circulation state, and both ends of the misalignment range
  for (int n = 0; n < 8; n++) begin
    do k = KStep * $urandom_range(4, 128); while (db_refused(k));
    e = encode_e(k, n % 3, 1'b1);
    post(db_encode(
         n % 2,
         k,
         e,
         $urandom_range(
             3
         ),
         n == 0 ? 31 : n == 1 ? 1 : $urandom_range(
             31
         ),
         n == 0 ? 1 : n == 1 ? 31 : $urandom_range(
             31)
         ));
  end

  // Both codes in turn on one queue
  for (int n = 0; n < 6; n++) begin
    k = n < 3 ? 1088 : 6144;
    post(encode_job(0, k, 2 * k + n, n % 4, n, 2 * n, n % 2 == 0));
  end

  // Buffers that end exactly at the top of the address space
  job = db_encode(1, 320, 2 * 320, 1, 0, 0);
  top = 48'hFFFF_FFFF_FFFF - addr_t'(payload_bytes(job)) + 1;
  for (int i = 0; i < payload_bytes(job); i++) begin
    mem_write_byte(top + addr_t'(i), mem_read_byte(job.in_addr + addr_t'(i)));
  end
  job.in_addr  = top;
  job.out_addr = 48'hFFFF_FFFF_FFFF - addr_t'(job.out_bytes) + 1;
  allow(job.out_addr, job.out_bytes);
  post(job);
  wait_done(400_000);
endtask

// Loopback: the block's double-binary bursts over the model's AWGN channel, decoded by the block.
// The second set sends rv 1 or 2 alone at about rate 1/2, so three quarters of the systematic
// bits are missing. The binary code decodes such bursts in its own loopback run.

task test_db_loopback(input bit partial);
  int full[9][3] = '{
      '{256, 768, 0},
      '{320, 960, 3},
      '{576, 1152, 0},
      '{1088, 1306, 0},
      '{2048, 6144, 2},
      '{512, 1536, 3},
      '{4096, 9000, 0},
      '{6144, 18432, 1},
      '{8192, 16384, 3}
  };
  int rv12[4][3] = '{'{320, 640, 2}, '{576, 1152, 1}, '{2048, 4000, 2}, '{4096, 9000, 1}};
  int count = partial ? 4 : 9;
  wk_top_job encodes[$];
  wk_top_job decode;
  bus_setup(20, 10, 5, 2);
  block_enable();
  queue_setup(0, 16);
  queue_setup(1, 16);
  service_on = 1'b1;
  for (int i = 0; i < count; i++) begin
    int k = partial ? rv12[i][0] : full[i][0];
    int e = partial ? rv12[i][1] : full[i][1];
    int rv = partial ? rv12[i][2] : full[i][2];
    encodes.push_back(db_encode(i % 2, k, e, rv, $urandom_range(31), $urandom_range(31)));
    post(encodes[i]);
  end
  wait_done(300_000);
  foreach (encodes[i]) begin
    check(encodes[i].record[7:0] == StatusOk, $sformatf("%s: encode ends OK", encodes[i].name()));
    if (encodes[i].record[7:0] != StatusOk) continue;
    decode = loopback_job(1 - i % 2, encodes[i], 8, $urandom_range(31));
    check(decode.code && !decode.flags[FlagIlConflict], $sformatf(
          "loopback decode of %s is double-binary without IL_CONFLICT", encodes[i].name()));
    post(decode);
  end
  wait_done(600_000);
endtask

// Incremental redundancy of a double-binary process over the four redundancy versions

task test_db_harq_ir();
  int k = 1088;
  int e = e_for_rate(k, 4);
  int order[4] = '{0, 2, 1, 3};
  int seed = 7300;
  int best = 0;
  real snr = 0.0;
  wk_top_packet pkt;
  wk_top_job job;
  bus_setup(30, 10, 5, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 8);
  queue_setup(1, 8);
  service_on = 1'b1;

  // The SNR at which the model needs the most versions
  pkt = new_packet(k, -1, 1'b1);
  for (int step = 0; step <= 40 && best < 4; step++) begin
    real margin = -6.0 + 0.25 * real'(step);
    int  steps = ir_model_steps(pkt, e, snr_for(k, e, margin), seed, 8);
    if (steps > best) begin
      best = steps;
      snr  = snr_for(k, e, margin);
    end
  end
  note($sformatf(
       "double-binary K=%0d E=%0d decodes after %0d versions at Es/N0 %0.2f dB", k, e, best, snr));
  check(best >= 3, "the model finds an SNR where three or four versions are needed");

  // All four versions, one job at a time, each written record checked byte for byte before the
  // next reads it. A version after the one that decodes combines with the last record written.
  for (int n = 0; n < 4; n++) begin
    job = harq_job(n % 2, pkt, order[n], e, 8, 1'b1, n > 0, 1'b1, snr, ChanAwgn, seed + n);
    if (n < best) begin
      check(job.status == (n == best - 1 ? StatusOk : StatusCrcFail), $sformatf(
            "rv %0d: model status %0d", order[n], job.status));
    end
    check(!job.flags[FlagSbDiscarded], $sformatf("rv %0d combines in the model", order[n]));
    post(job);
    wait_done(100_000);
    if (job.rec_written) begin
      check(record_state(pkt) == wk_model_dpi_pkg::RecordOk, $sformatf(
            "rv %0d: written record passes its header and CRC-32 checks", order[n]));
      check(mem_read_byte(sb_addr(pkt.pid) + 5) == {6'd0, 1'b1, pkt.ndi}, $sformatf(
            "rv %0d: record FLAGS carry CODE and NDI", order[n]));
    end
  end

  // K=256 starting from rv 3, whose full-length burst wraps
  pkt = new_packet(256, -1, 1'b1);
  job = harq_job(0, pkt, 3, 3 * 256, 4, 1'b0, 1'b0, 1'b1, snr_for(256, 768, -4.0));
  check(job.rec_written, "K=256 rv 3 alone fails in the model");
  post(job);
  wait_done(50_000);
  job = harq_job(1, pkt, 1, 3 * 256, 4, 1'b0, 1'b1, 1'b1, snr_for(256, 768, -1.0));
  post(job);
  wait_done(50_000);
endtask

// Records of the other code are refused, and the job decodes from its burst alone

task test_db_record_code();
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
  int k = 1088;
  int e = 2 * k;
  wk_top_packet pkt;
  wk_top_packet other;
  wk_top_job job;
  bus_setup(20, 5, 5, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 16);
  queue_setup(1, 16);
  service_on = 1'b1;

  // A double-binary job finds a binary record of its own PID, K, NDI and SEQ
  pkt = new_packet(k, -1, 1'b1);
  preset_record(pkt, RecOtherCode, snr_fail(k, 3 * k));
  job = harq_job(0, pkt, 2, e, 6, 1'b1, 1'b1, 1'b1, snr_fail(k, e));
  check(job.flags[FlagSbDiscarded] && job.rec_written,
        "binary record refused and the burst alone fails in the model");
  post(job);
  wait_done(100_000);
  check(record_state(pkt) == wk_model_dpi_pkg::RecordOk,
        "double-binary record written over the binary one");
  job = harq_job(0, pkt, 1, e, 6, 1'b1, 1'b1, 1'b1, snr_for(k, e, 0.5));
  check(!job.flags[FlagSbDiscarded], "the double-binary record combines in the model");
  post(job);
  wait_done(100_000);

  // A binary job finds a double-binary record
  pkt = new_packet(k, -1, 1'b0);
  preset_record(pkt, RecOtherCode, snr_fail(k, 3 * k + 12));
  job = harq_job(1, pkt, 2, e, 6, 1'b1, 1'b1, 1'b1, snr_fail(k, e));
  check(job.flags[FlagSbDiscarded] && job.rec_written,
        "double-binary record refused for a binary job in the model");
  post(job);
  wait_done(100_000);
  check(mem_read_byte(sb_addr(pkt.pid) + 5) == {7'd0, pkt.ndi}, "binary record FLAGS clear CODE");
  job = harq_job(1, pkt, 3, e, 6, 1'b1, 1'b1, 1'b0, snr_for(k, e, 0.5));
  check(!job.flags[FlagSbDiscarded], "the binary record combines in the model");
  post(job);
  wait_done(100_000);

  // One process switching code between packets of the same K, NDI and SEQ: each record that
  // the block writes is refused by the other code's next job
  pkt = new_packet(k, -1, 1'b1);
  job = harq_job(0, pkt, 0, e, 4, 1'b1, 1'b0, 1'b1, snr_fail(k, e));
  check(job.rec_written, "double-binary packet fails in the model");
  post(job);
  wait_done(100_000);
  // The binary job reads 12 bytes more than the double-binary record holds
  other = new_packet(k, int'(pkt.pid), 1'b0);
  other.ndi = pkt.ndi;
  other.seq = pkt.seq;
  other.record = new[record_bytes(k, 1'b0)];
  foreach (other.record[i]) begin
    other.record[i] = i < pkt.record.size() ? pkt.record[i] :
        mem_read_byte(sb_addr(pkt.pid) + addr_t'(i));
  end
  job = harq_job(1, other, 0, e, 4, 1'b1, 1'b1, 1'b1, snr_fail(k, e));
  check(job.flags[FlagSbDiscarded] && job.rec_written,
        "binary packet refuses the double-binary record and fails in the model");
  post(job);
  wait_done(100_000);
  foreach (pkt.record[i]) pkt.record[i] = other.record[i];
  job = harq_job(0, pkt, 2, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
  check(job.flags[FlagSbDiscarded], "double-binary packet refuses the binary record in the model");
  post(job);
  wait_done(100_000);

  // Records whose CODE bit alone is wrong, with a CRC-32 that matches their own length
  for (int n = 0; n < 2; n++) begin
    pkt = new_packet(n == 0 ? 320 : 1088, -1, n == 0);
    preset_record(pkt, RecCodeFlag, snr_fail(pkt.k, ncb(pkt.k, pkt.code)));
    job = harq_job(n, pkt, 1, 2 * pkt.k, 4, 1'b1, 1'b1, 1'b1, snr_fail(pkt.k, 2 * pkt.k));
    check(job.flags[FlagSbDiscarded], $sformatf("%s: CODE bit refused in the model", job.name()));
    post(job);
  end
  wait_done(100_000);

  // Every refusal of a double-binary record, failing with a write-back and passing without
  foreach (kinds[i]) begin
    for (int pass = 0; pass < 2; pass++) begin
      int kk = i % 2 == 0 ? 320 : 1088;
      int ee = e_for_rate(kk, 1 + pass, 1'b1);
      pkt = new_packet(kk, -1, 1'b1);
      preset_record(pkt, kinds[i], snr_fail(kk, 3 * kk));
      job = harq_job(pass, pkt, 2, ee, 6, 1'b1, 1'b1, 1'b1,
                     pass != 0 ? snr_pass(kk, ee) : snr_fail(kk, ee));
      check(job.flags[FlagSbDiscarded] == (kinds[i] != RecValid), $sformatf(
            "record kind %0d: model flag %0b", kinds[i], job.flags[FlagSbDiscarded]));
      post(job);
    end
  end
  wait_done(300_000);
endtask

// Validation: no circulation state at multiples of 448, E bounds, order of the field checks

task test_db_k896();
  int refused[4] = '{896, 448, 4480, 8064};
  int bounds[3] = '{1088, 256, 8192};
  wk_top_job job;
  logic [31:0] result;
  int k;
  bus_setup(20, 5, 5, 2);
  block_enable();
  queue_setup(0, 64);
  queue_setup(1, 32);
  service_on = 1'b1;

  // K=896 and other multiples of 448, decode and encode
  foreach (refused[i]) begin
    k = refused[i];
    post(db_invalid(0, OpDecode, k, 2 * k, FieldCirculation));
    post(db_invalid(0, OpEncode, k, 3 * k, FieldCirculation));
  end

  // The binary code takes K=896
  job = decode_job(1, 896, 2 * 896, 0, 4, 1'b1, ChanAwgn, snr_for(896, 1792, 2.0), 5);
  check(job.status == StatusOk, "binary K=896 decodes in the model");
  post(job);
  post(encode_job(1, 896, 3 * 896 + 12, 1, 3, 4));

  // Fields 1 to 8 are checked before the circulation state
  k   = 896;
  job = db_invalid(0, OpDecode, k, 3 * k + 1, FieldE);
  post(job);
  job = db_invalid(0, OpDecode, k, (6 * k + 4) / 5 - 1, FieldE);
  post(job);
  job = db_invalid(0, OpDecode, k, 2 * k, FieldRv);
  job.rv = 4;
  post(job);
  job = db_invalid(0, OpDecode, k, 2 * k, FieldIterations);
  job.max_iter = 0;
  post(job);
  job = db_invalid(0, OpDecode, k, 2 * k, FieldHarq);
  job.harq = 1'b1;
  post(job);
  job = db_invalid(0, OpEncode, k, 2 * k, FieldHarq);
  job.combine = 1'b1;
  post(job);
  job = db_invalid(0, OpDecode, k, 2 * k, FieldReserved);
  job.extra_word[0] = 32'h0000_8000;
  post(job);
  job = db_invalid(0, OpEncode, k, 2 * k, FieldReserved);
  job.extra_word[9] = 32'h1;
  post(job);
  job = db_invalid(0, OpDecode, k, 2 * k, FieldAddress);
  job.in_addr = 48'hFFFF_FFFF_FFFF - addr_t'(job.e) + 2;
  post(job);
  job = db_invalid(0, OpDecode, 900, 2 * 900, FieldK);
  post(job);
  job = db_invalid(0, OpDecode, k, 2 * k, FieldOpcode);
  job.opcode = 8'h03;
  post(job);
  // An encode ignores MAX_ITER, so it reaches the circulation check
  job = db_invalid(0, OpEncode, k, 2 * k, FieldCirculation);
  job.max_iter = 0;
  post(job);
  wait_done(100_000);

  // E runs from ceil(6K/5) to 3K for the double-binary code
  foreach (bounds[i]) begin
    int lo;
    k  = bounds[i];
    lo = (6 * k + 4) / 5;
    post(db_decode(1, k, 3 * k, i + 1, 3, 1'b1, ChanAwgn, snr_for(k, 3 * k, 2.0), i));
    post(db_decode(1, k, lo, i, 3, 1'b1, ChanAwgn, snr_for(k, lo, 3.0), 2 * i));
    post(db_encode(1, k, 3 * k, i + 1, i, 3 * i));
    post(db_encode(1, k, lo, 3 - i, 2 * i, i));
    post(db_invalid(0, OpDecode, k, 3 * k + 1, FieldE));
    post(db_invalid(0, OpDecode, k, 3 * k + 12, FieldE));
    post(db_invalid(0, OpDecode, k, lo - 1, FieldE));
    post(db_invalid(0, OpEncode, k, 3 * k + 1, FieldE));
    post(db_invalid(0, OpEncode, k, 3 * k + 12, FieldE));
  end
  post(decode_job(1, 1088, 3 * 1088 + 12, 2, 3, 1'b1, ChanAwgn, snr_for(1088, 3276, 2.0), 7));
  wait_done(300_000);

  // DESC_INVALID wins over TABLE_INVALID: a broken double-binary entry at K=896
  tbl_commit(13, 2, '{0, 1, 2, 3}, result, 1'b1);
  check(!result[1], "double-binary P=2 commits as not a bijection");
  post(db_invalid(0, OpDecode, 896, 2 * 896, FieldCirculation));
  post(db_invalid(0, OpEncode, 896, 2 * 896, FieldCirculation));
  post(decode_job(1, 896, 2 * 896, 3, 4, 1'b1, ChanAwgn, snr_for(896, 1792, 2.0), 9));
  wait_done(100_000);
  tbl_restore(13, 1'b1);
endtask

// All-zero bursts fail their CRC, alone and through a record

task test_db_erased();
  int cases[5][4] = '{
      '{256, 768, 0, 16},
      '{1088, 2176, 1, 4},
      '{576, 692, 3, 8},
      '{2048, 6144, 2, 1},
      '{8192, 9832, 3, 2}
  };
  wk_top_job job;
  wk_top_packet pkt;
  int zeros;
  int k;
  int e;
  bus_setup(20, 10, 5, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 16);
  queue_setup(1, 16);
  service_on = 1'b1;
  foreach (cases[i]) begin
    job = db_decode(i % 2, cases[i][0], cases[i][1], cases[i][2], cases[i][3], i % 2 == 0, ChanZero,
                    0.0, 3 * i);
    zeros = 0;
    foreach (job.expect_out[b]) if (job.expect_out[b] == 0) zeros++;
    check(job.status == StatusCrcFail && !job.flags[FlagCrcPass], $sformatf(
          "%s: erased burst fails its CRC in the model", job.name()));
    check(zeros == job.out_bytes, $sformatf(
          "%s: model decides %0d of %0d bytes zero", job.name(), zeros, job.out_bytes));
    post(job);
  end

  // An erased burst written back, then combined with a burst that decodes
  k   = 1088;
  e   = 2 * k;
  pkt = new_packet(k, -1, 1'b1);
  job = harq_job(0, pkt, 0, e, 4, 1'b1, 1'b0, 1'b1, 0.0, ChanZero);
  check(job.rec_written, "erased double-binary burst is written back in the model");
  post(job);
  wait_done(200_000);
  job = harq_job(0, pkt, 0, e, 4, 1'b1, 1'b1, 1'b1, snr_pass(k, e));
  check(!job.flags[FlagSbDiscarded] && job.status == StatusOk,
        "the erased record combines and the job decodes in the model");
  post(job);

  // A stored record that decodes on its own, combined with an erased burst
  pkt = new_packet(k, -1, 1'b1);
  preset_record(pkt, RecValid, snr_for(k, 3 * k, 3.0));
  job = harq_job(1, pkt, 1, e, 4, 1'b1, 1'b1, 1'b1, 0.0, ChanZero);
  check(!job.flags[FlagSbDiscarded], "record combines with the erased burst in the model");
  post(job);
  wait_done(200_000);
endtask

// Redundancy versions that wrap the circular buffer of 3K positions

task test_db_rv_wrap();
  int k = 1088;
  int ncb_db = 3 * k;
  // {rv, E}: full buffer from rv 1 to 3, rv 1 ending exactly at Ncb, wrapping by one position
  // from rv 1 and rv 2, and the shortest burst from rv 3
  int cases[7][2] = '{
      '{1, 3 * 1088},
      '{2, 3 * 1088},
      '{3, 3 * 1088},
      '{1, 3 * 1088 - 816},
      '{1, 3 * 1088 - 816 + 1},
      '{2, 3 * 1088 - 1632 + 1},
      '{3, (6 * 1088 + 4) / 5}
  };
  wk_top_packet pkt;
  wk_top_job job;
  bus_setup(20, 10, 5, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 32);
  queue_setup(1, 32);
  service_on = 1'b1;
  check(ncb_db / 4 == 816 && 2 * ncb_db / 4 == 1632 && 3 * ncb_db / 4 == 2448,
        "k0 of K=1088 at 816, 1632 and 2448");
  foreach (cases[i]) begin
    int rv = cases[i][0];
    int e = cases[i][1];
    post(db_decode(i % 2, k, e, rv, 4, 1'b1, ChanAwgn, snr_for(k, e, 2.0), i));
    post(db_encode(1 - i % 2, k, e, rv, i, 2 * i));
  end

  // K=256 from rv 3: positions 576 to 767 and then 0 to 115, and the largest K
  post(db_decode(0, 256, 308, 3, 8, 1'b1, ChanAwgn, snr_for(256, 308, 3.0), 17));
  post(db_encode(1, 256, 308, 3, 5, 6));
  post(db_decode(1, 8192, 3 * 8192, 3, 2, 1'b0, ChanAwgn, snr_for(8192, 24576, 1.5), 18));
  post(db_encode(0, 8192, 3 * 8192, 3, 7, 9));

  // A wrapping burst combined with a stored record
  pkt = new_packet(k, -1, 1'b1);
  preset_record(pkt, RecValid, snr_fail(k, e_for_rate(k, 4)), e_for_rate(k, 4));
  job = harq_job(1, pkt, 3, 2 * k, 6, 1'b1, 1'b1, 1'b1, snr_for(k, 2 * k, 0.0));
  check(!job.flags[FlagSbDiscarded], "rv 3 burst wraps and is combined in the model");
  post(job);
  wait_done(400_000);
endtask

// The double-binary bank: defaults, read-back of both banks, commits while the other bank's
// jobs run, entries whose range and rules differ from the binary bank

task test_db_table_bank();
  int indices[9] = '{3, 6, 8, 13, 16, 31, 47, 95, 127};
  wk_top_job long_jobs[2];
  wk_top_job job;
  wk_top_fault monitor[2];
  logic [31:0] result;
  int p;
  int q[4];
  int differ = 0;
  bus_setup(20, 5, 5, 2);
  block_enable();
  for (int qq = 0; qq < NumQueues; qq++) queue_setup(qq, 16);
  service_on = 1'b1;

  // Both banks reset to their own defaults
  foreach (indices[i]) begin
    check_entry(indices[i], 1'b0, "default");
    check_entry(indices[i], 1'b1, "default");
    if (tbl_p[indices[i]] != db_tbl_p[indices[i]] || tbl_q[indices[i]] != db_tbl_q[indices[i]])
      differ++;
  end
  check(differ != 0, "the two default banks differ");

  // A binary commit while double-binary jobs decode
  long_jobs[0] = db_decode(0, 6144, 3 * 6144, 0, 6, 1'b0, ChanAwgn, snr_for(6144, 18432, 1.5), 3);
  long_jobs[1] = db_decode(1, 8192, 2 * 8192, 1, 4, 1'b0, ChanAwgn, snr_for(8192, 16384, 1.5), 4);
  monitor[0]   = watch_reads(long_jobs[0].in_addr, long_jobs[0].e);
  post(long_jobs[0]);
  post(long_jobs[1]);
  wait_beats(monitor[0], 1, 50_000, "first double-binary burst read");
  random_entry(1088, 1'b1, p, q);
  tbl_commit(16, p, q, result);
  check(record_cycle(0, long_jobs[0].index) == 0 && record_cycle(1, long_jobs[1].index) == 0,
        "binary entry committed while both double-binary jobs run");
  check_entry(16, 1'b0, "binary commit");
  check_entry(16, 1'b1, "binary commit");
  post(decode_job(2, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 5));
  post(encode_job(2, 1088, 2 * 1088, 1, 2, 3));
  post(db_decode(3, 1088, 2 * 1088, 2, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 6));
  post(db_encode(3, 1088, 2 * 1088, 3, 4, 5));
  wait_done(300_000);

  // A double-binary commit while binary jobs decode and a double-binary job of the same K is
  // already loading: that job keeps the entry it was validated with
  long_jobs[0] =
      decode_job(2, 6144, 3 * 6144 + 12, 1, 6, 1'b0, ChanAwgn, snr_for(6144, 18444, 1.5), 7);
  long_jobs[1] = db_decode(3, 2048, 3 * 2048, 2, 6, 1'b0, ChanAwgn, snr_for(2048, 6144, 1.5), 8);
  monitor[0] = watch_reads(long_jobs[0].in_addr, long_jobs[0].e);
  monitor[1] = watch_reads(long_jobs[1].in_addr, long_jobs[1].e);
  post(long_jobs[0]);
  post(long_jobs[1]);
  wait_beats(monitor[0], 1, 50_000, "first binary burst read");
  wait_beats(monitor[1], 1, 50_000, "first double-binary K=2048 burst read");
  random_db_entry(2048, p, q);
  tbl_commit(31, p, q, result, 1'b1);
  check(result[1] && result[2], "random double-binary entry commits as OK and CF");
  check(record_cycle(2, long_jobs[0].index) == 0 && record_cycle(3, long_jobs[1].index) == 0,
        "double-binary entry committed while both jobs run");
  check_entry(31, 1'b0, "double-binary commit");
  check_entry(31, 1'b1, "double-binary commit");
  post(db_decode(0, 2048, 2 * 2048, 0, 4, 1'b1, ChanAwgn, snr_for(2048, 4096, 2.0), 9));
  post(db_encode(0, 2048, 3 * 2048, 2, 10, 11));
  post(decode_job(1, 2048, 2 * 2048, 1, 4, 1'b1, ChanAwgn, snr_for(2048, 4096, 2.0), 12));
  wait_done(300_000);

  // Q[0] and Q[1] of different parity: a binary conflict, contention-free for couples
  tbl_commit(16, 3, '{0, 3, 1, 0}, result, 1'b1);
  check(result[1] && result[2], "double-binary P=3 Q=(0,3,1,0) at K=1088 commits as OK and CF");
  job = db_decode(0, 1088, 2 * 1088, 1, 6, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 13);
  check(!job.flags[FlagIlConflict], "model decodes the entry without IL_CONFLICT");
  post(job);
  post(db_encode(1, 1088, 3 * 1088, 0, 14, 15));
  wait_done(100_000);

  // P and Q must stay below N = K/2: P=545 and Q[0]=544 at K=1088 are refused, while the
  // same values are in range for the binary bank
  tbl_commit(16, 545, '{0, 0, 0, 0}, result, 1'b1);
  check(!result[1] && !result[2], "double-binary P=545 at K=1088 commits as not a bijection");
  post(table_invalid(2, OpDecode, 1088, 2 * 1088, 1'b1));
  post(table_invalid(2, OpEncode, 1088, 2 * 1088, 1'b1));
  post(decode_job(3, 1088, 2 * 1088, 2, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 16));
  wait_done(200_000);
  tbl_commit(16, 3, '{544, 3, 1, 0}, result, 1'b1);
  check(!result[1], "double-binary Q[0]=544 at K=1088 commits as not a bijection");
  tbl_commit(16, 2, '{0, 1, 2, 3}, result, 1'b1);
  check(!result[1], "double-binary P=2 commits as not a bijection");
  post(table_invalid(0, OpDecode, 1088, 3 * 1088, 1'b1));
  post(encode_job(1, 1088, 3 * 1088 + 12, 3, 0, 1));
  wait_done(200_000);

  // Defaults back in both banks
  tbl_restore(16);
  tbl_restore(16, 1'b1);
  tbl_restore(31, 1'b1);
  check_entry(16, 1'b0, "restored");
  check_entry(16, 1'b1, "restored");
  check_entry(31, 1'b1, "restored");
  post(db_decode(2, 1088, 2 * 1088, 3, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 17));
  wait_done(100_000);
endtask

// Error responses on double-binary jobs in every data phase, with double-binary decodes running
// on queue 3 throughout

task test_db_errors();
  wk_top_job job;
  wk_top_job stopped[$];
  wk_top_job olders[$];
  wk_top_fault causes[$];
  wk_top_packet pkt[2];
  addr_t rec;
  int k = 1088;
  int e = 2 * k;
  bus_setup(30, 10, 5, 2);
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 16, 32'h100, 1, 0, 32'h0);
  service_on = 1'b1;
  traffic_start(3, 6144, 1'b1);

  // Queue 0: SLVERR on a descriptor between two good jobs
  post(db_decode(0, k, e, 0, 4, 1'b1, ChanAwgn, snr_for(k, e, 2.0), 3));
  job = db_decode(0, k, e, 1, 4, 1'b1, ChanAwgn, snr_for(k, e, 2.0), 7);
  expect_fault(job, StatusDmaReadError, PhaseDescriptor, 1'b0);
  job.expect_tag = 1'b0;
  causes.push_back(add_fault(
                   1'b0,
                   dq_base[0] + addr_t'(dq_tail[0] * DescBytes),
                   dq_base[0] + addr_t'((dq_tail[0] + 1) * DescBytes),
                   1,
                   AxiRespSlvErr
                   ));
  stopped.push_back(job);
  olders.push_back(pending[0][$]);
  post(job);
  post(db_decode(0, 320, 2 * 320, 2, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 9));

  // Queue 1: DECERR on the second LLR burst of a full-length burst
  job = db_decode(1, k, 3 * k, 2, 4, 1'b1, ChanAwgn, snr_for(k, 3 * k, 2.0), 21);
  expect_fault(job, StatusDmaReadError, PhaseLlrRead, 1'b0);
  causes.push_back(add_fault(1'b0, job.in_addr, job.in_addr + addr_t'(job.e), 2, AxiRespDecErr));
  stopped.push_back(job);
  olders.push_back(null);
  post(job);
  post(db_decode(1, 256, 3 * 256, 3, 4, 1'b1, ChanAwgn, snr_for(256, 768, 2.0), 22));

  // Queue 2: SLVERR on the first decoded output burst
  job = db_decode(2, k, e, 0, 4, 1'b1, ChanRandom, 0.0, 5);
  expect_fault(job, StatusDmaWriteError, PhaseOutputWrite, 1'b1);
  causes.push_back(add_fault(
                   1'b1, job.out_addr, job.out_addr + addr_t'(job.out_bytes), 1, AxiRespSlvErr));
  stopped.push_back(job);
  olders.push_back(null);
  post(job);
  post(db_decode(2, 320, 2 * 320, 1, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 6));
  wait_done_except(3, 300_000);

  // Queue 0: payload read error of an encode, then a good encode
  job = db_encode(0, 8192, 3 * 8192, 3, 17, 30);
  expect_encode_fault(job, StatusDmaReadError, PhasePayloadRead);
  causes.push_back(payload_fault(job, 3, AxiRespDecErr));
  stopped.push_back(job);
  olders.push_back(null);
  post(job);
  post(db_encode(0, 1088, 2 * 1088, 2, 0, 0));

  // Queue 1: encoded output error on the fourth burst, then a good encode
  job = db_encode(1, 2048, 5000, 2, 9, 21);
  expect_encode_fault(job, StatusDmaWriteError, PhaseEncodedWrite);
  causes.push_back(output_fault(job, 4, AxiRespSlvErr));
  stopped.push_back(job);
  olders.push_back(null);
  post(job);
  post(db_encode(1, 576, 3 * 576, 1, 4, 4));

  // Queue 2: SLVERR on the record header read, after which the next job combines
  pkt[0] = new_packet(k, -1, 1'b1);
  preset_record(pkt[0], RecValid, snr_fail(k, 3 * k));
  rec = sb_addr(pkt[0].pid);
  job = harq_job(2, pkt[0], 2, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
  expect_record_fault(job, StatusDmaReadError, PhaseRecordRead, 1'b0);
  causes.push_back(add_fault(1'b0, rec, rec + SbHeaderBytes, 1, AxiRespSlvErr));
  stopped.push_back(job);
  olders.push_back(null);
  post(job);
  post(harq_job(2, pkt[0], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));

  // Queue 0: SLVERR on the second payload burst of a write-back tears the record
  pkt[1] = new_packet(k, -1, 1'b1);
  preset_record(pkt[1], RecValid, snr_fail(k, 3 * k));
  rec = sb_addr(pkt[1].pid);
  job = harq_job(0, pkt[1], 2, e, 4, 1'b0, 1'b1, 1'b1, snr_fail(k, e));
  check(job.rec_written, "write-back job fails in the model");
  expect_record_fault(job, StatusDmaWriteError, PhaseRecordWrite, 1'b1);
  causes.push_back(
      add_fault(1'b1, rec + SbHeaderBytes, rec + addr_t'(record_bytes(k, 1'b1)), 2, AxiRespSlvErr));
  expect_torn(pkt[1]);
  stopped.push_back(job);
  olders.push_back(pending[0].size() != 0 ? pending[0][$] : null);
  post(job);
  job = harq_job(0, pkt[1], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
  check(job.flags[FlagSbDiscarded], "torn record refused in the model");
  post(job);
  wait_done_except(3, 300_000);
  foreach (stopped[i]) begin
    check(causes[i].fired, $sformatf("%s: fault never reached the bus", stopped[i].name()));
    check_bound(stopped[i], causes[i].fire_cycle, olders[i]);
  end
  check(record_state(pkt[1]) == wk_model_dpi_pkg::RecordCrc,
        "record torn by the write error fails its CRC-32 in memory");
  traffic_stop();
  wait_done(300_000);
endtask

// Held responses of double-binary jobs end in TIMEOUT within the fault bound

task test_db_watchdog();
  int wdog = WdogLimitReset;
  wk_top_job stopped[4];
  wk_top_job olders[4];
  wk_top_fault holds[4];
  longint unsigned drained;
  logic [31:0] value;
  int k = 1088;
  bus_setup(20, 5, 5, 2);
  block_enable();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 16);
  reg_write(RegWdogLimit, wdog);
  service_on = 1'b1;
  traffic_start(3, 6144, 1'b1);

  // Held LLR read, held decoded output, held payload read, held encoded output
  stopped[0] = db_decode(0, k, 2 * k, 1, 4, 1'b1, ChanAwgn, snr_for(k, 2 * k, 2.0), 8);
  expect_fault(stopped[0], StatusTimeout, PhaseLlrRead, 1'b0);
  holds[0] = add_fault(1'b0, stopped[0].in_addr, stopped[0].in_addr + addr_t'(stopped[0].e), 2,
                       AxiRespOkay, 3 * wdog);
  stopped[1] = db_decode(1, k, 2 * k, 2, 4, 1'b1, ChanRandom, 0.0, 19);
  expect_fault(stopped[1], StatusTimeout, PhaseOutputWrite, 1'b1);
  stopped[1].flags[FlagWritesPending] = 1'b1;
  holds[1] = add_fault(
      1'b1,
      stopped[1].out_addr,
      stopped[1].out_addr + addr_t'(stopped[1].out_bytes),
      1,
      AxiRespOkay,
      4 * wdog
  );
  stopped[2] = db_encode(2, 8192, 2 * 8192, 1, 3, 3);
  expect_encode_fault(stopped[2], StatusTimeout, PhasePayloadRead);
  holds[2]   = payload_fault(stopped[2], 2, AxiRespOkay, 3 * wdog);
  stopped[3] = db_encode(0, 6144, 3 * 6144, 2, 5, 6);
  expect_encode_fault(stopped[3], StatusTimeout, PhaseEncodedWrite);
  stopped[3].flags[FlagWritesPending] = 1'b1;
  holds[3] = output_fault(stopped[3], 1, AxiRespOkay, 4 * wdog);
  for (int i = 0; i < 4; i++) begin
    int q = stopped[i].queue;
    olders[i] = pending[q].size() != 0 ? pending[q][$] : null;
    post(stopped[i]);
    if (i % 2 == 0)
      post(db_decode(q, 320, 3 * 320, i, 4, 1'b1, ChanAwgn, snr_for(320, 960, 2.0), i));
    else post(db_encode(q, 1088, 3 * 1088, i, i, 2 * i));
  end
  wait_done_except(3, 300_000);
  foreach (stopped[i]) begin
    longint unsigned written = record_cycle(stopped[i].queue, stopped[i].index);
    longint unsigned last = holds[i].last_beat_before(written);
    // A held B response starts the window no later than the response was due
    if (holds[i].is_write) last = holds[i].fire_cycle;
    check(holds[i].fired && last != 0 && written >= last + longint'(wdog), $sformatf(
          "%s: TIMEOUT record at %0d, window from %0d", stopped[i].name(), written, last));
    check_bound(stopped[i], last + longint'(wdog), olders[i]);
  end
  reg_read(RegWrDrain, value);
  if (cycle < holds[1].release_cycle || cycle < holds[3].release_cycle) begin
    check(value[3:0] != 0, $sformatf("WR_DRAIN reads %0d while B responses are held", value[3:0]));
  end
  wait_bits(RegWrDrain, 32'hF, 32'h0, 10 * wdog, "WR_DRAIN back to 0", drained);
  post(db_decode(1, k, 3 * k, 0, 4, 1'b1, ChanAwgn, snr_for(k, 3 * k, 2.0), 20));
  post(db_encode(0, 8192, 3 * 8192, 0, 0, 0));
  traffic_stop();
  wait_done(300_000);
  wait_released();
endtask

// Queue reset while a double-binary job decodes, with both codes running on other queues

task test_db_queue_reset();
  wk_top_job victim;
  wk_top_fault burst_seen;
  wk_top_fault output_seen;
  longint unsigned reset_cycle;
  longint unsigned seen;
  logic [31:0] value;
  int lines;
  bus_setup(20, 10, 5, 2);
  block_enable();
  queue_setup(0, 8, 32'h100, 1, 0, 32'h7);
  queue_setup(1, 8);
  queue_setup(2, 8);
  service_on = 1'b1;

  victim = db_decode(0, 6144, 3 * 6144, 0, 6, 1'b0, ChanAwgn, snr_for(6144, 18432, 2.0), 7);
  burst_seen = watch_reads(victim.in_addr, victim.e);
  output_seen = watch_writes(victim.out_addr, victim.out_bytes);
  lines = buffer_lines(victim.in_addr, victim.e);
  post(victim);
  post(db_decode(0, 1088, 2 * 1088, 1, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 2));
  post(db_encode(0, 576, 3 * 576, 2, 3, 4));
  for (int n = 0; n < 3; n++) begin
    post(db_decode(1, 1088, 2 * 1088, n, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), n));
    post(decode_job(2, 320, 3 * 320 + 12, n, 4, 1'b1, ChanAwgn, snr_for(320, 972, 2.0), 9 + n));
    post(db_encode(2, 2048, 2 * 2048, n + 1, n, 2 * n));
  end

  // The whole burst is in and the decode has run for a while
  wait_beats(burst_seen, lines, 100_000, "victim burst loaded");
  repeat (1500) @(posedge vif.clk);
  check(output_seen.beat_cycles.size() == 0, "victim still decoding at the reset");
  reg_read(qreg(0, QrStatus), value);
  check(value[15:8] != 0, $sformatf("queue 0 has jobs in flight before the reset (%08h)", value));
  queue_polled[0] = 1'b0;
  reg_write(qreg(0, QrCtrl), 32'h3);
  reset_cycle = lite.aw_cycle;
  wait_bits(qreg(0, QrStatus), 32'hC, 32'h4, 20_000, "queue 0 reset done", seen);
  check(seen <= reset_cycle + longint'(FaultBound), $sformatf(
        "queue 0 reset in mid decode took %0d cycles", seen - reset_cycle));
  note($sformatf("queue 0 reset took about %0d cycles", seen - reset_cycle));
  read_check(qreg(0, QrDqHead), 32'hFFF, 0, "DQ_HEAD cleared");
  read_check(qreg(0, QrCqProd), 32'hFFF, 0, "CQ_PROD cleared");
  read_check(RegWrDrain, 32'hF, 32'h0, "WR_DRAIN after a reset with no output write open");
  check(records_written_since(0, reset_cycle) == 0, $sformatf(
        "%0d records of queue 0 written after its reset", records_written_since(0, reset_cycle)));
  check(output_seen.beat_cycles.size() == 0, "no decoded output of the stopped victim");
  reg_write(qreg(0, QrStatus), 32'h4);
  reg_write(qreg(0, QrIntCause), 32'hF);
  queue_cleared(0);
  reg_write(qreg(0, QrCtrl), 32'h1);
  queue_polled[0] = 1'b1;

  // The queue runs again
  post(db_decode(0, 6144, 3 * 6144, 1, 6, 1'b0, ChanAwgn, snr_for(6144, 18432, 2.0), 8));
  post(db_encode(0, 1088, 3 * 1088, 0, 1, 2));
  post(decode_job(0, 1088, 2 * 1088, 3, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 10));
  wait_done(300_000);
endtask

// Global reset under double-binary traffic: a committed double-binary entry returns to its
// default, and the first access after the reset is taken at once

task test_db_global_reset();
  logic [31:0] id_value;
  logic [1:0] resp;
  logic [31:0] result;
  longint unsigned release_cycle;
  int p;
  int q[4];
  bus_setup(20, 10, 5, 2);
  block_enable();
  for (int qq = 0; qq < 3; qq++) queue_setup(qq, 8);
  service_on = 1'b1;
  random_db_entry(1088, p, q);
  tbl_commit(16, p, q, result, 1'b1);
  for (int n = 0; n < 3; n++) begin
    for (int qq = 0; qq < 3; qq++) begin
      int k = qq == 0 ? 6144 : 1088;
      post(db_decode(qq, k, 2 * k, n, 4, 1'b0, ChanAwgn, snr_for(k, 2 * k, 2.0), n + qq));
    end
    post(db_encode(1, 4096, 3 * 4096, n, n, n));
  end
  repeat (6000) @(posedge vif.clk);
  service_stop();
  check(jobs_pending() != 0, "jobs still in flight at the reset");
  for (int qq = 0; qq < NumQueues; qq++) begin
    queue_cleared(qq);
    queue_polled[qq] = 1'b0;
  end

  vif.rst_n <= 1'b0;
  repeat (10) @(posedge vif.clk);
  vif.rst_n <= 1'b1;
  @(posedge vif.clk);
  release_cycle  = vif.edges;
  lite.delay_max = 0;
  fork
    lite.read32(RegId, id_value, resp);
    reg_write(RegWdogLimit, 32'd1500);
  join
  check(resp == AxiRespOkay && id_value == BlockId, $sformatf(
        "ID read right after reset: %08h resp %0d", id_value, resp));
  check(lite.ar_cycle == release_cycle + 1,
        "register read accepted in the first cycle after reset");
  lite.delay_max = 2;
  read_check(RegWdogLimit, 32'hFFFF, 32'd1500, "WDOG_LIMIT written right after reset");
  read_check(RegCtrl, 32'h1, 32'h0, "CTRL reset");
  read_check(RegTblIndex, 32'hFF, 32'h0, "TBL_INDEX reset");
  for (int qq = 0; qq < NumQueues; qq++) begin
    read_check(qreg(qq, QrCtrl), 32'h3, 32'h0, "queue CTRL reset");
    read_check(qreg(qq, QrDqHead), 32'hFFF, 32'h0, "DQ_HEAD reset");
    read_check(qreg(qq, QrCqProd), 32'hFFF, 32'h0, "CQ_PROD reset");
  end
  read_check(RegWrDrain, 32'hF, 32'h0, "WR_DRAIN reset");
  repeat (100) @(posedge vif.clk);
  read_check(RegStatus, 32'h3, 32'h1, "block IDLE after reset");

  // Both banks hold their defaults again
  tbl_reset();
  check_entry(16, 1'b1, "after reset");
  check_entry(16, 1'b0, "after reset");

  // New jobs after the reset
  b_events.delete();
  for (int qq = 0; qq < NumQueues; qq++) consumed[qq] = 0;
  block_enable();
  queue_setup(1, 4);
  service_on = 1'b1;
  post(db_decode(1, 1088, 2 * 1088, 2, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 5));
  post(db_encode(1, 1088, 3 * 1088, 3, 6, 7));
  wait_done(100_000);
endtask

// Worked examples of the code definition: the block's encoded bits against the printed tables,
// and the default bank entries they use

// Bit n of a job's output, most significant bit first, as the block wrote it or as the model
// expects it
function bit out_bit(wk_top_job job, int n, bit model = 1'b0);
  logic [7:0] value = model ? job.expect_out[n/8] : mem_read_byte(job.out_addr + addr_t'(n / 8));
  return value[7-n%8];
endfunction

function int bit_reverse5(int col);
  int value = 0;
  for (int b = 0; b < 5; b++) value |= ((col >> b) & 1) << (4 - b);
  return value;
endfunction

// An encode job of the payload 0x00, 0x01, ... as the examples use it
function wk_top_job example_job(int q, int k, int e, int rv);
  wk_top_job job = db_encode(q, k, e, rv, 0, 0);
  int index = k / KStep - 1;
  int p;
  int qe[4];
  table_entry(1'b1, index, p, qe);
  for (int i = 0; i < (k - 24) / 8; i++) begin
    hq_payload[i] = 8'(i);
    mem_write_byte(job.in_addr + addr_t'(i), 8'(i));
  end
  wk_top_hq_encode(1, k, p, qe[0], qe[1], qe[2], qe[3], hq_payload, hq_cbits);
  wk_top_hq_rate_match(1, k, rv, e, hq_cbits, hq_bits);
  foreach (job.expect_out[i]) job.expect_out[i] = '0;
  for (int n = 0; n < e; n++) job.expect_out[n/8][7-n%8] = hq_bits[n][0];
  return job;
endfunction

// Checks the full buffer of rv 0 against an example: the redundancy of the first eight couples
// (row 0 of columns 0 to 15 of each parity stream) and the CRC-24 (row R-1, columns 8 to 31)
function void check_example(wk_top_job job, bit [7:0] y1, bit [7:0] w1, bit [7:0] y2, bit [7:0] w2,
                            logic [23:0] crc);
  int k = job.k;
  int rows = k / 32;
  for (int model = 1; model >= 0; model--) begin
    string who = model != 0 ? "model" : "block";
    int wrong = 0;
    logic [23:0] seen_crc;
    for (int j = 0; j < 8; j++) begin
      for (int member = 0; member < 2; member++) begin
        int v = rows * bit_reverse5(2 * j + member);
        bit want1 = member == 0 ? y1[j] : w1[j];
        bit want2 = member == 0 ? y2[j] : w2[j];
        if (out_bit(
                job, k + 2 * v, model != 0
            ) != want1 || out_bit(
                job, k + 2 * v + 1, model != 0
            ) != want2)
          wrong++;
      end
    end
    for (int i = 0; i < 24; i++) begin
      seen_crc[23-i] = out_bit(job, rows * bit_reverse5(8 + i) + rows - 1, model != 0);
    end
    check(wrong == 0, $sformatf(
          "%s, %s: %0d of 16 redundancy pairs differ from the example", job.name(), who, wrong));
    check(seen_crc == crc, $sformatf(
          "%s, %s: CRC-24 bits %06h, example %06h", job.name(), who, seen_crc, crc));
  end
endfunction

task test_db_spec_example();
  wk_top_job full[2];
  wk_top_job wrapped[2];
  bus_setup(20, 5, 5, 2);
  block_enable();
  queue_setup(0, 8);
  service_on = 1'b1;

  // Entries 3 and 8 of the double-binary bank
  check(db_tbl_p[3] == 15 && db_tbl_q[3] == '{2, 18, 82, 34}, "model entry 3 is the example's");
  check(db_tbl_p[8] == 23 && db_tbl_q[8] == '{2, 26, 266, 98}, "model entry 8 is the example's");
  check_entry(3, 1'b1, "example");
  check_entry(8, 1'b1, "example");

  full[0] = example_job(0, 256, 768, 0);
  full[1] = example_job(0, 576, 1728, 0);
  wrapped[0] = example_job(0, 256, 308, 3);
  wrapped[1] = example_job(0, 576, 692, 3);
  foreach (full[i]) post(full[i]);
  foreach (wrapped[i]) post(wrapped[i]);
  wait_done(100_000);

  // Tables of the examples, bit j of each column at position j
  check_example(full[0], 8'b0100_1011, 8'b0011_1001, 8'b0101_1110, 8'b1110_0101, 24'h89AA9F);
  check_example(full[1], 8'b0001_0111, 8'b1111_0010, 8'b1001_1010, 8'b1000_0110, 24'h28811D);

  // The rv 3 bursts start with W1[2] = 0 at k0 = 576 and 1296
  foreach (wrapped[i]) begin
    check(wrapped[i].expect_out[0][7] == 1'b0 && out_bit(wrapped[i], 0) == 1'b0, $sformatf(
          "%s: first burst bit is W1[2] = 0", wrapped[i].name()));
  end
endtask

// Directed sizes for the double-binary cover points that the other runs leave open: N mod 7 of
// 3 in a decode and an encode, and last sub-windows of 8, 28 and 16 couples with eight decoders

task test_db_cover();
  // K, N mod 7 and L' mod 32 of the eight-decoder build: 384 (3, 24), 640 (5, 8), 960 (4, 28),
  // 1280 (3, 16)
  int sizes[4] = '{384, 640, 960, 1280};
  wk_top_job job;
  int k;
  bus_setup(20, 10, 5, 2);
  block_enable();
  queue_setup(0, 16);
  queue_setup(1, 16);
  service_on = 1'b1;
  check((384 / 2) % 7 == 3 && (1280 / 2) % 7 == 3, "K=384 and 1280 have N mod 7 of 3");
  check((640 / 16) % 32 == 8 && (960 / 16) % 32 == 28, "K=640 and 960 end in 8 and 28 couples");
  foreach (sizes[i]) begin
    k = sizes[i];
    check(!db_refused(k), $sformatf("K=%0d has a circulation state", k));
    // Rate 1/3, which the model decodes, and rate 1/2 near its threshold, with early termination
    job = db_decode(i % 2, k, 3 * k, i % 4, 8, 1'b1, ChanAwgn, snr_for(k, 3 * k, 2.0), 5 * i);
    check(job.status == StatusOk, $sformatf("%s decodes in the model", job.name()));
    post(job);
    post(db_decode(
         1 - i % 2, k, 2 * k, (i + 2) % 4, 8, 1'b1, ChanAwgn, snr_for(k, 2 * k, 2.0), 5 * i + 1));
    post(db_encode(i % 2, k, encode_e(k, i % 3, 1'b1), i % 4, 3 * i, 7 * i));
  end
  wait_done(300_000);
endtask
