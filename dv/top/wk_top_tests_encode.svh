// Encode tests of the top-level testbench

task run_test_encode(input string name, output bit found);
  found = 1'b1;
  case (name)
    "encode": test_encode();
    "encode_loopback": test_encode_loopback();
    "encode_errors": test_encode_errors();
    "encode_queue_reset": test_encode_reset(1'b0);
    "encode_global_reset": test_encode_reset(1'b1);
    "encode_mixed": test_encode_mixed();
    "encode_random": test_encode_random(1'b0);
    "encode_random_errors": test_encode_random(1'b1);
    "perf_encode_6144": test_perf_encode(6144, 10);
    "perf_encode_512": test_perf_encode(512, 40);
    "perf_decode_encode": test_perf_decode_encode(6144, 6);
    default: found = 1'b0;
  endcase
endtask

// Encode jobs

function int encode_e(int k, int kind, bit code = 1'b0);
  case (kind)
    0: return (6 * k + 4) / 5;
    1: return ncb(k, code);
    default: return $urandom_range(ncb(k, code), (6 * k + 4) / 5);
  endcase
endfunction

// MAX_ITER and EARLY_TERM belong to decode jobs, so an encode job carries any value
function int encode_max_iter();
  int roll = $urandom_range(9);
  return roll == 0 ? 0 : roll == 1 ? $urandom_range(17, 31) : $urandom_range(1, 16);
endfunction

// An encode job with its payload in memory and its packed burst as the expected output
function wk_top_job encode_job(int q, int k, int e, int rv, int in_misalign = 0,
                               int out_misalign = 0, bit code = 1'b0);
  wk_top_job job = new();
  int index = k / KStep - 1;
  int bytes = (k - 24) / 8;
  int packed_bytes;
  int cf = 0;
  int p;
  int qe[4];
  job.queue = q;
  job.code = code;
  job.opcode = OpEncode;
  job.k = k;
  job.e = e;
  job.rv = rv;
  job.max_iter = encode_max_iter();
  job.early_term = 1'($urandom_range(1));
  job.ndi = 1'($urandom_range(1));
  job.tag = 16'($urandom());
  job.pid = 8'($urandom());
  job.seq = 16'($urandom());
  job.in_addr = alloc(bytes, in_misalign);
  job.out_bytes = (e + 7) / 8;
  job.out_addr = alloc(job.out_bytes, out_misalign);

  if (code) begin
    table_entry(1'b1, index, p, qe);
    packed_bytes = wk_top_enc_pkg::wk_top_enc_gen_code(1, k, rv, e, p, qe[0], qe[1], qe[2], qe[3],
                                                       int'($urandom()));
  end else begin
    packed_bytes = wk_top_enc_pkg::wk_top_enc_gen(
        k,
        rv,
        e,
        tbl_p[index],
        tbl_q[index][0],
        tbl_q[index][1],
        tbl_q[index][2],
        tbl_q[index][3],
        int'($urandom())
    );
  end
  check(packed_bytes == job.out_bytes, $sformatf(
        "model encodes K=%0d E=%0d rv=%0d into %0d bytes", k, e, rv, packed_bytes));
  for (int i = 0; i < bytes; i++) begin
    mem_write_byte(job.in_addr + addr_t'(i), 8'(wk_top_enc_pkg::wk_top_enc_payload(i)));
  end
  job.expect_out = new[job.out_bytes];
  for (int i = 0; i < job.out_bytes; i++)
  job.expect_out[i] = 8'(wk_top_enc_pkg::wk_top_enc_packed(i));

  // Record of an encode: OK, nothing decoded
  job.status = table_ok(code, index) ? StatusOk : StatusTableInvalid;
  job.detail = FieldNone;
  job.flags = '0;
  job.half_iters = '0;
  job.crc_rem = '0;
  job.check_output = table_ok(code, index);
  // IL_CONFLICT is defined for decodes only, so it is not checked on an encode. Every
  // double-binary bijection is contention-free, so those encodes carry no flag at all.
  if (!code) begin
    void'(wk_top_tbl_check(
        k, tbl_p[index], tbl_q[index][0], tbl_q[index][1], tbl_q[index][2], tbl_q[index][3], cf
    ));
    if (cf == 0) job.flag_mask[FlagIlConflict] = 1'b0;
  end
  allow(job.out_addr, job.out_bytes);
  return job;
endfunction

function int payload_bytes(wk_top_job job);
  return (job.k - 24) / 8;
endfunction

// A random encode job for a queue, for the random traffic runs
function wk_top_job random_encode_job(int q);
  int roll = $urandom_range(99);
  int k = 8192;
  int e;
  int rv = $urandom_range(3);
  int in_offset = $urandom_range(31);
  int out_offset = $urandom_range(31);
  bit code;
  if (roll < 25) k = 256;
  else if (roll < 45) k = 320;
  else if (roll < 75) k = KStep * $urandom_range(5, 40);
  else if (roll < 92) k = KStep * $urandom_range(41, 127);
  // A double-binary job moves off a K without a circulation state
  code = pick_code(db_refused(k) ? k + KStep : k);
  if (code && db_refused(k)) k = k + KStep;
  e = encode_e(k, $urandom_range(2), code);
  return encode_job(q, k, e, rv, in_offset, out_offset, code);
endfunction

// Turns an encode job into one that stops on a fault
function void expect_encode_fault(wk_top_job job, logic [7:0] status, logic [7:0] detail);
  job.status = status;
  job.detail = detail;
  job.check_output = 1'b0;
  job.flags = '0;
  job.half_iters = '0;
  job.crc_rem = '0;
endfunction

// Fault rules on the payload read and on the encoded output of a job
function wk_top_fault payload_fault(wk_top_job job, int nth, logic [1:0] resp, int hold = 0);
  return add_fault(1'b0, job.in_addr, job.in_addr + addr_t'(payload_bytes(job)), nth, resp, hold);
endfunction

function wk_top_fault output_fault(wk_top_job job, int nth, logic [1:0] resp, int hold = 0);
  return add_fault(1'b1, job.out_addr, job.out_addr + addr_t'(job.out_bytes), nth, resp, hold);
endfunction

// An error response for an encode job that is about to be posted, with its record: on the
// descriptor, the payload read or the encoded output. Gives null for any other job.
function wk_top_fault encode_fault(wk_top_job job, logic [1:0] resp);
  int q = job.queue;
  if (job.opcode != OpEncode) return null;
  case ($urandom_range(
      2
  ))
    0: begin
      expect_encode_fault(job, StatusDmaReadError, PhaseDescriptor);
      job.expect_tag = 1'b0;
      return add_fault(
          1'b0,
          dq_base[q] + addr_t'(dq_tail[q] * DescBytes),
          dq_base[q] + addr_t'((dq_tail[q] + 1) * DescBytes),
          1,
          resp
      );
    end
    1: begin
      expect_encode_fault(job, StatusDmaReadError, PhasePayloadRead);
      return payload_fault(job, 1, resp);
    end
    default: begin
      int nth = burst_blocks(job.out_addr, job.out_bytes) > 1 ? $urandom_range(1, 2) : 1;
      expect_encode_fault(job, StatusDmaWriteError, PhaseEncodedWrite);
      return output_fault(job, nth, resp);
    end
  endcase
endfunction

// Bursts of a buffer, which never cross a 128-byte boundary
function int burst_blocks(addr_t addr, int bytes);
  return int'(((addr + addr_t'(bytes - 1)) >> 7) - (addr >> 7)) + 1;
endfunction

// Read lines of a buffer, the fewest beats that can carry it
function int buffer_lines(addr_t addr, int bytes);
  return int'(((addr + addr_t'(bytes - 1)) >> 5) - (addr >> 5)) + 1;
