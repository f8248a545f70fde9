// Soft-output export at the top level: faults, held responses, watchdog, resets and random
// traffic in the read-out

task run_test_se_fault(input string name, output bit found);
  found = 1'b1;
  case (name)
    "se_write_errors": test_se_write_errors();
    "se_read_error": test_se_read_error();
    "se_held": test_se_held();
    "se_two_held": test_se_two_held();
    "se_watchdog": test_se_watchdog();
    "se_queue_reset": test_se_queue_reset();
    "se_global_reset": test_se_global_reset();
    "se_walk_repeat": test_se_walk_repeat();
    "se_readout_long": test_se_readout_long();
    "se_random": begin
      se_random_setup();
      test_se_random();
    end
    "se_random_errors": begin
      se_random_setup();
      test_se_random(1'b1);
    end
    "se_perf_6144": se_perf(6144, 6, 1.0, 1'b0, 1'b0, 1'b0);
    "se_perf_512": se_perf(512, 14, 0.45, 1'b0, 1'b0, 1'b0);
    "se_db_perf_6144": se_perf(6144, 6, 1.0, 1'b1, 1'b0, 1'b0);
    "se_db_perf_512": se_perf(512, 14, 0.45, 1'b1, 1'b0, 1'b0);
    "se_lm_perf_6144": se_perf(6144, 6, 1.0, 1'b0, 1'b1, 1'b0);
    "se_lm_perf_512": se_perf(512, 14, 0.45, 1'b0, 1'b1, 1'b0);
    "se_lm_db_perf_6144": se_perf(6144, 6, 1.0, 1'b1, 1'b1, 1'b0);
    "se_lm_db_perf_512": se_perf(512, 14, 0.45, 1'b1, 1'b1, 1'b0);
    "se_wb_perf_6144": se_perf(6144, 6, 0.0, 1'b0, 1'b0, 1'b1);
    "se_perf_measure_6144": se_perf(6144, 6, 0.0, 1'b0, 1'b0, 1'b0);
    "se_perf_measure_512": se_perf(512, 14, 0.0, 1'b0, 1'b0, 1'b0);
    "se_db_perf_measure_6144": se_perf(6144, 6, 0.0, 1'b1, 1'b0, 1'b0);
    "se_db_perf_measure_512": se_perf(512, 14, 0.0, 1'b1, 1'b0, 1'b0);
    "se_lm_perf_measure_6144": se_perf(6144, 6, 0.0, 1'b0, 1'b1, 1'b0);
    "se_lm_perf_measure_512": se_perf(512, 14, 0.0, 1'b0, 1'b1, 1'b0);
    "se_lm_db_perf_measure_6144": se_perf(6144, 6, 0.0, 1'b1, 1'b1, 1'b0);
    "se_lm_db_perf_measure_512": se_perf(512, 14, 0.0, 1'b1, 1'b1, 1'b0);
    default: found = 1'b0;
  endcase
endtask

localparam int SeClient = 4;
localparam int SeFaultK = 8192;
localparam int SeHeldK = 576;

// Cycles from the reset's address handshake that a burst already on its way may still take
// at the port. The specification gives no figure, so this one is ours.
localparam int ResetSlack = 16;

// Export jobs

function wk_top_job se_decode(int q, int k, int e, int rv, int max_iter, bit code = 1'b0,
                              int mode = 0, int misalign = 0);
  return export_decode(q, k, e, rv, max_iter, 1'b1, ChanAwgn, snr_for(k, e, 2.0), misalign, code,
                       mode, (misalign * 5) % 32);
endfunction

// A job of a new process that combines with a valid record, writes its record back when
// harq is set, and exports. With harq set the decode fails in the model.
function wk_top_job se_harq(int q, int k, int e, int rv, bit combine, bit harq,
                            rec_kind_e kind = RecValid, bit code = 1'b0);
  wk_top_packet pkt = new_packet(k, -1, code);
  wk_top_job job;
  if (combine) preset_record(pkt, kind, snr_fail(k, ncb(k, code)));
  job = export_harq(q, pkt, rv, e, 4, 1'b0, combine, harq, harq ? snr_fail(k, e) : snr_pass(k, e),
                    ChanAwgn, -1, $urandom_range(31), 0);
  if (harq) check(job.rec_written, $sformatf("%s fails and writes back in the model", job.name()));
  return job;
endfunction

// The next job of a process after a stopped one, from the record that memory holds now
function wk_top_job se_next(int q, wk_top_packet pkt, int rv, bit expect_discarded, string what);
  wk_top_job job;
  pkt.record.delete();
  job = export_harq(q, pkt, rv, 2 * pkt.k, 4, 1'b0, 1'b1, 1'b0, snr_pass(pkt.k, 2 * pkt.k),
                    ChanAwgn, -1, 0, 0, 0.0, 7);
  check(job.flags[FlagSbDiscarded] == expect_discarded, $sformatf(
        "%s: SB_DISCARDED %0b in the model", what, expect_discarded));
  return job;
endfunction

// A job stopped in its read-out. The record still carries the decode's results and flags.
function void se_expect_stop(wk_top_job job, logic [7:0] status, logic [7:0] phase,
                             bit writes_pending);
  logic [7:0] decoded = job.flags;
  expect_fault(job, status, phase, 1'b1);
  job.flags = decoded;
  job.flags[FlagWritesPending] = writes_pending;
  job.flag_mask = 8'hFF;
  job.rec_written = 1'b0;
  job.soft_check = 1'b0;
endfunction

// Soft-output bytes of a job
function addr_t se_lo(wk_top_job job);
  return job.soft_addr;
endfunction

function addr_t se_hi(wk_top_job job);
  return job.soft_addr + addr_t'(job.e);
endfunction

function addr_t rec_payload(wk_top_job job);
  return job.rec_addr + SbHeaderBytes;
endfunction

function addr_t rec_end(wk_top_job job);
  return job.rec_addr + addr_t'(job.rec_bytes);
endfunction

// Write bursts of a range whose address went out after a cycle
function int aw_after(addr_t lo, addr_t hi, longint unsigned after);
  int count = 0;
  foreach (aw_events[i]) begin
    if (aw_events[i].cycle > after && burst_touches(aw_events[i].addr, aw_events[i].len, lo, hi))
      count++;
  end
  return count;
endfunction

// Write bursts of a client still waiting for their B response
function int writes_open(int index);
  int open = 0;
  foreach (aw_events[i]) if (aw_events[i].id / 2 == index) open++;
  foreach (b_events[i]) if (b_events[i].id / 2 == index) open--;
  return open;
endfunction

// Write bursts into a range still waiting for their B response
function int writes_open_in(addr_t lo, addr_t hi);
  int open = 0;
  foreach (aw_events[i]) if (burst_touches(aw_events[i].addr, aw_events[i].len, lo, hi)) open++;
  foreach (b_events[i]) if (burst_touches(b_events[i].addr, b_events[i].len, lo, hi)) open--;
  return open;
endfunction

// The client issued no burst of the stopped request after its error response. A burst
// whose address was already valid in the cycle of the response may still go out one cycle
// later, since the memory takes every address at once in these runs.
function void check_quiet(wk_top_fault fault, string what);
  int late = aw_after(fault.lo, fault.hi, fault.fire_cycle + 1);
  check(fault.fired && late == 0, $sformatf(
        "%s: %0d bursts of the request issued after its error response at %0d",
        what,
        late,
        fault.fire_cycle
        ));
endfunction

// Soft-output and record write errors at K=8192, on the first and on a late burst, each on
// its own queue with an export job behind it. Round one has the soft-output errors of
// export-only read-outs and the record errors of shared read-outs, round two the soft-output
// errors of shared read-outs.

task test_se_write_errors();
  int k = SeFaultK;
  int e_full = ncb(k);
  wk_top_job stopped[4];
  wk_top_fault fault[4];
  wk_top_job next_of[4];
  string what[4];
  bit shared_round;
  bus_setup(20, 5, 5, 2);
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8, 32'h100, 1, 0, 32'h0);
  service_on = 1'b1;

  for (int round = 0; round < 2; round++) begin
    for (int q = 0; q < NumQueues; q++) begin
      logic [1:0] resp = q % 2 == 0 ? AxiRespSlvErr : AxiRespDecErr;
      bit late = q % 2 == 1;
      bit soft_fault = round == 1 || q < 2;
      shared_round = round == 1 || q >= 2;
      if (shared_round) begin
        stopped[q] = se_harq(q, k, 2 * k, 2 + q % 2, 1'b1, 1'b1);
      end else begin
        stopped[q] = se_decode(q, k, e_full, 0, 2, 1'b0, 0, 3 + q);
      end
      if (soft_fault) begin
        int bursts = burst_blocks(se_lo(stopped[q]), stopped[q].e);
        se_expect_stop(stopped[q], StatusDmaWriteError, PhaseSoftOutput, 1'b0);
        fault[q] = add_fault(1'b1, se_lo(stopped[q]), se_hi(stopped[q]), late ? bursts * 3 / 4 : 1,
                             resp);
      end else begin
        int bursts = burst_blocks(rec_payload(stopped[q]), ncb(k));
        se_expect_stop(stopped[q], StatusDmaWriteError, PhaseRecordWrite, 1'b0);
        fault[q] = add_fault(1'b1, rec_payload(stopped[q]), rec_end(stopped[q]),
                             late ? bursts * 3 / 4 : 1, resp);
      end
      what[q] = resp == AxiRespSlvErr ? "SLVERR" : "DECERR";
      if (late) what[q] = {what[q], " on a late"};
      else what[q] = {what[q], " on the first"};
      if (soft_fault) what[q] = {what[q], " soft-output burst"};
      else what[q] = {what[q], " record burst"};
      if (shared_round) what[q] = {what[q], " of a shared read-out"};
      else what[q] = {what[q], " of an export read-out"};
      note($sformatf("%s: %s", stopped[q].name(), what[q]));
      post(stopped[q]);
      post(se_decode(q, 1088, 2 * 1088, q, 4, 1'(q % 2), q / 2, 9 + q));
    end
    wait_done(600_000);
    for (int q = 0; q < NumQueues; q++) begin
      check(fault[q].fired, $sformatf("%s: %s never reached the bus", stopped[q].name(), what[q]));
      check_bound(stopped[q], fault[q].fire_cycle);
      check_quiet(fault[q], what[q]);
      note($sformatf(
           "%s: %0d soft-output and %0d record bursts later than a cycle after the error",
           what[q],
           aw_after(se_lo(stopped[q]), se_hi(stopped[q]), fault[q].fire_cycle + 1),
           stopped[q].rec_check ? aw_after(stopped[q].rec_addr, rec_end(stopped[q]),
                                           fault[q].fire_cycle + 1) : 0
           ));
    end

    // The next job of each process takes what memory holds. A record whose header was never
    // written is the old one when no payload burst landed, and torn otherwise.
    for (int q = 0; q < NumQueues; q++) begin
      next_of[q] = null;
      if (stopped[q].rec_check) begin
        int state = record_state(stopped[q].packet);
        next_of[q] = se_next(q, stopped[q].packet, 1, state != wk_model_dpi_pkg::RecordOk,
                             {what[q], ", next job"});
        post(next_of[q]);
      end
    end
    wait_done(200_000);
  end
endtask

// An error response on the burst read of a combining export's read-out ends the job with
// DMA_READ_ERROR in phase 3: on its first and on a late burst, after a refused record, and in
// a read-out that also writes back. A job that does not combine reads its burst once.

task test_se_read_error();
  int k = 1088;
  int e = 2 * k;
  wk_top_job stopped[4];
  wk_top_fault fault[4];
  wk_top_job plain;
  string what[4] = '{
      "first burst of the re-read",
      "late burst of the re-read",
      "re-read of a shared read-out",
      "re-read after a refused record"
  };
  bus_setup(20, 5, 5, 2);
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8, 32'h100, 1, 0, 32'h0);
  service_on = 1'b1;

  for (int q = 0; q < NumQueues; q++) begin
    int loads;
    int nth;
    case (q)
      0: stopped[q] = se_harq(q, k, e, 0, 1'b1, 1'b0);
      1: stopped[q] = se_harq(q, 6144, 2 * 6144, 1, 1'b1, 1'b0, RecValid, 1'b1);
      2: stopped[q] = se_harq(q, k, e, 0, 1'b1, 1'b1);
      default: stopped[q] = se_harq(q, k, e, 0, 1'b1, 1'b0, RecWrongPid);
    endcase
    check(q != 3 || stopped[q].flags[FlagSbDiscarded], "wrong PID refused in the model");

    // The load reads the burst once, in one piece or two
    loads = se_load_bursts(stopped[q]);
    nth = q == 1 ? 2 * loads - 1 : loads + 1 + (q == 2);
    se_expect_stop(stopped[q], StatusDmaReadError, PhaseLlrRead, 1'b0);
    fault[q] = add_fault(1'b0, stopped[q].in_addr, stopped[q].in_addr + addr_t'(stopped[q].e), nth,
                         q % 2 ? AxiRespDecErr : AxiRespSlvErr);
    note($sformatf("%s: error on LLR burst %0d, the load takes %0d", stopped[q].name(), nth, loads));
    post(stopped[q]);
  end
  plain = se_decode(0, k, e, 2, 4, 1'b0, 1, 11);
  post(plain);
  wait_done(200_000);
  for (int q = 0; q < NumQueues; q++) begin
    check(fault[q].fired, $sformatf("%s: %s never reached the bus", stopped[q].name(), what[q]));
    check_bound(stopped[q], fault[q].fire_cycle);
  end
  check(bursts_between(1'b0, plain.in_addr, plain.in_addr + addr_t'(plain.e), plain.posted_cycle,
                       cycle) == se_load_bursts(plain), $sformatf(
        "%s: export without COMBINE reads its burst %0d times in bursts, expected %0d",
        plain.name(),
        bursts_between(
            1'b0, plain.in_addr, plain.in_addr + addr_t'(plain.e), plain.posted_cycle, cycle
        ),
        se_load_bursts(
            plain
        )
        ));

  // The next job of the shared read-out's process finds the old or a torn record
  begin
    wk_top_packet pkt = stopped[2].packet;
    int state = record_state(pkt);
    post(se_next(2, pkt, 3, state != wk_model_dpi_pkg::RecordOk, "after a re-read error"));
  end
  wait_done(100_000);
endtask

// Bursts of the load of a job's burst: the wrapped piece, then the unwrapped one
function int se_load_bursts(wk_top_job job);
  int n = ncb(job.k, job.code);
  int k0 = job.rv * (n / 4);
  int first = n - k0;
  if (job.e <= first) return burst_blocks(job.in_addr, job.e);
  return burst_blocks(job.in_addr + addr_t'(first), job.e - first) +
      burst_blocks(job.in_addr, first);
endfunction

// One held soft-output response. The held job ends with TIMEOUT in phase 10, the export jobs
// behind it go out on the spare ID before the response returns, and an encode on other
// clients does not wait for it. WR_DRAIN counts the bursts of the retired ID.

task test_se_held();
  int wdog = WdogLimitReset;
  wk_top_job held;
  wk_top_job bystander;
  wk_top_job behind[$];
  wk_top_fault rule;
  longint unsigned window_end;
  logic [31:0] value;
  hr_setup(wdog);

  held = se_decode(0, 1088, 2 * 1088, 0, 4, 1'b0, 0, 3);
  se_expect_stop(held, StatusTimeout, PhaseSoftOutput, 1'b1);
  rule = hold_range(1'b1, se_lo(held), se_hi(held), 1, 4 * wdog);
  post(held);
  for (int q = 1; q < 3; q++) begin
    wk_top_job job = se_decode(q, q == 1 ? 1088 : 320, q == 1 ? 2 * 1088 : 2 * 320, q, 4, 1'(q % 2),
                               q - 1, 5 + q);
    behind.push_back(job);
    post(job);
  end
  wait_fired(rule, 40_000, "held soft output");
  bystander = encode_job(3, 2048, 4096, 1, 3, 9, 1'b1);
  post(bystander);
  wait_record_of(held, 40_000, "held soft output");
  window_end = check_held(held, rule, wdog);
  check(rule.held_id / 2 == SeClient, $sformatf("soft output held on ID %0d", rule.held_id));
  reg_read(RegWrDrain, value);
  if (!rule.released) begin
    check(int'(value[3:0]) == writes_open_in(rule.lo, rule.hi) && value[3:0] != 0, $sformatf(
          "WR_DRAIN reads %0d with %0d soft-output bursts of the held job waiting",
          value[3:0],
          writes_open_in(
              rule.lo, rule.hi
          )
          ));
  end
  wait_done(200_000);
  check(record_cycle(3, bystander.index) < record_cycle(0, held.index), $sformatf(
        "encode written at %0d, after the held job's TIMEOUT at %0d",
        record_cycle(
            3, bystander.index
        ),
        record_cycle(
            0, held.index
        )
        ));
  wait_released();
  foreach (behind[i]) begin
    longint unsigned written = record_cycle(behind[i].queue, behind[i].index);
    check(written != 0 && written < rule.release_cycle, $sformatf(
          "%s written at %0d, held response released at %0d",
          behind[i].name(),
          written,
          rule.release_cycle
          ));
  end
  check_spare_id(1'b1, SeClient, rule, window_end, "soft output");

  // The released ID is back in use
  for (int q = 0; q < 3; q++) post(se_decode(q, 576, 2 * 576, q, 4, 1'(q % 2), q % 2, 20 + q));
  wait_done(200_000);
endtask

// Two held soft-output responses, one on each ID. A is held and times out, B waits without
// counting, goes out on the other ID and is held as well, and C finds both IDs retired, so
// it ends with TIMEOUT in phase 10 a window after B ended. C never issues a soft-output burst,
// and its record still carries WRITES_PENDING, as every TIMEOUT in phase 10 does. Encodes go
// on meanwhile.

task test_se_two_held();
  int wdog = WdogLimitReset;
  wk_top_job held_a;
  wk_top_job held_b;
  wk_top_job refused;
  wk_top_fault rule_a;
  wk_top_fault rule_b;
  longint unsigned end_a;
  longint unsigned end_b;
  longint unsigned written_c;
  logic [31:0] value;
  longint unsigned drained;
  int encodes = 0;
  hr_setup(wdog);

  held_a = se_decode(0, SeHeldK, 2 * SeHeldK, 0, 4, 1'b0, 0, 3);
  se_expect_stop(held_a, StatusTimeout, PhaseSoftOutput, 1'b1);
  rule_a = hold_range(1'b1, se_lo(held_a), se_hi(held_a), 1, 0);
  held_b = se_decode(1, SeHeldK, 2 * SeHeldK, 2, 4, 1'b1, 1, 7);
  se_expect_stop(held_b, StatusTimeout, PhaseSoftOutput, 1'b1);
  rule_b = hold_range(1'b1, se_lo(held_b), se_hi(held_b), 1, 0);
  refused = se_decode(2, 256, 2 * 256, 1, 4, 1'b0, 1, 11);
  se_expect_stop(refused, StatusTimeout, PhaseSoftOutput, 1'b1);
  post(held_a);
  post(held_b);
  post(refused);
  for (int n = 0; n < 4; n++) begin
    post(encode_job(3, n % 2 ? 2048 : 512, n % 2 ? 4096 : 1024, n, n, 2 * n, 1'(n % 2)));
    encodes++;
  end

  wait_record_of(refused, 80_000, "two held soft outputs");
  end_a = check_held(held_a, rule_a, wdog);
  end_b = check_held(held_b, rule_b, wdog);
  written_c = record_cycle(2, refused.index);
  check(!rule_a.released && !rule_b.released, "both responses still held when C ends");
  check(rule_b.fire_cycle + OrderSlack > end_a, $sformatf(
        "B's soft output went out at %0d, before A's window ended at %0d", rule_b.fire_cycle, end_a
        ));
  check(rule_a.held_id / 2 == SeClient && rule_b.held_id == (rule_a.held_id ^ 1), $sformatf(
        "A held on ID %0d, B on ID %0d", rule_a.held_id, rule_b.held_id));
  check(
      written_c + OrderSlack >= end_b + longint'(wdog) &&
        written_c <= end_b + longint'(wdog) + FaultBound,
      $sformatf("C refused from B's end at %0d, TIMEOUT written at %0d", end_b, written_c));
  note($sformatf("C: TIMEOUT written %0d cycles after B's window ended", written_c - end_b));
  reg_read(RegWrDrain, value);
  check(int'(value[3:0]) == writes_open(SeClient) && value[3:0] != 0, $sformatf(
        "WR_DRAIN reads %0d with %0d soft-output bursts waiting on both IDs",
        value[3:0],
        writes_open(
            SeClient
        )
        ));
  foreach (finished[i]) begin
    if (finished[i].queue == 3) begin
      check(written_c == 0 || record_cycle(3, finished[i].index) < written_c, $sformatf(
            "%s written at %0d, after C's TIMEOUT at %0d",
            finished[i].name(),
            record_cycle(
                3, finished[i].index
            ),
            written_c
            ));
      encodes--;
    end
  end
  check(encodes == 0, $sformatf("%0d encodes of queue 3 waited for the held soft output", encodes));

  // A's ID returns to use while B's is still held
  rule_a.release_hold();
  repeat (200) @(posedge vif.clk);
  post(se_decode(2, 576, 2 * 576, 0, 4, 1'b1, 0, 13));
  post(se_decode(0, 320, 2 * 320, 3, 4, 1'b0, 1, 17));
  wait_done(100_000);
  check(!rule_b.released, "export jobs after A's release complete while B is held");
  rule_b.release_hold();
  wait_bits(RegWrDrain, 32'hF, 32'h0, 4 * wdog, "WR_DRAIN back to 0 after both releases", drained);
  post(se_decode(1, 256, 2 * 256, 0, 4, 1'b0, 0, 19));
  post(encode_job(3, 320, 640, 0, 1, 2, 1'b1));
  wait_done(100_000);
endtask

// Watchdog expiry in the read-out: TIMEOUT in phase 10 with WRITES_PENDING and WR_DRAIN
// counting the held bursts, phase 6 in a shared read-out whose record write is held, and
// phase 3 on the re-read of a combining export

task test_se_watchdog();
  int wdog = WdogLimitReset;
  wk_top_job job;
  wk_top_job next;
  wk_top_fault rule;
  longint unsigned written;
  longint unsigned drained;
  longint unsigned last;
  logic [31:0] value;
  hr_setup(wdog);

  // Phase 10: a late soft-output burst held past the window
  job = se_decode(0, 6144, 3 * 6144 + 12, 0, 4, 1'b0, 0, 5);
  se_expect_stop(job, StatusTimeout, PhaseSoftOutput, 1'b1);
  rule = hold_range(1'b1, se_lo(job), se_hi(job), 9, 3 * wdog);
  post(job);
  wait_done(100_000);
  written = record_cycle(0, job.index);
  last = rule.last_beat_before(written);
  check(rule.fired && written != 0 && written < rule.release_cycle, $sformatf(
        "phase 10: TIMEOUT record at %0d, held response released at %0d",
        written,
        rule.release_cycle
        ));
  check(last != 0 && written >= last + longint'(wdog), $sformatf(
        "phase 10: TIMEOUT record at %0d, last soft-output response at %0d", written, last));
  check_bound(job, last + longint'(wdog));
  reg_read(RegWrDrain, value);
  if (cycle < rule.release_cycle) begin
    check(value[3:0] != 0 && int'(value[3:0]) == writes_open_in(rule.lo, rule.hi), $sformatf(
          "WR_DRAIN reads %0d with %0d soft-output bursts held",
          value[3:0],
          writes_open_in(
              rule.lo, rule.hi
          )
          ));
  end
  wait_bits(RegWrDrain, 32'hF, 32'h0, 8 * wdog, "WR_DRAIN back to 0", drained);
  check(drained + 2 >= rule.release_cycle, $sformatf(
        "WR_DRAIN read 0 at %0d, before the held response at %0d", drained, rule.release_cycle));
  check(aw_after(se_lo(job), se_hi(job), written) == 0, "no soft-output burst after the TIMEOUT");
  wait_released();

  // Phase 6: the second record payload burst of a shared read-out held past the window. The
  // soft output starts at position 0 with the walk, so it has been requested.
  job = se_harq(1, 1088, 2 * 1088, 0, 1'b1, 1'b1);
  se_expect_stop(job, StatusTimeout, PhaseRecordWrite, 1'b1);
  rule = hold_range(1'b1, rec_payload(job), rec_end(job), 2, 3 * wdog);
  expect_torn(job.packet);
  next = export_harq(2, job.packet, 1, 2 * 1088, 4, 1'b1, 1'b1, 1'b0, snr_pass(1088, 2 * 1088),
                     ChanAwgn, -1, 0, 0, 0.0, 9);
  check(next.flags[FlagSbDiscarded], "torn record refused in the model");
  post(job);
  post(next);
  wait_done(100_000);
  written = record_cycle(1, job.index);
  check(rule.fired && written < rule.release_cycle, $sformatf(
        "phase 6: TIMEOUT record at %0d, held response released at %0d",
        written,
        rule.release_cycle
        ));
  check_bound(job, window_start(job, rule) + longint'(wdog));
  check(first_read(job.rec_addr, rec_end(job), rule.fire_cycle) > rule.release_cycle, $sformatf(
        "record read again only after the held response at %0d", rule.release_cycle));
  wait_released();

  // Phase 3: the second burst of the re-read held past the window
  job = se_harq(3, 1088, 2 * 1088, 0, 1'b1, 1'b0);
  se_expect_stop(job, StatusTimeout, PhaseLlrRead, 1'b1);
  job.flag_mask[FlagWritesPending] = 1'b0;
  rule = hold_range(1'b0, job.in_addr, job.in_addr + addr_t'(job.e), se_load_bursts(job) + 2,
                    3 * wdog);
  post(job);
  wait_done(100_000);
  void'(check_held(job, rule, wdog));
  reg_read(RegWrDrain, value);
  note($sformatf("phase 3: WR_DRAIN reads %0d after the TIMEOUT", value[3:0]));
  wait_released();
  wait_bits(RegWrDrain, 32'hF, 32'h0, 8 * wdog, "WR_DRAIN back to 0", drained);
  post(se_decode(0, 320, 2 * 320, 1, 4, 1'b1, 1, 2));
  wait_done(100_000);
endtask

// Queue reset with RESET_DONE as its interrupt, a register write in the first cycle after it
// ends and a new export job right behind. Gives the cycle of the reset write.
task se_queue_reset_timed(input int q, input longint unsigned released, input string what,
                          output longint unsigned reset_cycle);
  longint unsigned done_cycle;
  longint unsigned done_edge;
  queue_polled[q] = 1'b0;
  reg_write(qreg(q, QrCtrl), 32'h3);
  reset_cycle = lite.aw_cycle;
  service_stop();
  lite.delay_max = 0;
  while (vif.irq[q] !== 1'b1 && cycle - reset_cycle < 60_000) @(posedge vif.clk);
  done_cycle = cycle;
  done_edge  = vif.edges;
  reg_write(qreg(q, QrCtrl), 32'h1);
  check(lite.aw_cycle == done_edge + 1, $sformatf(
        "%s: ENABLE write taken %0d cycles after RESET_DONE", what, lite.aw_cycle - done_edge));
  lite.delay_max = 2;
  if (released < reset_cycle) released = reset_cycle;
  check(vif.irq[q] === 1'b1 && done_cycle <= released + FaultBound, $sformatf(
        "%s: RESET_DONE at %0d, reset at %0d, last held response at %0d",
        what,
        done_cycle,
        reset_cycle,
        released
        ));
  note($sformatf("%s: queue %0d reset took %0d cycles", what, q, done_cycle - reset_cycle));
  read_check(qreg(q, QrCtrl), 32'h3, 32'h1, {what, ": ENABLE written right after the reset"});
  read_check(qreg(q, QrCqProd), 32'hFFF, 0, {what, ": CQ_PROD cleared"});
  check(records_written_since(q, reset_cycle) == 0, $sformatf(
        "%s: %0d records of queue %0d written after its reset",
        what,
        records_written_since(
            q, reset_cycle
        ),
        q
        ));
  queue_cleared(q);
  reg_write(qreg(q, QrStatus), 32'h4);
  reg_write(qreg(q, QrIntCause), 32'hF);
  queue_polled[q] = 1'b1;
  service_on = 1'b1;
endtask

// Queue reset in mid read-out: an export alone, whose soft-output bursts stop at the reset,
// and an export with write-back, whose torn record the next job of the process refuses once
// the held record response has returned

task test_se_queue_reset();
  wk_top_job victim;
  wk_top_job reader;
  wk_top_fault hold;
  longint unsigned reset_cycle;
  logic [31:0] value;
  bus_setup(20, 0, 0, 2);
  block_enable();
  sb_setup();
  queue_setup(0, 8, 32'h100, 1, 0, 32'h7);
  for (int q = 1; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;

  // Export alone at K=6144, a soft-output burst held for a while
  victim = se_decode(0, 6144, 3 * 6144 + 12, 0, 4, 1'b0, 0, 5);
  hold = hold_range(1'b1, se_lo(victim), se_hi(victim), 12, 1500);
  post(victim);
  post(se_decode(0, 1088, 2 * 1088, 1, 4, 1'b1, 1, 6));
  post(se_decode(1, 1088, 2 * 1088, 2, 4, 1'b0, 1, 7));
  post(se_decode(2, 320, ncb(320, 1'b1), 3, 4, 1'b1, 0, 8));
  wait_fired(hold, 100_000, "held soft output before the reset");
  se_queue_reset_timed(0, 0, "reset in an export read-out", reset_cycle);
  check(aw_after(se_lo(victim), se_hi(victim), reset_cycle + ResetSlack) == 0,
        "no soft-output burst of the stopped job after the reset");
  reg_read(RegWrDrain, value);
  note($sformatf("WR_DRAIN reads %0d after the reset, held response due at %0d", value[3:0],
                 hold.release_cycle));
  post(se_decode(0, 1088, 2 * 1088, 0, 4, 1'b0, 0, 9));
  wait_done(200_000);
  wait_released();

  // Export and write-back, the third record payload burst held long. The next job of the
  // process, on queue 1, waits for the response and refuses the torn record.
  victim = se_harq(0, 1088, 2 * 1088, 2, 1'b1, 1'b1);
  hold = hold_range(1'b1, rec_payload(victim), rec_end(victim), 3, HoldLong);
  expect_torn(victim.packet);
  reader = export_harq(1, victim.packet, 3, 2 * 1088, 4, 1'b1, 1'b1, 1'b0,
                       snr_pass(1088, 2 * 1088), ChanAwgn, -1, 0, 0, 0.0, 4);
  check(reader.flags[FlagSbDiscarded], "torn record refused in the model");
  post(victim);
  wait_fired(hold, 100_000, "held record write before the reset");
  post(reader);
  repeat (20) @(posedge vif.clk);
  se_queue_reset_timed(0, hold.release_cycle, "reset in a shared read-out", reset_cycle);
  check(aw_after(se_lo(victim), se_hi(victim), reset_cycle + ResetSlack) == 0 &&
        aw_after(victim.rec_addr, rec_end(victim), reset_cycle + ResetSlack) == 0,
        "no soft-output or record burst of the stopped job after the reset");
  post(se_decode(0, 320, 2 * 320, 0, 4, 1'b1, 1, 10));
  wait_done(100_000);
  check(first_read(victim.rec_addr, rec_end(victim), hold.fire_cycle) > hold.release_cycle,
        $sformatf("record read again only after the held response at %0d", hold.release_cycle));
  check(record_state(victim.packet) == wk_model_dpi_pkg::RecordCrc,
        "record torn by the queue reset fails its CRC-32 in memory");
endtask

// Global reset in mid read-out, then a register access in the first cycle and a new export
// job. The memory model drops every transfer in flight with the block.
task se_global_reset(input string what);
  logic [31:0] id_value;
  logic [1:0] resp;
  longint unsigned release_cycle;
  service_stop();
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
  fork
    lite.read32(RegId, id_value, resp);
    reg_write(RegWdogLimit, 32'd1800);
  join
  check(resp == AxiRespOkay && id_value == BlockId && lite.ar_cycle == release_cycle + 1,
        $sformatf(
        "%s: ID read %08h resp %0d taken %0d cycles after reset",
        what,
        id_value,
        resp,
        lite.ar_cycle - release_cycle
        ));
  lite.delay_max = 2;
  read_check(RegWdogLimit, 32'hFFFF, 32'd1800, {what, ": WDOG_LIMIT written right after reset"});
  read_check(RegWrDrain, 32'hF, 32'h0, {what, ": WR_DRAIN after reset"});
  tbl_reset();
  b_events.delete();
  for (int q = 0; q < NumQueues; q++) consumed[q] = 0;
  block_enable();
  sb_setup();
  queue_setup(1, 8);
  service_on = 1'b1;
endtask

task test_se_global_reset();
  wk_top_job victim;
  wk_top_job reader;
  wk_top_fault hold;
  longint unsigned reset_at;
  bus_setup(20, 10, 5, 2);
  block_enable();
  sb_setup();
  for (int q = 0; q < 3; q++) queue_setup(q, 8);
  service_on = 1'b1;

  // Export alone at K=6144, with other export jobs in flight
  victim = se_decode(0, 6144, 3 * 6144 + 12, 0, 4, 1'b0, 1, 5);
  hold = hold_range(1'b1, se_lo(victim), se_hi(victim), 12, 1500);
  post(victim);
  post(se_decode(1, 1088, 2 * 1088, 1, 4, 1'b1, 0, 6));
  post(se_decode(2, 6144, 2 * 6144, 2, 4, 1'b0, 0, 7));
  wait_fired(hold, 100_000, "held soft output before the reset");
  reset_at = cycle;
  se_global_reset("reset in an export read-out");
  check(aw_after(se_lo(victim), se_hi(victim), reset_at) == 0,
        "no soft-output burst of the stopped job after the reset");
  post(se_decode(1, 1088, 2 * 1088, 3, 4, 1'b0, 1, 8));
  wait_done(200_000);

  // Export and write-back: the old header stays over a partly new payload
  victim = se_harq(1, 1088, 2 * 1088, 2, 1'b1, 1'b1);
  hold = hold_range(1'b1, rec_payload(victim), rec_end(victim), 3, HoldLong);
  post(victim);
  wait_fired(hold, 100_000, "held record write before the reset");
  reset_at = cycle;
  se_global_reset("reset in a shared read-out");
  check(aw_after(se_lo(victim), se_hi(victim), reset_at) == 0 &&
        aw_after(victim.rec_addr, rec_end(victim), reset_at) == 0,
        "no soft-output or record burst of the stopped job after the reset");
  check(record_state(victim.packet) == wk_model_dpi_pkg::RecordCrc,
        "record cut by the global reset fails its CRC-32 in memory");
  reader = se_next(1, victim.packet, 1, 1'b1, "after the global reset");
  post(reader);
  wait_done(100_000);
endtask

// Full shared read-outs at K=8192 of both codes under slow, reordered responses with
// backpressure. Responses keep arriving, so no watchdog window may expire.

task test_se_readout_long();
  int k = SeFaultK;
  int latency = 70;
  int backpressure = 20;
  int gaps = 6;
  int reordered = 1;
  int plain = 0;
  void'($value$plusargs("plain=%d", plain));
  void'($value$plusargs("latency=%d", latency));
  void'($value$plusargs("backpressure=%d", backpressure));
  void'($value$plusargs("gaps=%d", gaps));
  void'($value$plusargs("reorder=%d", reordered));
  if (reordered != 0) hr_reorder_on();
  bus_setup(latency, backpressure, gaps, 3);
  note($sformatf("read latency %0d, backpressure %0d%%, response gaps %0d%%, reordering %0d",
                 latency, backpressure, gaps, reordered));
  block_enable();
  sb_setup();
  queue_setup(0, 8);
  queue_setup(1, 8);
  service_on = 1'b1;
  for (int n = 0; n < 4; n++) begin
    bit code = n % 2 == 1;
    int rate = n < 2 ? 4 : 0;
    wk_top_job job;
    // With +plain=1 the same write-backs run without export, for comparison
    if (plain != 0) begin
      wk_top_packet pkt = new_packet(k, -1, code);
      job = harq_job(n % 2, pkt, n < 2 ? 1 : 2, e_for_rate(k, rate, code), 4, 1'b0, 1'b0, 1'b1,
                     snr_fail(k, e_for_rate(k, rate, code)), ChanAwgn, -1, 0, 0);
    end else begin
      job = se_harq(n % 2, k, e_for_rate(k, rate, code), n < 2 ? 1 : 2, 1'b0, 1'b1, RecValid, code);
    end
    post(job);
    wait_done(200_000);
    note($sformatf("%s: %0d cycles from the descriptor read to the record", job.name(),
                   record_cycle(job.queue, job.index) - fetch_cycle(job)));
  end
endtask

// Design review SE-4: a CRC-32 mismatch in a stream of back-to-back combining export jobs at
// K=6144, measured against the same stream without it

task test_se_walk_repeat();
  int k = 6144;
  int e = ncb(k);
  int count = 6;
  int bad = 3;
  longint unsigned span[2];
  longint signed added;
  bus_setup(80, 0, 0, 0);
  poll_gap = 64;
  block_enable();
  sb_setup();
  queue_setup(0, 32);
  service_on = 1'b1;
  for (int stream = 0; stream < 2; stream++) begin
    wk_top_job jobs[$];
    for (int n = 0; n < count; n++) begin
      wk_top_packet pkt = new_packet(k);
      wk_top_job job;
      bit mismatch = stream == 1 && n == bad;
      preset_record(pkt, mismatch ? RecBadCrc : RecValid, snr_for(k, e, -4.0));
      job = export_harq(0, pkt, 2, e, 6, 1'b0, 1'b1, 1'b0, snr_for(k, e, -4.0), ChanAwgn, -1, n, 0,
                        0.0, n);
      check(job.flags[FlagSbDiscarded] == mismatch, $sformatf(
            "stream %0d job %0d: SB_DISCARDED %0b in the model", stream, n, mismatch));
      jobs.push_back(job);
    end
    foreach (jobs[i]) post(jobs[i]);
    wait_done(longint'(count) * longint'(k) * 6 + 100_000);
    span[stream] = record_cycle(0, jobs[count-1].index) - record_cycle(0, jobs[0].index);
    note($sformatf("stream %0d: %0d cycles from the first record to the last", stream,
                   span[stream]));
  end
  added = longint'(span[1]) - longint'(span[0]);
  $display("perf K=%0d export stream, CRC-32 mismatch: %0d cycles added (bound %0d)", k, added,
           FaultBound);
  check(added <= FaultBound, $sformatf(
        "CRC-32 mismatch in an export stream adds %0d cycles, over %0d", added, FaultBound));
endtask

// Random traffic with exports on half of the decodes, both codes and modes, reordered
// responses, and with faults also on the soft output and on the re-read of the read-out

task se_random_setup();
  hr_reorder_on();
  lm_pct = 50;
  se_pct = 50;
endtask

// A soft-output write error or a re-read error for an export job, or null
function wk_top_fault se_fault(wk_top_job job, logic [1:0] resp);
  if (!job.export_soft || $urandom_range(1) == 0) return null;
  // A record refused for its CRC-32 makes the load read the burst twice, so the re-read is
  // picked only after a load that read it once
  if (job.combine && !job.flags[FlagSbDiscarded] && $urandom_range(2) == 0) begin
    int loads = se_load_bursts(job);
    se_expect_stop(job, StatusDmaReadError, PhaseLlrRead, 1'b0);
    job.flag_mask[FlagSbDiscarded] = 1'b0;
    return add_fault(1'b0, job.in_addr, job.in_addr + addr_t'(job.e),
                     loads + $urandom_range(1, loads), resp);
  end
  se_expect_stop(job, StatusDmaWriteError, PhaseSoftOutput, 1'b0);
  job.flag_mask[FlagSbDiscarded] = 1'b0;
  return add_fault(1'b1, se_lo(job), se_hi(job),
                   $urandom_range(1, burst_blocks(se_lo(job), job.e)), resp);
endfunction

task test_se_random(input bit with_faults = 1'b0);
  int jobs_per_queue = 10;
  int posters;
  int exports = 0;
  int combined = 0;
  int shared = 0;
  int soft_faults = 0;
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
          job = kind < 40 ? random_harq(qq, k) : kind < 55 ? random_encode_job(qq) :
              random_decode(qq, k);
          if (job.export_soft) begin
            exports++;
            if (job.combine) combined++;
            if (job.rec_written) shared++;
          end
          if (with_faults && n > 0 && $urandom_range(99) < 20) begin
            logic [1:0] resp = $urandom_range(1) ? AxiRespSlvErr : AxiRespDecErr;
            wk_top_fault fault = se_fault(job, resp);
            if (fault != null) soft_faults++;
            if (fault == null) fault = harq_fault(job, resp);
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
            job.soft_check = 1'b0;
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
  wait_done(800_000);
  foreach (faulted[i]) begin
    check(causes[i].fired, $sformatf("%s: fault never reached the bus", faulted[i].name()));
    check_bound(faulted[i], causes[i].fire_cycle, older_jobs[i]);
  end
  note($sformatf(
       "%0d export jobs, %0d of them combining and %0d writing back, %0d stopped in the read-out",
       exports,
       combined,
       shared,
       soft_faults
       ));
  note($sformatf("%0d jobs stopped on an injected error", faulted.size()));
  check(exports > 0, "export jobs in the run");
endtask

// Throughput with EXPORT on every job, as test_perf measures it. With write-back every job
// also combines and fails, as in test_perf_harq. A target of 0 prints the figure alone.

task se_perf(input int k, input int count, input real target, input bit code, input bit log_map,
             input bit writeback);
  wk_top_job jobs[$];
  longint unsigned first;
  longint unsigned last;
  real rate;
  string label = {log_map ? "log-MAP " : "", code_label(code)};
  int e = ncb(k, code);
  bus_setup(80, 0, 0, 0);
  poll_gap = 64;
  block_enable();
  if (writeback) sb_setup();
  queue_setup(0, 32);
  service_on = 1'b1;
  for (int n = 0; n < count; n++) begin
    wk_top_job job;
    if (writeback) begin
      wk_top_packet pkt = new_packet(k, -1, code);
      preset_record(pkt, RecValid, snr_for(k, e, -4.0));
      job = export_harq(0, pkt, 2, e, 6, 1'b0, 1'b1, 1'b1, snr_for(k, e, -4.0), ChanAwgn, -1,
                        n % 32, int'(log_map), 0.0, (n * 11) % 32);
      check(job.rec_written && !job.flags[FlagSbDiscarded], $sformatf(
            "job %0d combines and fails in the model", n));
    end else begin
      job = export_decode(0, k, e, 0, 6, 1'b0, ChanAwgn, snr_for(k, e, 1.0), n % 32, code,
                          int'(log_map), (n * 11) % 32);
    end
    jobs.push_back(job);
  end
  foreach (jobs[i]) post(jobs[i]);
  wait_done(longint'(count) * longint'(k) * 16 + 100_000);
  first = record_cycle(0, jobs[1].index);
  last  = record_cycle(0, jobs[count-1].index);
  check(first != 0 && last > first, "records of the throughput run seen");
  if (last > first) begin
    rate = real'(k) * real'(count - 2) / real'(last - first);
    if (target > 0.0) begin
      $display("perf %sK=%0d, export: %0.3f decoded bits per clock over %0d jobs (target %0.2f)",
               label, k, rate, count - 2, target);
      check(rate >= target, $sformatf(
            "%sK=%0d with export: throughput %0.3f below %0.2f", label, k, rate, target));
    end else begin
      string what = writeback ? "export and write-back" : "export";
      $display("perf %sK=%0d, %s, %0d decoders: %0.3f decoded bits per clock over %0d jobs (no target)",
               label, k, what, num_siso, rate, count - 2);
    end
  end
endtask
