// Log-MAP aborts timed from the probe, random HARQ traffic with one mode per process, and
// throughput runs that measure without a target

task run_test_lm2(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lm_abort_watchdog": test_lm_abort_watchdog();
    "lm_abort_global_reset": test_lm_abort_global_reset();
    "lm_abort_queue_reset": test_lm_abort_queue_reset();
    "lm_random_kept": begin
      hr_reorder_on();
      lm_pct = 50;
      test_lm_random_kept();
    end
    "lm_random_kept_errors": begin
      hr_reorder_on();
      lm_pct = 50;
      test_lm_random_kept(1'b1);
    end
    "perf_measure_6144": perf_measure(6144, 6, 1'b0, 1'b0);
    "perf_measure_512": perf_measure(512, 14, 1'b0, 1'b0);
    "db_perf_measure_6144": perf_measure(6144, 6, 1'b1, 1'b0);
    "db_perf_measure_512": perf_measure(512, 14, 1'b1, 1'b0);
    "lm_perf_measure_6144": perf_measure(6144, 6, 1'b0, 1'b1);
    "lm_perf_measure_512": perf_measure(512, 14, 1'b0, 1'b1);
    "lm_db_perf_measure_6144": perf_measure(6144, 6, 1'b1, 1'b1);
    "lm_db_perf_measure_512": perf_measure(512, 14, 1'b1, 1'b1);
    default: found = 1'b0;
  endcase
endtask

// Decoder activity as the probe shows it at falling edges

typedef struct {
  longint unsigned cycle;
  int ctx;
  int qid;
  int running;
  longint unsigned into;
} decoder_abort_t;

int decoding_ctx = -1;
longint unsigned decoding_since;
int decode_ctx[$];
int decode_qid[$];
decoder_abort_t decoder_aborts[$];

task decoder_monitor();
  logic [NumCtx-1:0] last_abort = '0;
  bit last_released = 1'b0;
  forever begin
    @(negedge vif.clk);
    if (!probe.rst_n) begin
      decoding_ctx = -1;
      last_abort = '0;
      last_released = 1'b0;
      continue;
    end

    // A release and the next start can meet in one cycle
    if (probe.dec_released && !last_released) decoding_ctx = -1;
    last_released = probe.dec_released;
    if (probe.dec_start_valid && probe.dec_start_ready) begin
      decoding_ctx = int'(probe.dec_start_ctx);
      decoding_since = cycle;
      decode_ctx.push_back(decoding_ctx);
      decode_qid.push_back(int'(probe.ctx_qid[decoding_ctx]));
    end

    for (int i = 0; i < NumCtx; i++) begin
      if (probe.ctx_abort_dec[i] && !last_abort[i]) begin
        decoder_aborts.push_back('{cycle, i, int'(probe.ctx_qid[i]), decoding_ctx,
                                   decoding_ctx >= 0 ? cycle - decoding_since : 0});
      end
    end
    last_abort = probe.ctx_abort_dec;
  end
endtask

// Waits for the next decode start of queue q after the first `seen` starts, -1 on time-out
task wait_decode_start(input int q, input int seen, input int limit, input string what,
                       output int ctx);
  longint unsigned start = cycle;
  int n = seen;
  ctx = -1;
  while (ctx < 0 && cycle - start < limit) begin
    @(posedge vif.clk);
    while (n < decode_ctx.size()) begin
      if (decode_qid[n] == q) begin
        ctx = decode_ctx[n];
        break;
      end
      n++;
    end
  end
  check(ctx >= 0, $sformatf("%s: no decode start of queue %0d within %0d cycles", what, q, limit));
endtask

// A log-MAP job in its decoded output and another in its LLR read, both held, end with TIMEOUT
// while a long log-MAP decode of the same code runs. We keep the watchdog window long
// while the holds stand and lower it once the long decode is well under way, so the two
// windows expire one cycle after the write reaches them and not at a time set by the bus.

localparam int HoldWdog = 50_000;
localparam int MidDecode = 1000;

task test_lm_abort_watchdog();
  bus_setup(20, 5, 5, 2);
  block_enable();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 16);
  service_on = 1'b1;
  if (!probe_ok()) return;
  fork
    decoder_monitor();
  join_none

  for (int code = 0; code < 2; code++) begin
    string what = {code_label(1'(code)), "log-MAP watchdog abort"};
    int e = ncb(6144, 1'(code));
    int held_ctx;
    int long_ctx;
    int found = 0;
    longint unsigned abort_cycle;
    longint unsigned drained;
    logic [31:0] value;
    wk_top_job held;
    wk_top_job loading;
    wk_top_job long_job;
    wk_top_fault out_rule;
    wk_top_fault llr_rule;

    reg_write(RegWdogLimit, HoldWdog);

    // The job whose decoded output is held, decoded first
    held = decode_job(0, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 3,
                      1'(code), 1);
    hr_expect_timeout(held, HrOutput);
    out_rule = hr_hold(HrOutput, held, 0);
    post(held);
    wait_decode_start(0, decode_ctx.size(), 50_000, what, held_ctx);

    // The long decode, which must run through both expiries
    long_job = decode_job(1, 6144, e, 0, 6, 1'b0, ChanAwgn, snr_for(6144, e, 1.0), 5, 1'(code), 1);
    post(long_job);
    wait_decode_start(1, decode_ctx.size(), 100_000, what, long_ctx);

    // The load behind it, held in its LLR read
    loading = decode_job(2, 1088, 2 * 1088, 1, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 9,
                         1'(code), 1);
    hr_expect_timeout(loading, HrLlr);
    llr_rule = hr_hold(HrLlr, loading, 0);
    post(loading);
    wait_fired(out_rule, 50_000, {what, ", decoded output"});
    wait_fired(llr_rule, 50_000, {what, ", LLR read"});
    while (cycle < out_rule.fire_cycle + MidDecode || cycle < llr_rule.fire_cycle + MidDecode)
      @(posedge vif.clk);

    // Both windows have counted past the new limit, so they expire at once
    check(decoding_ctx == long_ctx, $sformatf(
          "%s: the long log-MAP decode still runs when the watchdog is lowered (context %0d)",
          what, decoding_ctx));
    reg_write(RegWdogLimit, AbortWdog);
    abort_cycle = lite.aw_cycle;
    note($sformatf("%s: WDOG_LIMIT lowered at %0d, %0d cycles into the decode of %s", what,
                   abort_cycle, abort_cycle - decoding_since, long_job.name()));
    wait_record_of(held, 20_000, what);
    wait_record_of(loading, 20_000, what);

    // The decoder abort of the held job must meet the long decode
    foreach (decoder_aborts[i]) begin
      decoder_abort_t event_seen = decoder_aborts[i];
      if (event_seen.cycle < abort_cycle) continue;
      note($sformatf(
           "%s: decoder abort of context %0d (queue %0d) at %0d, context %0d decoding for %0d",
           what, event_seen.ctx, event_seen.qid, event_seen.cycle, event_seen.running,
           event_seen.into));
      if (event_seen.ctx == held_ctx && event_seen.running == long_ctx) found++;
    end
    check(found == 1, $sformatf(
          "%s: %0d decoder aborts of the held job met the running log-MAP decode", what, found));

    // The TIMEOUT records go out while the responses are still held
    reg_read(RegWrDrain, value);
    check(value[3:0] != 0, $sformatf("%s: WR_DRAIN reads %0d while the output response is held",
                                     what, value[3:0]));
    if (num_siso == 8) begin
      check_bound(held, abort_cycle);
      check_bound(loading, abort_cycle);
    end
    check(record_cycle(1, long_job.index) == 0 || record_cycle(1, long_job.index) > abort_cycle,
          $sformatf("%s: %s ended before the aborts", what, long_job.name()));

    // Release, then every queue decodes in both modes and both codes
    reg_write(RegWdogLimit, WdogLimitReset);
    out_rule.release_hold();
    llr_rule.release_hold();
    wait_done(300_000);
    wait_bits(RegWrDrain, 32'hF, 32'h0, 10 * WdogLimitReset, "WR_DRAIN back to 0", drained);
    for (int q = 0; q < NumQueues; q++) begin
      post(decode_job(q, 1088, 2 * 1088, q, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), q,
                      1'(code), q % 2));
      post(decode_job(q, 576, 2 * 576, 3 - q, 4, 1'b1, ChanAwgn, snr_for(576, 1152, 2.0), 7 * q,
                      1'(!code), 1 - q % 2));
    end
    wait_done(300_000);
  end
endtask

// A global reset while a long log-MAP decode runs, once in each code. After it the same kind of
// burst decodes in both modes, beside jobs of the other code.

task test_lm_abort_global_reset();
  bus_setup(20, 10, 5, 2);
  block_enable();
  for (int q = 0; q < 3; q++) queue_setup(q, 8);
  service_on = 1'b1;
  if (!probe_ok()) return;
  fork
    decoder_monitor();
  join_none

  for (int code = 0; code < 2; code++) begin
    string what = {code_label(1'(code)), "log-MAP global reset"};
    int e = ncb(6144, 1'(code));
    int victim_ctx;
    logic [31:0] id_value;
    logic [1:0] resp;
    longint unsigned release_cycle;
    wk_top_job victim;
    wk_top_job job;
    wk_top_job twin;

    victim = decode_job(0, 6144, e, 0, 6, 1'b0, ChanAwgn, snr_for(6144, e, 1.0), 7, 1'(code), 1);
    post(victim);
    for (int n = 0; n < 3; n++) begin
      post(decode_job(1, 1088, 2 * 1088, n, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), n,
                      1'(code), n % 2));
      post(decode_job(2, 320, 2 * 320, n, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 9 + n,
                      1'(!code), 1 - n % 2));
    end
    wait_decode_start(0, decode_ctx.size(), 100_000, what, victim_ctx);
    repeat (MidDecode) @(posedge vif.clk);
    service_stop();
    check(decoding_ctx == victim_ctx && victim_ctx >= 0, $sformatf(
          "%s: %s still decodes at the reset (context %0d)", what, victim.name(), decoding_ctx));
    check(jobs_pending() != 0, "jobs still in flight at the reset");
    note($sformatf("%s: reset at %0d, %0d cycles into the decode of %s", what, cycle,
                   cycle - decoding_since, victim.name()));
    for (int q = 0; q < NumQueues; q++) begin
      queue_cleared(q);
      queue_polled[q] = 1'b0;
    end

    vif.rst_n <= 1'b0;
    repeat (10) @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    @(posedge vif.clk);
    release_cycle  = vif.edges;
    lite.delay_max = 0;
    lite.read32(RegId, id_value, resp);
    check(resp == AxiRespOkay && id_value == BlockId && lite.ar_cycle == release_cycle + 1,
          $sformatf("%s: ID read right after reset: %08h resp %0d, %0d cycles after it", what,
                    id_value, resp, lite.ar_cycle - release_cycle));
    lite.delay_max = 2;
    read_check(RegCtrl, 32'h1, 32'h0, "CTRL reset");
    read_check(RegWdogLimit, 32'hFFFF, WdogLimitReset, "WDOG_LIMIT reset");
    read_check(RegWrDrain, 32'hF, 32'h0, "WR_DRAIN reset");
    for (int q = 0; q < NumQueues; q++) begin
      read_check(qreg(q, QrCtrl), 32'h3, 32'h0, "queue CTRL reset");
      read_check(qreg(q, QrDqHead), 32'hFFF, 32'h0, "DQ_HEAD reset");
      read_check(qreg(q, QrCqProd), 32'hFFF, 32'h0, "CQ_PROD reset");
      read_check(qreg(q, QrStatus), 32'hFF0F, 32'h0, "queue STATUS reset");
    end
    repeat (100) @(posedge vif.clk);
    read_check(RegStatus, 32'h3, 32'h1, "block IDLE after reset");

    // The next bursts of the stopped kind, in log-MAP mode and then in max-log mode
    tbl_reset();
    b_events.delete();
    for (int q = 0; q < NumQueues; q++) consumed[q] = 0;
    block_enable();
    for (int q = 0; q < 3; q++) queue_setup(q, 8);
    service_on = 1'b1;
    job = decode_job(0, 6144, e, 1, 6, 1'b0, ChanAwgn, snr_for(6144, e, 1.0), 11, 1'(code), 1);
    twin = mode_twin(job, 1);
    post(job);
    post(twin);
    job = decode_job(2, 1088, 2 * 1088, 2, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 1.5), 4,
                     1'(!code), 1);
    twin = mode_twin(job, 2);
    post(job);
    post(twin);
    wait_done(300_000);
  end
endtask

// A reset of the queue whose K=6144 log-MAP decode runs, 1,000 cycles into the decode, once in
// each code. A max-log job waits behind it on the same queue, and the other queues run jobs of
// both modes and codes.

task test_lm_abort_queue_reset();
  bus_setup(20, 10, 5, 2);
  block_enable();
  for (int q = 0; q < 3; q++) queue_setup(q, 8);
  service_on = 1'b1;
  if (!probe_ok()) return;
  fork
    decoder_monitor();
  join_none

  for (int code = 0; code < 2; code++) begin
    string what = {code_label(1'(code)), "log-MAP queue reset"};
    int e = ncb(6144, 1'(code));
    int victim_ctx;
    int first_abort;
    int found = 0;
    longint unsigned reset_cycle;
    longint unsigned seen;
    wk_top_job victim;
    wk_top_job job;
    wk_top_job twin;

    victim = decode_job(0, 6144, e, 0, 6, 1'b0, ChanAwgn, snr_for(6144, e, 1.0), 7, 1'(code), 1);
    post(victim);
    post(decode_job(0, 1088, 2 * 1088, 1, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 2,
                    1'(code), 0));
    for (int n = 0; n < 2; n++) begin
      post(decode_job(1, 1088, 2 * 1088, n, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), n,
                      1'(code), n % 2));
      post(decode_job(2, 320, 2 * 320, n, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 9 + n,
                      1'(!code), 1 - n % 2));
    end
    wait_decode_start(0, decode_ctx.size(), 100_000, what, victim_ctx);
    repeat (MidDecode) @(posedge vif.clk);

    check(decoding_ctx == victim_ctx && victim_ctx >= 0, $sformatf(
          "%s: %s still decodes at the reset (context %0d)", what, victim.name(), decoding_ctx));
    first_abort = decoder_aborts.size();
    queue_polled[0] = 1'b0;
    reg_write(qreg(0, QrCtrl), 32'h3);
    reset_cycle = lite.aw_cycle;
    note($sformatf("%s: reset written at %0d, %0d cycles into the decode of %s", what,
                   reset_cycle, reset_cycle - decoding_since, victim.name()));
    wait_bits(qreg(0, QrStatus), 32'hC, 32'h4, 50_000, "queue 0 reset done", seen);
    if (num_siso == 8) begin
      check(seen <= reset_cycle + longint'(FaultBound), $sformatf(
            "%s: queue 0 reset took %0d cycles", what, seen - reset_cycle));
    end
    note($sformatf("%s: queue 0 reset took about %0d cycles", what, seen - reset_cycle));
    check(records_written_since(0, reset_cycle) == 0, $sformatf(
          "%s: %0d records of queue 0 written after its reset", what,
          records_written_since(0, reset_cycle)));
    read_check(RegWrDrain, 32'hF, 32'h0, "WR_DRAIN after a reset with no output write open");

    // The decoder abort must meet the victim's own decode
    for (int i = first_abort; i < decoder_aborts.size(); i++) begin
      decoder_abort_t event_seen = decoder_aborts[i];
      note($sformatf(
           "%s: decoder abort of context %0d (queue %0d) at %0d, context %0d decoding for %0d",
           what, event_seen.ctx, event_seen.qid, event_seen.cycle, event_seen.running,
           event_seen.into));
      if (event_seen.ctx == victim_ctx && event_seen.running == victim_ctx) found++;
    end
    check(found == 1, $sformatf(
          "%s: %0d decoder aborts met the victim's own log-MAP decode", what, found));

    // The queue runs again, in both modes
    reg_write(qreg(0, QrStatus), 32'h4);
    reg_write(qreg(0, QrIntCause), 32'hF);
    queue_cleared(0);
    reg_write(qreg(0, QrCtrl), 32'h1);
    queue_polled[0] = 1'b1;
    job = decode_job(0, 6144, e, 2, 6, 1'b0, ChanAwgn, snr_for(6144, e, 1.0), 8, 1'(code), 1);
    twin = mode_twin(job, 0);
    post(job);
    post(twin);
    wait_done(300_000);
  end
endtask

// Random traffic in which every HARQ process keeps the mode, and so the burst scale, of its
// first job. Decodes without HARQ still draw their mode per job.

bit process_log_map[int];
wk_top_job kept_jobs[$];

// A valid record of a log-MAP process at the log-MAP scale. Records that are refused never
// reach a decode, so their scale does not matter.
function void preset_log_map_record(wk_top_packet pkt, real snr);
  int e = ncb(pkt.k, pkt.code);
  packet_burst(pkt, 0, e, snr, ChanAwgn, int'($urandom()), LlrScaleLogMap);
  wk_top_hq_derate(int'(pkt.code), pkt.k, 0, e, hq_llr, hq_llr, 0, hq_cb);
  wk_top_hq_record_build(int'(pkt.code), int'(pkt.pid), int'(pkt.ndi), pkt.k, int'(pkt.seq),
                         hq_cb, hq_record);
  record_out(pkt);
endfunction

function wk_top_job random_harq_kept(int q, int k);
  wk_top_packet pkt;
  wk_top_job job;
  int rate = $urandom_range(4);
  int e;
  int roll = $urandom_range(9);
  rec_kind_e kind = roll < 5 ? RecValid : rec_kind_e'(roll - 3);
  real snr;
  bit retransmit = harq_last[q] != null && harq_last[q].rec_written &&
      harq_last[q].status == StatusCrcFail && $urandom_range(1) != 0;
  if (retransmit) begin
    pkt = harq_last[q].packet;
    e = e_for_rate(pkt.k, rate, pkt.code);
    snr = snr_for(pkt.k, e, -1.0 + real'($urandom_range(40)) / 10.0);
    job = harq_job(q, pkt, (harq_last[q].rv + 2) % 4, e, $urandom_range(1, 6),
                   1'($urandom_range(1)), 1'b1, $urandom_range(3) != 0, snr, ChanAwgn, -1,
                   $urandom_range(63), int'(process_log_map[int'(pkt.pid)]));
  end else begin
    bit code = pick_code(k);
    real record_snr;
    if (code && kind == RecWrongNdi && $urandom_range(1) != 0) kind = RecOtherCode;
    pkt = new_packet(k, -1, code);
    if (!process_log_map.exists(int'(pkt.pid))) process_log_map[int'(pkt.pid)] = pick_log_map();
    e = e_for_rate(k, rate, code);
    snr = snr_for(k, e, -1.0 + real'($urandom_range(40)) / 10.0);
    record_snr = snr_for(k, ncb(k, code), -2.0 + real'($urandom_range(30)) / 10.0);
    if (kind == RecValid && process_log_map[int'(pkt.pid)]) preset_log_map_record(pkt, record_snr);
    else preset_record(pkt, kind, record_snr);
    job = harq_job(q, pkt, $urandom_range(3), e, $urandom_range(1, 6), 1'($urandom_range(1)),
                   $urandom_range(3) != 0, $urandom_range(3) != 0, snr, ChanAwgn, -1,
                   $urandom_range(63), int'(process_log_map[int'(pkt.pid)]));
  end
  harq_last[q] = job;
  kept_jobs.push_back(job);
  return job;
endfunction

// The jobs and faults of test_random, with random_harq_kept for the HARQ jobs
task test_lm_random_kept(input bit with_faults = 1'b0);
  int jobs_per_queue = 10;
  int posters;
  int modes[2] = '{0, 0};
  int combined[2] = '{0, 0};
  wk_top_job faulted[$];
  wk_top_job older_jobs[$];
  wk_top_fault causes[$];
  void'($value$plusargs("jobs=%d", jobs_per_queue));
  bus_setup($urandom_range(10, 80), $urandom_range(40), $urandom_range(30), 3);
  note($sformatf("read latency %0d, backpressure %0d%%, response gaps %0d%%", read_latency,
                 backpressure_pct, response_gap_pct));
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) begin
    int prio = $urandom_range(1) != 0 ? 32'h101 : 32'h100 * $urandom_range(1, 4);
    queue_setup(q, with_faults ? 16 : $urandom_range(3, 12), prio);
  end
  service_on = 1'b1;
  posters = NumQueues;
  for (int q = 0; q < NumQueues; q++) begin
    fork
      automatic int qq = q;
      begin
        for (int n = 0; n < jobs_per_queue; n++) begin
          int roll = $urandom_range(99);
          int k = roll < 30 ? 256 : roll < 55 ? 320 : roll < 82 ? 1088 : roll < 94 ? 6144 : 8192;
          int kind = $urandom_range(99);
          wk_top_job job;
          if (qq == 2 && n == 3) alloc_next = 48'h7FF0_0000_0000;
          job = kind < 40 ? random_harq_kept(qq, k) : kind < 55 ? random_encode_job(qq) :
              random_decode(qq, k);
          if (with_faults && n > 0 && $urandom_range(99) < 20) begin
            logic [1:0] resp = $urandom_range(1) ? AxiRespSlvErr : AxiRespDecErr;
            wk_top_fault fault = harq_fault(job, resp);
            if (fault == null) fault = encode_fault(job, resp);
            if (fault == null) begin
              case ($urandom_range(2))
                0: begin
                  expect_fault(job, StatusDmaReadError, PhaseDescriptor, 1'b0);
                  job.expect_tag = 1'b0;
                  fault = add_fault(1'b0, dq_base[qq] + addr_t'(dq_tail[qq] * DescBytes),
                                    dq_base[qq] + addr_t'((dq_tail[qq] + 1) * DescBytes), 1, resp);
                end
                1: begin
                  expect_fault(job, StatusDmaReadError, PhaseLlrRead, 1'b0);
                  fault = add_fault(1'b0, job.in_addr, job.in_addr + addr_t'(job.e),
                                    $urandom_range(1, 2), resp);
                end
                default: begin
                  expect_fault(job, StatusDmaWriteError, PhaseOutputWrite, 1'b1);
                  fault = add_fault(1'b1, job.out_addr, job.out_addr + addr_t'(job.out_bytes), 1,
                                    resp);
                end
              endcase
            end
            // As in test_random: no record header after a stop, and the write-back of a job
            // stopped in its output may already be complete
            job.rec_written = 1'b0;
            if (job.detail == PhaseOutputWrite) job.rec_check = 1'b0;
            if (job.combine && job.detail != PhaseDescriptor) job.flag_mask[FlagSbDiscarded] = 1'b0;
            faulted.push_back(job);
            older_jobs.push_back(pending[qq].size() != 0 ? pending[qq][$] : null);
            causes.push_back(fault);
          end
          post(job);
          repeat ($urandom_range(400)) @(posedge vif.clk);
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

  // Every HARQ job ran in its process's mode
  foreach (kept_jobs[i]) begin
    wk_top_job job = kept_jobs[i];
    int mode = int'(job.log_map);
    check(job.log_map == process_log_map[int'(job.pid)], $sformatf(
          "%s runs in the mode of its process", job.name()));
    modes[mode]++;
    if (job.combine) combined[mode]++;
  end
  note($sformatf("%0d processes, HARQ jobs: %0d max-log (%0d combine), %0d log-MAP (%0d combine)",
                 process_log_map.size(), modes[0], combined[0], modes[1], combined[1]));
  note($sformatf("%0d jobs stopped on an injected error", faulted.size()));
  check(modes[1] > 0 && combined[1] > 0, "log-MAP processes with combining jobs in the run");
endtask

// Throughput of back-to-back decodes, printed for the build at hand. The requirements' targets
// are for the full build, so these runs check the results and not the rate.

task perf_measure(input int k, input int count, input bit code, input bit log_map);
  wk_top_job jobs[$];
  longint unsigned first;
  longint unsigned last;
  string label = {log_map ? "log-MAP " : "", code_label(code)};
  int e = ncb(k, code);
  bus_setup(80, 0, 0, 0);
  poll_gap = 64;
  block_enable();
  queue_setup(0, 32);
  service_on = 1'b1;
  for (int n = 0; n < count; n++) begin
    jobs.push_back(decode_job(0, k, e, 0, 6, 1'b0, ChanAwgn, snr_for(k, e, 1.0), n % 32, code,
                              int'(log_map)));
  end
  foreach (jobs[i]) post(jobs[i]);
  wait_done(longint'(count) * longint'(k) * 16 + 100_000);
  first = record_cycle(0, jobs[1].index);
  last  = record_cycle(0, jobs[count-1].index);
  check(first != 0 && last > first, "records of the throughput run seen");
  if (last > first) begin
    $display("perf %sK=%0d, %0d decoders: %0.3f decoded bits per clock over %0d jobs (no target)",
             label, k, num_siso, real'(k) * real'(count - 2) / real'(last - first), count - 2);
  end
endtask
