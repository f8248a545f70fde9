// Log-MAP mode at the top level: decodes of both codes, mixed traffic, HARQ, validation, faults,
// resets, CAPS and throughput, each checked bit for bit against the model

task run_test_lm(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lm_decode": test_lm_decode(1'b0);
    "lm_db_decode": test_lm_decode(1'b1);
    "lm_random_mixed": begin
      hr_reorder_on();
      lm_pct = 50;
      test_random();
    end
    "lm_random_errors": begin
      hr_reorder_on();
      lm_pct = 50;
      test_random(1'b1);
    end
    "lm_harq_ir": test_lm_harq_ir(1'b0);
    "lm_db_harq_ir": test_lm_harq_ir(1'b1);
    "lm_harq_mode_change": test_lm_harq_mode_change();
    "lm_validation": test_lm_validation();
    "lm_errors": begin
      lm_pct = 100;
      test_errors();
    end
    "lm_db_errors": begin
      lm_pct = 100;
      test_db_errors();
    end
    "lm_watchdog": begin
      lm_pct = 100;
      test_watchdog();
    end
    "lm_queue_reset": begin
      lm_pct = 100;
      test_queue_reset();
    end
    "lm_global_reset": begin
      lm_pct = 100;
      test_global_reset();
    end
    "lm_db_queue_reset": begin
      lm_pct = 100;
      test_db_queue_reset();
    end
    "lm_db_global_reset": begin
      lm_pct = 100;
      test_db_global_reset();
    end
    "lm_hr_output": test_lm_held(HrOutput);
    "lm_hr_record_write": test_lm_held(HrRecordWrite);
    "lm_caps": test_lm_caps();
    "lm_clocks": test_lm_clocks();
    "lm_perf_6144": test_perf(6144, 6, 1.0, 1'b0, 1'b1);
    "lm_perf_512": test_perf(512, 14, 0.45, 1'b0, 1'b1);
    "lm_db_perf_6144": test_perf(6144, 6, 1.0, 1'b1, 1'b1);
    "lm_db_perf_512": test_perf(512, 14, 0.45, 1'b1, 1'b1);
    default: found = 1'b0;
  endcase
endtask

// The same burst as the job just built, decoded in the other mode into its own output buffer.
// Must follow the job's decode_job call, whose circular buffer the model still holds.
function wk_top_job mode_twin(wk_top_job job, int q);
  wk_top_job twin = new_job(q, job.k, job.e, job.rv, job.max_iter, job.early_term);
  twin.code = job.code;
  twin.log_map = !job.log_map;
  twin.in_addr = job.in_addr;
  wk_top_cb_copy(hq_cb);
  expect_mode_decode(twin);
  return twin;
endfunction

function bit same_result(wk_top_job a, wk_top_job b);
  if (a.status != b.status || a.half_iters != b.half_iters || a.crc_rem != b.crc_rem) return 1'b0;
  foreach (a.expect_out[i]) if (a.expect_out[i] != b.expect_out[i]) return 1'b0;
  return 1'b1;
endfunction

// Log-MAP decodes of one code, each beside the max-log decode of its own burst

typedef struct {
  int k;
  int rate;
  int rv;
  int max_iter;
  bit early_term;
  real margin;
  channel_e channel;
} lm_case_t;

task test_lm_decode(input bit code);
  lm_case_t cases[$];
  wk_top_job job;
  wk_top_job twin;
  int differ = 0;
  int passed_lm = 0;
  bus_setup(30, 10, 5, 2);
  block_enable();
  queue_setup(0, 16);
  queue_setup(1, 16);
  queue_setup(2, 16);
  service_on = 1'b1;

  // K, rate, rv, iterations, early termination, Eb/N0 margin and channel. Some pass and some
  // fail their CRC in both modes.
  cases = '{
      '{6144, 0, 0, 6, 1'b0, 1.5, ChanAwgn},
      '{6144, 3, 0, 8, 1'b1, 3.0, ChanAwgn},
      '{2048, 0, 2, 8, 1'b1, 1.5, ChanAwgn},
      '{256, 0, 0, 16, 1'b1, 1.5, ChanAwgn},
      '{256, 4, 0, 8, 1'b0, 4.0, ChanAwgn},
      '{1088, 1, 3, 4, 1'b1, 2.5, ChanAwgn},
      '{1088, 2, 2, 6, 1'b0, -1.0, ChanAwgn},
      '{8192, 4, 0, 3, 1'b1, 4.0, ChanAwgn},
      '{512, 1, 0, 5, 1'b1, -0.5, ChanAwgn},
      '{320, 1, 1, 3, 1'b0, 0.0, ChanSaturated},
      '{320, 1, 0, 3, 1'b0, 0.0, ChanRandom},
      '{576, 0, 3, 8, 1'b1, 0.0, ChanZero}
  };

  // Each log-MAP job is followed by its max-log twin, on the same queue or the next one
  foreach (cases[i]) begin
    lm_case_t c = cases[i];
    int e = e_for_rate(c.k, c.rate, code);
    real snr = snr_for(c.k, e, c.margin);
    job  = decode_job(i % 3, c.k, e, c.rv, c.max_iter, c.early_term, c.channel, snr, i, code, 1);
    twin = mode_twin(job, (i + i % 2) % 3);
    if (!same_result(job, twin)) differ++;
    if (job.status == StatusOk) passed_lm++;
    post(job);
    post(twin);
    note($sformatf(
         "%s: model status %0d after %0d half-iterations, max-log twin status %0d after %0d",
         job.name(),
         job.status,
         job.half_iters,
         twin.status,
         twin.half_iters
         ));
  end
  check(differ > 0, "the model's log-MAP and max-log decodes differ on at least one burst");
  check(passed_lm > 0 && passed_lm < cases.size(), $sformatf(
        "%0d of %0d log-MAP decodes pass their CRC in the model", passed_lm, cases.size()));
  note($sformatf("%0d of %0d bursts decode differently in the two modes", differ, cases.size()));
  wait_done(600_000);