endfunction

// A bijective entry drawn at random, contention-free or not
function void random_entry(int k, bit want_cf, output int p, output int q[4]);
  int ok = 0;
  int cf = 0;
  int tries = 0;
  do begin
    p = 2 * $urandom_range((k - 2) / 2) + 1;
    for (int r = 0; r < 4; r++) q[r] = $urandom_range(k - 1);
    ok = wk_top_tbl_check(k, p, q[0], q[1], q[2], q[3], cf);
    tries++;
  end while (!(ok > 0 && (cf != 0) == want_cf) && tries < 100_000);
  check(ok > 0 && (cf != 0) == want_cf, $sformatf("no random entry for K=%0d CF=%0b", k, want_cf));
endfunction

task tbl_restore(input int index, input bit bank = 1'b0);
  int p;
  int q[4];
  logic [31:0] result;
  if (bank) void'(wk_top_db_tbl_default(index, p, q[0], q[1], q[2], q[3]));
  else void'(wk_top_tbl_default(index, p, q[0], q[1], q[2], q[3]));
  tbl_commit(index, p, q, result, bank);
endtask

// Long decodes on one queue while the encode tests run, each checked bit for bit

bit traffic_on;
int traffic_running;

task decode_traffic(input int q, input int k, input bit code = 1'b0);
  traffic_running++;
  while (traffic_on) begin
    if (pending[q].size() < 2) begin
      int  rv = $urandom_range(3);
      int  offset = $urandom_range(31);
      real snr = snr_for(k, ncb(k, code), 1.5);
      post(decode_job(q, k, ncb(k, code), rv, 4, 1'b0, ChanAwgn, snr, offset, code));
    end
    repeat (200) @(posedge vif.clk);
  end
  traffic_running--;
endtask

task traffic_start(input int q, input int k, input bit code = 1'b0);
  traffic_on = 1'b1;
  fork
    automatic int qq = q;
    automatic int kk = k;
    automatic bit cc = code;
    decode_traffic(qq, kk, cc);
  join_none
  while (traffic_running == 0) @(posedge vif.clk);
endtask

task traffic_stop();
  traffic_on = 1'b0;
  while (traffic_running != 0) @(posedge vif.clk);
endtask

// Waits for the jobs of every polled queue but the one that carries the traffic
task wait_done_except(input int busy_queue, input longint unsigned limit);
  longint unsigned start = cycle;
  int left;
  do begin
    @(posedge vif.clk);
    left = 0;
    for (int q = 0; q < NumQueues; q++)
    if (queue_polled[q] && q != busy_queue) left += pending[q].size();
  end while (left != 0 && cycle - start < limit);
  if (left != 0) begin
    check(0, $sformatf("%0d jobs without a record after %0d cycles", left, limit));
    for (int q = 0; q < NumQueues; q++) begin
      if (q != busy_queue)
        foreach (pending[q][i]) note($sformatf("  waiting: %s", pending[q][i].name()));
    end
  end
endtask

// Encode jobs alone

task test_encode();
  wk_top_job job;
  logic [31:0] result;
  int p;
  int q[4];
  int k;
  int e;
  int in_offset;
  int out_offset;
  int sizes[3] = '{256, 320, 8192};
  int custom[$];
  addr_t top;
  wk_top_fault monitor;
  longint unsigned posted_at;
  bus_setup(20, 10, 5, 2);
  block_enable();
  queue_setup(0, 16);
  queue_setup(1, 16);
  service_on = 1'b1;

  // Spec example: K=256, rv=3, E=308 covers 585..779 and then 0..112
  post(encode_job(0, 256, 308, 3, 0, 0));

  // Every redundancy version with the smallest, the largest and a random E
  foreach (sizes[s]) begin
    for (int rv = 0; rv < 4; rv++) begin
      for (int kind = 0; kind < 3; kind++) begin
        if (sizes[s] == 8192 && kind != (rv + 1) % 3) continue;
        k = sizes[s];
        e = encode_e(k, kind);
        in_offset = $urandom_range(31);
        out_offset = $urandom_range(31);
        post(encode_job((rv + kind) % 2, k, e, rv, in_offset, out_offset));
      end
    end
  end

  // Random multiples of 64, and both ends of the misalignment range
  for (int n = 0; n < 8; n++) begin
    k = KStep * $urandom_range(4, 128);
    e = encode_e(k, n % 3);
    in_offset = n == 0 ? 31 : n == 1 ? 1 : $urandom_range(31);
    out_offset = n == 0 ? 1 : n == 1 ? 31 : $urandom_range(31);
    post(encode_job(n % 2, k, e, $urandom_range(3), in_offset, out_offset));
  end

  // Buffers that end exactly at the top of the address space
  job = encode_job(1, 320, 2 * 320, 1, 0, 0);
  top = 48'hFFFF_FFFF_FFFF - addr_t'(payload_bytes(job)) + 1;
  for (int i = 0; i < payload_bytes(job); i++) begin
    mem_write_byte(top + addr_t'(i), mem_read_byte(job.in_addr + addr_t'(i)));
  end
  job.in_addr  = top;
  job.out_addr = 48'hFFFF_FFFF_FFFF - addr_t'(job.out_bytes) + 1;
  allow(job.out_addr, job.out_bytes);
  post(job);
  wait_done(300_000);

  // Committed entries: two that are bijective but not contention-free, one random of each kind
  tbl_commit(127, 1, '{0, 1, 3, 0}, result);
  check(result[1] && !result[2], "K=8192 P=1 Q=(0,1,3,0) commits as OK and not CF");
  tbl_commit(4, 3, '{0, 3, 1, 0}, result);
  check(result[1] && !result[2], "K=320 P=3 Q=(0,3,1,0) commits as OK and not CF");
  custom = '{127, 4};
  for (int n = 0; n < 2; n++) begin
    int index;
    do index = $urandom_range(5, 126); while (index == 16);
    random_entry(KStep * (index + 1), n == 0, p, q);
    tbl_commit(index, p, q, result);
    check(result[1] && result[2] == (n == 0), $sformatf(
          "random entry %0d commits as OK, CF %0b", index, n == 0));
    custom.push_back(index);
  end
  foreach (custom[i]) begin
    k = KStep * (custom[i] + 1);
    for (int rv = 0; rv < 4; rv++) begin
      post(encode_job(
           rv % 2, k, encode_e(k, (rv + i) % 3), rv, $urandom_range(31), $urandom_range(31)));
    end
  end
  wait_done(200_000);

  // A commit while a job of that K runs changes the next job only
  job = encode_job(0, 8192, 3 * 8192 + 12, 2, 6, 6);
  monitor = payload_fault(job, 0, AxiRespOkay);
  posted_at = cycle;
  post(job);
  while (monitor.beat_cycles.size() == 0 && cycle < 3_000_000) @(posedge vif.clk);
  random_entry(8192, 1'b1, p, q);
  tbl_commit(127, p, q, result);
  note($sformatf(
       "entry 127 committed %0d cycles after the first payload beat", cycle - monitor.beat_cycles[0]
       ));
  check(record_cycle(0, job.index) < posted_at, "commit done while the K=8192 encode runs");
  post(encode_job(1, 8192, 3 * 8192 + 12, 2, 7, 7));
  wait_done(100_000);

  // An entry that is not a bijection stops the job with TABLE_INVALID
  tbl_commit(16, 2, '{0, 1, 2, 3}, result);
  check(!result[1], "K=1088 P=2 commits as not a bijection");
  job = encode_job(0, 1088, 2 * 1088, 0, 3, 5);
  check(job.status == StatusTableInvalid, "encode with an invalid entry expects TABLE_INVALID");
  post(job);
  wait_done(50_000);
  tbl_restore(16);
  post(encode_job(0, 1088, 2 * 1088, 2, 3, 5));

  // Encode descriptors that fail validation
  job   = encode_job(1, 1088, 3 * 1088 + 12, 0, 0, 0);
  job.e = 3 * 1088 + 13;
  expect_encode_fault(job, StatusDescInvalid, FieldE);
  post(job);
  job = encode_job(1, 1088, 2 * 1088, 0, 0, 0);
  job.harq = 1'b1;
  expect_encode_fault(job, StatusDescInvalid, FieldHarq);
  post(job);
  job = encode_job(1, 1088, 2 * 1088, 0, 0, 0);
  job.extra_word[3] = 32'h0000_0100;
  expect_encode_fault(job, StatusDescInvalid, FieldReserved);
  post(job);
  // Buffers one byte too long for the top of the address space, with the lengths of an encode
  job = encode_job(1, 1088, 2 * 1088, 0, 0, 0);
  job.in_addr = 48'hFFFF_FFFF_FFFF - addr_t'(payload_bytes(job)) + 2;
  expect_encode_fault(job, StatusDescInvalid, FieldAddress);
  post(job);
  job = encode_job(1, 1088, 2 * 1088 + 3, 0, 0, 0);
  job.out_addr = 48'hFFFF_FFFF_FFFF - addr_t'(job.out_bytes) + 2;
  expect_encode_fault(job, StatusDescInvalid, FieldAddress);
  post(job);
  post(encode_job(1, 1088, 2 * 1088, 3, 7, 9));
  wait_done(100_000);
  foreach (custom[i]) tbl_restore(custom[i]);
endtask

// Loopback: the block's encoded bits over the AWGN channel, decoded by the block

// A decode job of the burst that an encode job wrote, at a high SNR
function wk_top_job loopback_job(int q, wk_top_job enc, int max_iter, int misalign);
  wk_top_job job = new_job(q, enc.k, enc.e, enc.rv, max_iter, 1'b1, misalign);
  int index = enc.k / KStep - 1;
  int p;
  int qe[4];
  real snr = snr_for(enc.k, enc.e, 6.0);
  int seed = int'($urandom());
  int wrong = 0;
  int crc_pass;
  int rc;
  for (int i = 0; i < enc.out_bytes; i++) begin
    wk_top_enc_pkg::wk_top_enc_set_packed(i, int'(mem_read_byte(enc.out_addr + addr_t'(i))));
  end
  job.code = enc.code;
  if (enc.code) begin
    table_entry(1'b1, index, p, qe);
    rc = wk_top_enc_pkg::wk_top_enc_loopback_code(1, enc.k, enc.rv, enc.e, p, qe[0], qe[1], qe[2],
                                                  qe[3], snr, seed, max_iter, 1, nwin);
  end else begin
    rc = wk_top_enc_pkg::wk_top_enc_loopback(
        enc.k,
        enc.rv,
        enc.e,
        tbl_p[index],
        tbl_q[index][0],
        tbl_q[index][1],
        tbl_q[index][2],
        tbl_q[index][3],
        snr,
        seed,
        max_iter,
        1,
        nwin
    );
  end
  check(rc == enc.e, $sformatf("model refused the loopback of %s", enc.name()));
  for (int i = 0; i < enc.e; i++) begin
    mem_write_byte(job.in_addr + addr_t'(i), 8'(wk_top_enc_pkg::wk_top_enc_llr(i)));
  end

  // The model must give back the payload, or the loopback proves nothing
  crc_pass = wk_top_enc_pkg::wk_top_enc_res(ResCrcPass);
  job.expect_out = new[job.out_bytes];
  for (int i = 0; i < job.out_bytes; i++) begin
    job.expect_out[i] = 8'(wk_top_enc_pkg::wk_top_enc_decoded(i));
    if (job.expect_out[i] != mem_read_byte(enc.in_addr + addr_t'(i))) wrong++;
  end
  check(wrong == 0 && crc_pass != 0, $sformatf(
        "loopback of %s: model decodes %0d payload bytes wrong, CRC pass %0d",
        enc.name(),
        wrong,
        crc_pass
        ));

  job.half_iters = 8'(wk_top_enc_pkg::wk_top_enc_res(ResHalfIters));
  job.crc_rem = 24'(wk_top_enc_pkg::wk_top_enc_res(ResCrcRem));
  job.status = crc_pass != 0 ? StatusOk : StatusCrcFail;
  job.flags = '0;
  job.flags[FlagCrcPass] = crc_pass != 0;
  job.flags[FlagIlConflict] = wk_top_enc_pkg::wk_top_enc_res(ResConflict) != 0;
  job.detail = FieldNone;
  job.check_output = 1'b1;
  allow(job.out_addr, job.out_bytes);
  return job;
endfunction

task test_encode_loopback();
  int cases[8][3] = '{
      '{256, 780, 0},
      '{320, 640, 2},
      '{320, 972, 3},
      '{1088, 1306, 0},
      '{2048, 4000, 2},
      '{512, 1548, 3},
      '{6144, 18444, 1},
      '{8192, 16384, 3}
  };
  wk_top_job encodes[$];
  wk_top_job decode;
  logic [31:0] result;
  bit conflict;
  bus_setup(20, 10, 5, 2);
  block_enable();
  queue_setup(0, 16);
  queue_setup(1, 16);
  service_on = 1'b1;

  // K=320 runs on an entry that is not contention-free, so its decodes are serialized
  tbl_commit(4, 3, '{0, 3, 1, 0}, result);
  foreach (cases[i]) begin
    int in_offset = $urandom_range(31);
    int out_offset = $urandom_range(31);
    encodes.push_back(encode_job(0, cases[i][0], cases[i][1], cases[i][2], in_offset, out_offset));
    post(encodes[i]);
  end
  wait_done(200_000);
  foreach (encodes[i]) begin
    if (encodes[i].record[7:0] != StatusOk) continue;
    decode   = loopback_job(1, encodes[i], 8, $urandom_range(31));
    conflict = decode.flags[FlagIlConflict];
    check(conflict == (encodes[i].k == 320), $sformatf(
          "loopback decode of K=%0d flags IL_CONFLICT %0b", encodes[i].k, conflict));
    post(decode);
  end
  wait_done(400_000);
  tbl_restore(4);
endtask

// Error responses and timeouts of encode jobs, with decodes running on queue 3

task test_encode_errors();
  int wdog = WdogLimitReset;
  wk_top_job job;
  wk_top_job older;
  wk_top_job stopped[$];
  wk_top_job olders[$];
  wk_top_fault causes[$];
  wk_top_job late_read;
  wk_top_job late_write;
  wk_top_fault read_hold;
  wk_top_fault write_hold;
  longint unsigned drained;
  longint unsigned older_written;
  longint unsigned late_written;
  logic [31:0] value;

  bus_setup(30, 10, 5, 2);
  block_enable();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 16);
  reg_write(RegWdogLimit, wdog);
  service_on = 1'b1;
  traffic_start(3, 6144);

  // Queue 0: SLVERR on the first payload burst, then a good job
  job = encode_job(0, 1088, 2 * 1088, 1, 7, 3);
  expect_encode_fault(job, StatusDmaReadError, PhasePayloadRead);
  causes.push_back(payload_fault(job, 1, AxiRespSlvErr));
  stopped.push_back(job);
  olders.push_back(null);
  post(job);
  post(encode_job(0, 1088, 2 * 1088, 2, 0, 0));

  // Queue 1: DECERR on the third payload burst of the largest block
  job = encode_job(1, 8192, 3 * 8192 + 12, 3, 17, 30);
  expect_encode_fault(job, StatusDmaReadError, PhasePayloadRead);
  causes.push_back(payload_fault(job, 3, AxiRespDecErr));
  stopped.push_back(job);
  olders.push_back(null);
  post(job);
  post(encode_job(1, 320, 3 * 320 + 12, 3, 1, 2));
  wait_done_except(3, 200_000);

  // Queue 0: SLVERR on the first output burst, DECERR on the fourth of another job
  job = encode_job(0, 6144, 3 * 6144 + 12, 0, 0, 11);
  expect_encode_fault(job, StatusDmaWriteError, PhaseEncodedWrite);
  causes.push_back(output_fault(job, 1, AxiRespSlvErr));
  stopped.push_back(job);
  olders.push_back(null);
  post(job);
  job = encode_job(0, 2048, 5000, 2, 9, 21);
  expect_encode_fault(job, StatusDmaWriteError, PhaseEncodedWrite);
  causes.push_back(output_fault(job, 4, AxiRespDecErr));
  stopped.push_back(job);
  olders.push_back(pending[0][$]);
  post(job);
  post(encode_job(0, 256, 308, 3, 4, 4));

  // Queue 2: a payload error behind a long decode of the same queue
  older = decode_job(2, 6144, 3 * 6144 + 12, 0, 6, 1'b0, ChanAwgn, snr_for(6144, 18444, 1.5), 0);
  post(older);
  job = encode_job(2, 4096, 9000, 1, 13, 0);
  expect_encode_fault(job, StatusDmaReadError, PhasePayloadRead);
  causes.push_back(payload_fault(job, 2, AxiRespSlvErr));
  stopped.push_back(job);
  olders.push_back(older);
  post(job);
  post(encode_job(2, 512, 1000, 0, 0, 0));
  wait_done_except(3, 200_000);
  foreach (stopped[i]) begin
    check(causes[i].fired, $sformatf("%s: fault never reached the bus", stopped[i].name()));
    check_bound(stopped[i], causes[i].fire_cycle, olders[i]);
  end
  older_written = record_cycle(2, older.index);
  check(causes[$].fire_cycle < older_written, $sformatf(
        "payload error at %0d lands while the older decode runs (written at %0d)",
        causes[$].fire_cycle,
        older_written
        ));

  // Held payload read and held output response end in TIMEOUT
  late_read = encode_job(0, 8192, 2 * 8192, 1, 3, 3);
  expect_encode_fault(late_read, StatusTimeout, PhasePayloadRead);
  read_hold = payload_fault(late_read, 2, AxiRespOkay, 3 * wdog);
  post(late_read);
  post(encode_job(0, 1088, 2 * 1088, 0, 0, 0));
  late_write = encode_job(1, 6144, 3 * 6144 + 12, 2, 5, 6);
  expect_encode_fault(late_write, StatusTimeout, PhaseEncodedWrite);
  late_write.flags[FlagWritesPending] = 1'b1;
  write_hold = output_fault(late_write, 1, AxiRespOkay, 4 * wdog);
  post(late_write);
  post(encode_job(1, 1088, 3 * 1088 + 12, 1, 0, 0));
  wait_done_except(3, 200_000);
  foreach (finished[i]) begin
    if (finished[i] == late_read || finished[i] == late_write) begin
      wk_top_fault fault = finished[i] == late_read ? read_hold : write_hold;
      longint unsigned written = record_cycle(finished[i].queue, finished[i].index);
      longint unsigned last = fault.last_beat_before(written);
      if (finished[i] == late_read) begin
        check(last != 0 && written >= last + longint'(wdog), $sformatf(
              "%s: TIMEOUT record at %0d, %0d cycles after the last beat at %0d",
              finished[i].name(),
              written,
              written - last,
              last
              ));
      end else begin
        // The first B response is held, so the window starts no later than that response was due
        last = fault.fire_cycle;
      end
      check_bound(finished[i], last + longint'(wdog));
    end
  end
  late_written = record_cycle(1, late_write.index);
  check(write_hold.fired && late_written < write_hold.release_cycle, $sformatf(
        "TIMEOUT record at %0d, held B response released at %0d",
        late_written,
        write_hold.release_cycle
        ));
  if (cycle < write_hold.release_cycle) begin
    reg_read(RegWrDrain, value);
    check(value[3:0] != 0, $sformatf("WR_DRAIN reads %0d while a B response is held", value[3:0]));
  end
  wait_bits(RegWrDrain, 32'hF, 32'h0, 8 * wdog, "WR_DRAIN back to 0", drained);
  post(encode_job(1, 256, 780, 0, 0, 0));
  traffic_stop();
  wait_done(200_000);
endtask

// Queue reset or global reset in each phase of an encode job

task test_encode_reset(input bit global_reset, input bit code = 1'b0);
  string phase_names[3] = '{"payload read", "encode", "encoded output"};
  bus_setup(20, 10, 5, 2);
  block_enable();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;
  for (int phase = 0; phase < 3; phase++) begin
    wk_top_job victim;
    wk_top_job second;
    wk_top_job other;
    wk_top_fault rule;
    wk_top_fault output_seen;
    longint unsigned start = cycle;
    longint unsigned reset_cycle;
    longint unsigned seen;
    logic [31:0] value;
    int lines;

    note($sformatf("reset in the %s phase", phase_names[phase]));
    if (!global_reset) traffic_start(3, 6144, code);
    else
      post(decode_job(
           3,
           6144,
           ncb(
               6144, code
           ),
           1,
           4,
           1'b0,
           ChanAwgn,
           snr_for(
               6144, ncb(6144, code), 1.5
           ),
           7,
           code
           ));

    // rv=2 starts in the parity part, which waits for the whole of encoder 2
    victim = encode_job(0, 8192, ncb(8192, code), 2, 5, 9, code);
    lines  = buffer_lines(victim.in_addr, payload_bytes(victim));
    case (phase)
      0: rule = payload_fault(victim, 2, AxiRespOkay, 8000);
      1: rule = payload_fault(victim, 0, AxiRespOkay);
      default: rule = output_fault(victim, 1, AxiRespOkay, 8000);
    endcase
    output_seen = output_fault(victim, 0, AxiRespOkay);
    second = encode_job(0, 1088, 2 * 1088, 1, 2, 2, code);
    other = encode_job(1, 2048, ncb(2048, code), phase, 3, 4, code);
    queue_polled[0] = 1'b0;
    // The other queue's job takes the second payload buffer, and the second job of queue 0 waits
    post(victim);
    post(other);
    post(second);
    case (phase)
      1: while (rule.beat_cycles.size() < lines && cycle - start < 100_000) @(posedge vif.clk);
      default: while (!rule.fired && cycle - start < 100_000) @(posedge vif.clk);
    endcase
    check(phase == 1 ? rule.beat_cycles.size() >= lines : rule.fired, $sformatf(
          "%s reached the %s phase", victim.name(), phase_names[phase]));
    if (phase == 1) begin
      check(output_seen.beat_cycles.size() == 0, $sformatf(
            "%s: no encoded output response before the reset", victim.name()));
    end

    if (global_reset) begin
      service_stop();
      for (int q = 0; q < NumQueues; q++) begin
        queue_cleared(q);
        queue_polled[q] = 1'b0;
      end
      vif.rst_n <= 1'b0;
      repeat (10) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      @(posedge vif.clk);
      read_check(RegCtrl, 32'h1, 32'h0, "CTRL reset");
      for (int q = 0; q < NumQueues; q++) begin
        read_check(qreg(q, QrCtrl), 32'h3, 32'h0, "queue CTRL reset");
        read_check(qreg(q, QrCqProd), 32'hFFF, 32'h0, "CQ_PROD reset");
      end
      read_check(RegWrDrain, 32'hF, 32'h0, "WR_DRAIN reset");
      repeat (100) @(posedge vif.clk);
      read_check(RegStatus, 32'h3, 32'h1, "block IDLE after reset");
      tbl_reset();
      b_events.delete();
      for (int q = 0; q < NumQueues; q++) consumed[q] = 0;
      block_enable();
      for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
      service_on = 1'b1;
    end else begin
      reg_write(qreg(0, QrCtrl), 32'h3);
      reset_cycle = lite.aw_cycle;
      wait_bits(qreg(0, QrStatus), 32'h4, 32'h4, 20_000, "queue 0 RESET_DONE", seen);
      check(seen <= reset_cycle + longint'(FaultBound), $sformatf(
            "queue 0 reset in the %s phase took %0d cycles", phase_names[phase], seen - reset_cycle
            ));
      note($sformatf("queue 0 reset took about %0d cycles", seen - reset_cycle));
      read_check(qreg(0, QrDqHead), 32'hFFF, 0, "DQ_HEAD cleared");
      read_check(qreg(0, QrCqProd), 32'hFFF, 0, "CQ_PROD cleared");
      check(records_written_since(0, reset_cycle) == 0, $sformatf(
            "%0d records of queue 0 written after its reset", records_written_since(0, reset_cycle)
            ));
      reg_write(qreg(0, QrStatus), 32'h4);
      reg_write(qreg(0, QrIntCause), 32'hF);
      queue_cleared(0);
      reg_write(qreg(0, QrCtrl), 32'h1);
      queue_polled[0] = 1'b1;
      traffic_stop();
    end

    // The queue runs again, with an encode and a decode
    post(encode_job(0, 8192, ncb(8192, code), 2, 5, 9, code));
    post(encode_job(0, 320, 2 * 320, phase, 30, 1, code));
    post(decode_job(1, 1088, 2 * 1088, phase, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 5, code
         ));
    wait_done(300_000);
    wait_released();
    read_check(RegWrDrain, 32'hF, 32'h0, "WR_DRAIN after the held response");
  end
endtask

// Encodes and decodes on one queue, completion order and encodes passing a waiting decode

task test_encode_mixed();
  int sizes[5] = '{256, 1088, 320, 6144, 512};
  wk_top_job decodes[3];
  wk_top_job passing;
  wk_top_fault monitor;
  longint unsigned last_write;
  longint unsigned second_written;
  longint unsigned previous;
  int k;
  bus_setup(20, 10, 5, 2);
  block_enable();
  queue_setup(0, 16);
  queue_setup(1, 16);
  queue_setup(2, 8);
  service_on = 1'b1;

  // Queue 0 alternates, queue 1 decodes beside it
  for (int n = 0; n < 12; n++) begin
    k = sizes[n%5];
    if (n % 2 == 0) post(encode_job(0, k, encode_e(k, n % 3), n % 4, n, 31 - n));
    else post(random_decode(0, k));
    if (n % 3 == 0) post(random_decode(1, sizes[(n+2)%5]));
  end
  wait_done(400_000);
  previous = 0;
  foreach (finished[i]) begin
    if (finished[i].queue == 0) begin
      longint unsigned written = record_cycle(0, finished[i].index);
      check(written > previous, $sformatf(
            "%s: record at %0d, after the one before at %0d", finished[i].name(), written, previous
            ));
      previous = written;
    end
  end

  // Three long decodes fill both input buffers, so the third waits while the encode runs
  for (int n = 0; n < 3; n++) begin
    decodes[n] =
        decode_job(2, 6144, 3 * 6144 + 12, n, 6, 1'b0, ChanAwgn, snr_for(6144, 18444, 1.5), n);
    post(decodes[n]);
  end
  passing = encode_job(2, 1088, 2 * 1088, 1, 5, 9);
  monitor = output_fault(passing, 0, AxiRespOkay);
  post(passing);
  wait_done(300_000);
  last_write = monitor.beat_cycles.size() != 0 ? monitor.beat_cycles[$] : 0;
  second_written = record_cycle(2, decodes[1].index);
  check(last_write != 0 && last_write < second_written, $sformatf(
        "encode output done at %0d, second decode written at %0d", last_write, second_written));
  check(record_cycle(2, passing.index) > record_cycle(2, decodes[2].index),
        "encode record written after the older decode");
endtask

// Random encodes and decodes on every queue, with error responses on some encodes

task test_encode_random(input bit with_faults);
  int jobs_per_queue = 8;
  int posters;
  wk_top_job faulted[$];
  wk_top_job older_jobs[$];
  wk_top_fault causes[$];
  void'($value$plusargs("jobs=%d", jobs_per_queue));
  bus_setup($urandom_range(10, 80), $urandom_range(40), $urandom_range(30), 3);
  note($sformatf(
       "read latency %0d, backpressure %0d%%, response gaps %0d%%",
       read_latency,
       backpressure_pct,
       response_gap_pct
       ));
  block_enable();
  for (int q = 0; q < NumQueues; q++) begin
    // Timed faults need a ring entry per job, since a full ring or a reused entry moves records
    int size = with_faults ? jobs_per_queue + 8 : $urandom_range(3, 12);
    int prio = $urandom_range(1) ? 32'h101 : 32'h100 * $urandom_range(1, 4);
    queue_setup(q, size, prio);
  end
  service_on = 1'b1;
  posters = NumQueues;
  for (int q = 0; q < NumQueues; q++) begin
    fork
      automatic int qq = q;
      begin
        for (int n = 0; n < jobs_per_queue; n++) begin
          wk_top_job job;
          if ($urandom_range(99) < 50) begin
            job = random_encode_job(qq);
            if (with_faults && $urandom_range(99) < 30) begin
              logic [1:0] resp = $urandom_range(1) ? AxiRespSlvErr : AxiRespDecErr;
              causes.push_back(encode_fault(job, resp));
              faulted.push_back(job);
              older_jobs.push_back(pending[qq].size() != 0 ? pending[qq][$] : null);
            end
          end else begin
            int roll = $urandom_range(99);
            job = random_decode(qq, roll < 40 ? 256 : roll < 70 ? 320 : roll < 92 ? 1088 : 6144);
          end
          post(job);
          repeat ($urandom_range(300)) @(posedge vif.clk);
        end
        posters--;
      end
    join_none
  end
  while (posters != 0) @(posedge vif.clk);
  wait_done(600_000);
  foreach (faulted[i]) begin
    check(causes[i].fired, $sformatf("%s: fault never reached the bus", faulted[i].name()));
    check_bound(faulted[i], causes[i].fire_cycle, older_jobs[i]);
  end
  note($sformatf("%0d encode jobs stopped on an injected error", faulted.size()));
endtask

// Throughput of back-to-back encodes

task test_perf_encode(input int k, input int count, input bit code = 1'b0);
  wk_top_job jobs[$];
  int bad = 0;
  longint unsigned first;
  longint unsigned last;
  real rate;
  bus_setup(80, 0, 0, 0);
  poll_gap = 64;
  block_enable();
  queue_setup(0, 64);
  service_on = 1'b1;
  for (int n = 0; n < count; n++) jobs.push_back(encode_job(0, k, ncb(k, code), 0, 0, 0, code));
  foreach (jobs[i]) post(jobs[i]);
  wait_done(longint'(count) * longint'(k) * 4 + 100_000);
  first = record_cycle(0, jobs[1].index);
  last  = record_cycle(0, jobs[count-1].index);
  check(first != 0 && last > first, "records of the throughput run seen");
  foreach (jobs[i]) if (!jobs[i].done || jobs[i].record[7:0] != jobs[i].status) bad++;
  if (bad != 0) begin
    $display("perf %sencode K=%0d rate 1/3: not measured, %0d of %0d jobs did not end as expected",
             code_label(code), k, bad, count);
    if (code) check(0, $sformatf("double-binary encode K=%0d: %0d jobs ended otherwise", k, bad));
  end else if (last > first) begin
    rate = real'(k) * real'(count - 2) / real'(last - first);
    $display(
        "perf %sencode K=%0d rate 1/3: %0.3f encoded information bits per clock over %0d jobs %s",
        code_label(code), k, rate, count - 2, "(no target)");
  end
endtask

// Decode throughput with an encode on another queue during every decode

task test_perf_decode_encode(input int k, input int count);
  wk_top_job jobs[$];
  int bad = 0;
  longint unsigned first;
  longint unsigned last;
  real rate;
  int encoded = 0;
  bus_setup(80, 0, 0, 0);
  poll_gap = 64;
  block_enable();
  queue_setup(0, 32);
  queue_setup(1, 32);
  service_on = 1'b1;
  for (int n = 0; n < count; n++) begin
    jobs.push_back(decode_job(
                   0, k, 3 * k + 12, 0, 6, 1'b0, ChanAwgn, snr_for(k, 3 * k + 12, 1.0), n % 32));
  end
  foreach (jobs[i]) post(jobs[i]);

  // Encode n goes in once decode n-1 has its record, so one runs beside every decode
  for (int n = 0; n < count; n++) begin
    if (n > 0) begin
      while (record_cycle(0, jobs[n-1].index) == 0 && cycle < 3_000_000) @(posedge vif.clk);
    end
    post(encode_job(1, k, 3 * k + 12, n % 4, n, 2 * n));
    encoded++;
  end
  wait_done(longint'(count) * longint'(k) * 4 + 100_000);
  first = record_cycle(0, jobs[1].index);
  last  = record_cycle(0, jobs[count-1].index);
  check(first != 0 && last > first, "records of the throughput run seen");
  foreach (jobs[i]) if (!jobs[i].done || jobs[i].record[7:0] != jobs[i].status) bad++;
  foreach (finished[i]) begin
    if (finished[i].queue == 1 && finished[i].record[7:0] != finished[i].status) bad++;
  end
  if (bad != 0) begin
    $display("perf K=%0d with encodes beside: not measured, %0d jobs did not end as expected", k,
             bad);
  end else if (last > first) begin
    rate = real'(k) * real'(count - 2) / real'(last - first);
    $display("perf K=%0d with %0d encodes beside: %0.3f decoded bits per clock over %0d jobs %s",
             k, encoded, rate, count - 2, "(target 1.00)");
    check(rate >= 1.0, $sformatf("K=%0d with encodes beside: %0.3f, below 1.00", k, rate));
  end
endtask