endtask

// Incremental redundancy in log-MAP mode

// Versions a process needs in the model in one mode, 0 when four do not decode
function int lm_ir_steps(wk_top_packet pkt, int e, real snr, int seed, int max_iter, bit log_map);
  int order[4] = '{0, 2, 1, 3};
  int index = pkt.k / KStep - 1;
  int p;
  int q[4];
  table_entry(pkt.code, index, p, q);
  for (int n = 0; n < 4; n++) begin
    int half_iters;
    int crc_pass;
    int crc_rem;
    int conflict;
    packet_burst(pkt, order[n], e, snr, ChanAwgn, seed + n, LlrScaleLogMap);
    void'(wk_top_hq_record_load(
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
    ));
    void'(wk_model_dpi_pkg::wk_dpi_decode_mode(
        int'(pkt.code),
        int'(log_map),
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

task test_lm_harq_ir(input bit code);
  int k = 1088;
  int e = e_for_rate(k, 4, code);
  int order[4] = '{0, 2, 1, 3};
  int seed = code ? 7700 : 7500;
  int best = 0;
  real snr = 0.0;
  string label = code_label(code);
  wk_top_packet pkt;
  wk_top_job job;
  bus_setup(30, 10, 5, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 8);
  queue_setup(1, 8);
  service_on = 1'b1;

  // The SNR at which the log-MAP model needs the most versions
  pkt = new_packet(k, -1, code);
  for (int step = 0; step <= 40 && best < 4; step++) begin
    real margin = -6.0 + 0.25 * real'(step);
    int  steps = lm_ir_steps(pkt, e, snr_for(k, e, margin), seed, 8, 1'b1);
    if (steps > best) begin
      best = steps;
      snr  = snr_for(k, e, margin);
    end
  end
  note($sformatf(
       "%sK=%0d E=%0d decodes in log-MAP mode after %0d versions at Es/N0 %0.2f dB",
       label,
       k,
       e,
       best,
       snr
       ));
  check(best >= 2, "the model finds an SNR where rv 0 fails and a combination decodes");

  // One version at a time, each written record checked before the next job reads it
  for (int n = 0; n < 4; n++) begin
    job = harq_job(n % 2, pkt, order[n], e, 8, 1'b1, n > 0, 1'b1, snr, ChanAwgn, seed + n, 0, 1);
    if (n < best) begin
      check(job.status == (n == best - 1 ? StatusOk : StatusCrcFail), $sformatf(
            "rv %0d: model status %0d", order[n], job.status));
    end
    check(!job.flags[FlagSbDiscarded], $sformatf("rv %0d combines in the model", order[n]));
    post(job);
    wait_done(100_000);
  end

  // K=256 with rv 3 first, whose burst wraps, at the full rate-1/3 length
  k   = 256;
  e   = ncb(k, code);
  snr = snr_fail(k, e);
  pkt = new_packet(k, -1, code);
  job = harq_job(0, pkt, 3, e, 4, 1'b0, 1'b0, 1'b1, snr, ChanAwgn, -1, 0, 1);
  check(job.rec_written, "K=256 rv 3 alone fails in the model");
  post(job);
  wait_done(50_000);
  job = harq_job(1, pkt, 1, e, 4, 1'b0, 1'b1, 1'b1, snr, ChanAwgn, -1, 0, 1);
  post(job);
  wait_done(50_000);
endtask

// One process whose transmissions change mode, in both codes, and two processes of different
// modes decoded back to back. Every burst is at the log-MAP scale, so only the mode changes.

task test_lm_harq_mode_change();
  int modes[4] = '{0, 1, 0, 1};
  int order[4] = '{0, 2, 1, 3};
  wk_top_packet pkt;
  wk_top_packet other;
  wk_top_job job;
  bus_setup(30, 10, 5, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 8);
  queue_setup(1, 8);
  service_on = 1'b1;

  for (int code = 0; code < 2; code++) begin
    int k = code != 0 ? 2048 : 1088;
    int e = e_for_rate(k, 3, 1'(code));
    pkt = new_packet(k, -1, 1'(code));
    for (int n = 0; n < 4; n++) begin
      real snr = snr_for(k, e, n < 2 ? -4.0 : -1.0);
      bit  early_term = n % 2 == 0;
      job = harq_job(
          n % 2,
          pkt,
          order[n],
          e,
          6,
          early_term,
          n > 0,
          1'b1,
          snr,
          ChanAwgn,
          -1,
          n,
          modes[n],
          LlrScaleLogMap
      );
      if (n == 0) check(job.rec_written, $sformatf("%s fails and writes back", job.name()));
      check(!job.flags[FlagSbDiscarded], $sformatf("%s combines in the model", job.name()));
      note($sformatf("%s: model status %0d", job.name(), job.status));
      post(job);
      wait_done(100_000);
    end
  end

  // Two processes, one in each mode, posted back to back on both queues
  pkt   = new_packet(1088);
  other = new_packet(1088, -1, 1'b1);
  for (int n = 0; n < 3; n++) begin
    int  e = e_for_rate(1088, 2);
    real snr = snr_for(1088, e, -2.5);
    job = harq_job(0, pkt, order[n], e, 6, 1'b1, n > 0, 1'b1, snr, ChanAwgn, -1, 0, n % 2,
                   LlrScaleLogMap);
    post(job);
    job = harq_job(1, other, order[n], e, 6, 1'b1, n > 0, 1'b1, snr, ChanAwgn, -1, 0, 1 - n % 2,
                   LlrScaleLogMap);
    post(job);
    wait_done(100_000);
  end
endtask

// LOG_MAP on encode descriptors, its place in the order of the field checks, and decodes with
// the bit set

function wk_top_job lm_invalid(int q, logic [7:0] opcode, bit code, int k, int e,
                               logic [7:0] field);
  wk_top_job job = new_job(q, k, e, 0, 4, 1'b0);
  job.code = code;
  job.opcode = opcode;
  job.log_map = 1'b1;
  if (opcode == OpEncode) job.out_bytes = (e + 7) / 8;
  job.status = StatusDescInvalid;
  job.detail = field;
  job.flags = '0;
  job.half_iters = '0;
  job.crc_rem = '0;
  job.check_output = 1'b0;
  return job;
endfunction

task test_lm_validation();
  wk_top_job job;
  logic [31:0] result;
  bus_setup(20, 5, 5, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 64);
  queue_setup(1, 16);
  service_on = 1'b1;

  // LOG_MAP alone on an encode of either code, with the decode fields an encode ignores
  post(lm_invalid(0, OpEncode, 1'b0, 1088, 2 * 1088, FieldLogMap));
  post(lm_invalid(0, OpEncode, 1'b1, 1088, 2 * 1088, FieldLogMap));
  job = lm_invalid(0, OpEncode, 1'b0, 1088, 3 * 1088 + 12, FieldLogMap);
  job.max_iter = 0;
  job.early_term = 1'b1;
  job.ndi = 1'b1;
  post(job);
  job = lm_invalid(0, OpEncode, 1'b1, 8192, 3 * 8192, FieldLogMap);
  job.max_iter = 31;
  job.rv = 3;
  post(job);

  // A lower field code wins
  job = lm_invalid(0, 8'h03, 1'b0, 1088, 2 * 1088, FieldOpcode);
  post(job);
  job = lm_invalid(0, OpEncode, 1'b0, 192, 2 * 192, FieldK);
  post(job);
  job = lm_invalid(0, OpEncode, 1'b1, 1088, 3 * 1088 + 1, FieldE);
  post(job);
  job = lm_invalid(0, OpEncode, 1'b0, 1088, 2 * 1088, FieldRv);
  job.rv = 4;
  post(job);
  job = lm_invalid(0, OpEncode, 1'b0, 1088, 2 * 1088, FieldHarq);
  job.harq = 1'b1;
  post(job);
  job = lm_invalid(0, OpEncode, 1'b1, 1088, 2 * 1088, FieldHarq);
  job.combine = 1'b1;
  post(job);
  job = lm_invalid(0, OpEncode, 1'b0, 1088, 2 * 1088, FieldReserved);
  job.extra_word[0] = 32'h0020_0000;
  post(job);
  job = lm_invalid(0, OpEncode, 1'b1, 1088, 2 * 1088, FieldReserved);
  job.extra_word[12] = 32'h8000_0000;
  post(job);
  job = lm_invalid(0, OpEncode, 1'b0, 1088, 2 * 1088, FieldAddress);
  job.out_addr = 48'hFFFF_FFFF_FFFF - addr_t'(job.out_bytes) + 2;
  post(job);
  job = lm_invalid(0, OpEncode, 1'b1, 896, 2 * 896, FieldCirculation);
  post(job);

  // On a decode the bit masks no other field
  job = lm_invalid(0, OpDecode, 1'b0, 1088, 2 * 1088, FieldIterations);
  job.max_iter = 0;
  post(job);
  job = lm_invalid(0, OpDecode, 1'b0, 1088, 2 * 1088, FieldReserved);
  job.extra_word[0] = 32'h0000_8000;
  post(job);
  job = lm_invalid(0, OpDecode, 1'b1, 896, 2 * 896, FieldCirculation);
  post(job);
  wait_done(100_000);

  // DESC_INVALID before TABLE_INVALID: an encode with LOG_MAP and a broken entry
  tbl_commit(7, 2, '{0, 1, 2, 3}, result);
  check(!result[1], "P=2 commits as not a bijection");
  post(lm_invalid(0, OpEncode, 1'b0, 512, 2 * 512, FieldLogMap));
  wait_done(50_000);
  tbl_restore(7);

  // Decodes with the bit set are taken, between encodes without it
  post(encode_job(1, 1088, 2 * 1088, 1, 3, 5));
  post(decode_job(1, 1088, 2 * 1088, 0, 6, 1'b1, ChanAwgn, snr_for(1088, 2176, 1.0), 7, 1'b0, 1));
  post(db_encode(1, 1088, 2 * 1088, 2, 1, 2));
  post(decode_job(1, 1088, 2 * 1088, 0, 6, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 9, 1'b1, 1));
  post(decode_job(0, 512, 3 * 512 + 12, 1, 4, 1'b0, ChanAwgn, snr_for(512, 1548, 1.0), 2, 1'b0, 1));
  post(encode_job(0, 512, 3 * 512 + 12, 0, 0, 0));
  wait_done(100_000);
endtask

// CAPS with LOG_MAP advertised, at release 1.3

task test_lm_caps();
  logic [31:0] caps;
  logic [31:0] want = num_siso == 8 ? 32'h1380_3408 : 32'h1380_3402;
  bus_setup(20, 0, 0, 2);
  reg_read(RegCaps, caps);
  check(caps == want, $sformatf("CAPS reads %08h, expected %08h", caps, want));
  check(caps[12], "CAPS.LOG_MAP set");
  check(caps[11:8] == 4'(NumQueues), $sformatf("CAPS queue count %0d", caps[11:8]));
  check(caps[15:14] == 2'd0, $sformatf("CAPS[15:14] reads %0d", caps[15:14]));
  check(caps[31:24] == 8'h13, $sformatf("CAPS version %02h", caps[31:24]));

  // Read-only under a write
  reg_write(RegCaps, ~want);
  read_check(RegCaps, 32'hFFFF_FFFF, want, "CAPS after a write");

  // The advertised mode runs
  block_enable();
  queue_setup(0, 4);
  service_on = 1'b1;
  post(decode_job(0, 320, 2 * 320, 0, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 3, 1'b0, 1));
  wait_done(50_000);
endtask

// Decode clocks of one job at a time, from the start handshake to the release of its input
// buffer, so the two modes can be compared on the same burst

longint unsigned lm_clocks[$];

task lm_clock_monitor();
  longint unsigned started = 0;
  bit released = 1'b0;
  forever begin
    @(posedge vif.clk);
    if (probe.dec_start_valid && probe.dec_start_ready) started = cycle;
    if (probe.dec_released && !released) lm_clocks.push_back(cycle - started);
    released = probe.dec_released;
  end
endtask

task test_lm_clocks();
  int sizes[3] = '{256, 1088, 6144};
  int compared = 0;
  wk_top_job job;
  wk_top_job twin;
  bus_setup(20, 0, 0, 1);
  block_enable();
  queue_setup(0, 8);
  service_on = 1'b1;
  fork
    lm_clock_monitor();
  join_none

  // Early termination off gives both modes the same half-iterations, and with it on only the
  // pairs that stop together are compared
  for (int code = 0; code < 2; code++) begin
    foreach (sizes[i]) begin
      for (int early_term = 0; early_term < 2; early_term++) begin
        int  k = sizes[i];
        int  e = e_for_rate(k, i, 1'(code));
        real snr = snr_for(k, e, 1.5);
        int  seen;
        job  = decode_job(0, k, e, i, 4, 1'(early_term), ChanAwgn, snr, i, 1'(code), 1);
        twin = mode_twin(job, 0);
        post(job);
        wait_done(200_000);
        post(twin);
        wait_done(200_000);
        seen = lm_clocks.size();
        check(seen >= 2, $sformatf("%0d decodes seen by the probe", seen));
        if (seen < 2) continue;
        if (job.half_iters != twin.half_iters) begin
          note($sformatf(
               "%s: %0d and %0d half-iterations, not compared",
               job.name(),
               job.half_iters,
               twin.half_iters
               ));
          continue;
        end
        compared++;
        check(lm_clocks[seen-2] == lm_clocks[seen-1], $sformatf(
              "%s: log-MAP decode took %0d clocks, max-log decode of the same burst %0d",
              job.name(),
              lm_clocks[seen-2],
              lm_clocks[seen-1]
              ));
        note($sformatf(
             "%s: %0d clocks for %0d half-iterations in both modes",
             job.name(),
             lm_clocks[seen-1],
             job.half_iters
             ));
      end
    end
  end
  check(compared >= 6, $sformatf("%0d pairs of decodes compared", compared));
endtask

// Log-MAP decodes that time out after their decode, on a held decoded-output or record
// write-back response, once in each code. Queues 1 and 2 run jobs of both modes and both codes
// on the same client meanwhile, and queue 3 an encode, which must not wait for the held job, and
// a log-MAP decode. After the release every queue decodes in both modes again.

// A job of the held client in the given mode, a failing HARQ job for the record write-back
function wk_top_job lm_held_job(hr_client_e client, int q, int k, bit code, int mode);
  wk_top_packet pkt;
  wk_top_job job;
  int e = 2 * k;
  if (client == HrRecordWrite) begin
    pkt = new_packet(k, -1, code);
    job = harq_job(q, pkt, 0, e, 4, 1'b0, 1'b0, 1'b1, snr_fail(k, e), ChanAwgn, -1, 0, mode);
    check(job.rec_written, $sformatf("%s fails in the model", job.name()));
  end else begin
    job = decode_job(q, k, e, $urandom_range(3), 4, 1'b1, ChanAwgn, snr_for(k, e, 2.0),
                     $urandom_range(31), code, mode);
  end
  return job;
endfunction

task test_lm_held(input hr_client_e client);
  int wdog = WdogLimitReset;
  bit is_write = hr_is_write(client);
  int hold = 3 * wdog;
  hr_setup(wdog);

  // With two decoders the jobs behind take about four times as long to decode and write back,
  // so we hold the response twice as long to keep it past the first round
  if (num_siso != 8) hold = 6 * wdog;

  for (int code = 0; code < 2; code++) begin
    string what = {code_label(1'(code)), "log-MAP ", hr_name(client)};
    wk_top_job held;
    wk_top_job bystander;
    wk_top_job behind[$];
    wk_top_fault rule;
    longint unsigned window_end;
    longint unsigned drained;
    logic [31:0] value;

    held = lm_held_job(client, 0, 1088, 1'(code), 1);
    check(held.log_map, $sformatf("%s runs in log-MAP mode", held.name()));
    hr_expect_timeout(held, client);
    rule = hr_hold(client, held, hold);
    post(held);

    // Queue 1 log-MAP of the other code, queue 2 max-log of the same, then the modes swapped
    for (int n = 0; n < 2; n++) begin
      for (int q = 1; q < 3; q++) begin
        int mode = (q + n) % 2;
        wk_top_job job = lm_held_job(client, q, n == 0 ? 1088 : 320, 1'((code + q) % 2), mode);
        if (n == 0) behind.push_back(job);
        post(job);
      end
    end
    wait_fired(rule, 40_000, what);

    // An encode on other clients, then a log-MAP decode of the other code without HARQ
    bystander = encode_job(3, 320, 2 * 320, 1, 3, 9, !code);
    post(bystander);
    post(decode_job(3, 576, 2 * 576, 2, 4, 1'b1, ChanAwgn, snr_for(576, 1152, 2.0), 7, !code, 1));

    // The held B responses stay in WR_DRAIN after the TIMEOUT record
    wait_record_of(held, 4 * wdog + FaultBound, what);
    reg_read(RegWrDrain, value);
    check(cycle < rule.release_cycle && value[3:0] != 0, $sformatf(
          "%s: WR_DRAIN reads %0d at %0d, held response released at %0d",
          what,
          value[3:0],
          cycle,
          rule.release_cycle
          ));
    wait_done(200_000);
    window_end = check_held(held, rule, wdog);
    check(record_cycle(3, bystander.index) < record_cycle(0, held.index), $sformatf(
          "%s: %s written at %0d, after the held job's TIMEOUT at %0d",
          what,
          bystander.name(),
          record_cycle(
              3, bystander.index
          ),
          record_cycle(
              0, held.index
          )
          ));
    wait_released();
    wait_bits(RegWrDrain, 32'hF, 32'h0, 8 * wdog, "WR_DRAIN back to 0", drained);

    // The first round behind the held job waits at most for its window
    foreach (behind[i]) begin
      longint unsigned written = record_cycle(behind[i].queue, behind[i].index);
      check(written != 0 && written < rule.release_cycle, $sformatf(
            "%s: %s written at %0d, held response released at %0d",
            what,
            behind[i].name(),
            written,
            rule.release_cycle
            ));
    end
    check_spare_id(is_write, hr_index(client), rule, window_end, what);

    // Both modes and both codes on every queue once the ID is back
    for (int q = 0; q < NumQueues; q++) post(lm_held_job(client, q, 576, 1'(q / 2), q % 2));
    wait_done(200_000);
  end
endtask
