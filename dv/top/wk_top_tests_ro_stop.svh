// Read-out stopped by a write error: completion order, record header and WRITES_PENDING

task run_test_ro_stop(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ro_stop_writeback_output_error": test_ro_stop_writeback_output_error();
    "ro_stop_export_output_error": test_ro_stop_export_output_error();
    "ro_stop_soft_error_header": test_ro_stop_soft_error_header();
    "ro_stop_output_error_header": test_ro_stop_output_error_header();
    "ro_stop_writes_pending": test_ro_stop_writes_pending();
    "ro_stop_output_error_both": test_ro_stop_output_error_both();
    default: found = 1'b0;
  endcase
endtask

// Cycles that a held B response stays out after its burst, well inside the watchdog window
localparam int RoHeld = 600;

task ro_setup(input int wdog = WdogLimitReset);
  bus_setup(20, 0, 0, 2);
  write_latency = 10;
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8, 32'h100, 1, 0, 32'h0);
  reg_write(RegWdogLimit, wdog);
  service_on = 1'b1;
endtask

// Fault rules

function wk_top_fault watch_write(addr_t lo, addr_t hi, int nth);
  wk_top_fault rule = add_fault(1'b1, lo, hi, nth, AxiRespOkay, 0);
  rule.watch = 1'b1;
  return rule;
endfunction

// SLVERR on the nth write burst into [lo, hi), held until the bursts of the given rules have
// been taken. The error rule gives the cycle of the response.
function void held_error(addr_t lo, addr_t hi, int nth, wk_top_fault first, wk_top_fault second,
                         output wk_top_fault hold_rule, output wk_top_fault error_rule);
  hold_rule = hold_range(1'b1, lo, hi, nth, 0);
  hold_rule.release_after.push_back(first);
  if (second != null) hold_rule.release_after.push_back(second);
  error_rule = add_fault(1'b1, lo, hi, nth, AxiRespSlvErr);
endfunction

// Jobs

// Moves the decoded output so that it starts at a byte offset within a 128-byte block
function void ro_place_output(wk_top_job job, int offset);
  job.out_addr = alloc(job.out_bytes + 128, 0) + addr_t'(offset);
  allow(job.out_addr, job.out_bytes);
endfunction

// A retransmission of the packet that combines with the record the stopped job should have left
function wk_top_job ro_next(int q, wk_top_packet pkt, int rv, string what);
  wk_top_job job = harq_job(q, pkt, rv, 2 * pkt.k, 4, 1'b0, 1'b1, 1'b0,
                            snr_pass(pkt.k, 2 * pkt.k), ChanAwgn, -1, 0, 0);
  check(!job.flags[FlagSbDiscarded], $sformatf(
        "%s: the model combines %s with the written-back record", what, job.name()));
  return job;
endfunction

// Write bursts of a job: its output, its record write-back with HARQ set and its soft output
function bit ro_burst_of(wk_top_job job, int index);
  longint out_lo = longint'(job.out_addr);
  longint rec_lo = longint'(job.rec_addr);
  longint soft_lo = longint'(job.soft_addr);
  addr_t addr = wr_seen[index].addr;
  int len = wr_seen[index].len;
  if (wr_seen[index].aw_cycle < job.posted_cycle || wr_seen[index].id <= CplIdLast) return 1'b0;
  if (burst_reaches(addr, len, out_lo, out_lo + longint'(job.out_bytes))) return 1'b1;
  if (job.harq && burst_reaches(addr, len, rec_lo, rec_lo + longint'(job.rec_bytes))) return 1'b1;
  return job.export_soft && burst_reaches(addr, len, soft_lo, soft_lo + longint'(job.e));
endfunction

// Every write burst of the job has its B response before the job's completion record is
// issued, and none goes out after it
function void ro_check_answered(wk_top_job job, string what);
  longint unsigned issued = job.record_aw;
  int bursts = 0;
  int open = 0;
  int late = 0;
  string first = "";
  foreach (wr_seen[i]) begin
    if (!ro_burst_of(job, i)) continue;
    bursts++;
    if (issued == 0 || wr_seen[i].aw_cycle >= issued) begin
      late++;
    end else if (wr_seen[i].b_cycle == 0 || wr_seen[i].b_cycle >= issued) begin
      if (open == 0) begin
        first = $sformatf(
            ", the first at 0x%012h on ID %0d (%s)",
            wr_seen[i].addr,
            wr_seen[i].id,
            wr_seen[i].b_cycle == 0 ? "no response yet" :
                $sformatf("answered at %0d", wr_seen[i].b_cycle)
        );
      end
      open++;
    end
  end
  note($sformatf("%s: completion record issued at %0d after %0d write bursts of the job", what,
                 issued, bursts));
  check(issued != 0 && open == 0 && late == 0, $sformatf(
        "%s: completion record issued at %0d with %0d of the job's %0d write bursts still without a B response%s, %0d issued after it",
        what,
        issued,
        open,
        bursts,
        first,
        late
        ));
endfunction

// The record's header went out after its last payload burst was taken, and before the
// completion record
function void ro_check_header(wk_top_job job, wk_top_fault payload_last, string what);
  longint unsigned header = first_aw(job.rec_addr, job.rec_addr + addr_t'(SbHeaderBytes),
                                     payload_last.taken_cycle);
  string seen = header == 0 ? "no record header written" :
      $sformatf("record header written at %0d", header);
  check(header != 0 && job.record_aw != 0 && header < job.record_aw, $sformatf(
        "%s: %s after the last payload burst was taken at %0d, completion record issued at %0d",
        what,
        seen,
        payload_last.taken_cycle,
        job.record_aw
        ));
endfunction

// A: a double-binary write-back whose first decoded-output burst gets SLVERR once the first
// record burst is out, with that record burst's B held past the error. The completion record
// (phase 5) waits for the record burst's response. Whether the stopped write-back still wrote
// its header is left open, as the stop may come after its last payload burst.

task test_ro_stop_writeback_output_error();
  int k = 384;
  int e = 1152;
  string what = "double-binary write-back, decoded-output SLVERR beside a held record burst";
  wk_top_packet pkt;
  wk_top_job job;
  wk_top_fault record_hold;
  wk_top_fault output_hold;
  wk_top_fault output_error;
  ro_setup();

  pkt = new_packet(k, -1, 1'b1);
  job = harq_job(0, pkt, 3, e, 1, 1'b0, 1'b0, 1'b1, snr_fail(k, e), ChanAwgn, -1, 0, 0);
  check(job.rec_written, $sformatf("%s fails and writes back in the model", job.name()));
  se_expect_stop(job, StatusDmaWriteError, PhaseOutputWrite, 1'b0);
  job.rec_check = 1'b0;
  record_hold = hold_range(1'b1, rec_payload(job), rec_end(job), 1, RoHeld);
  held_error(job.out_addr, job.out_addr + addr_t'(job.out_bytes), 1, record_hold, null, output_hold,
             output_error);
  note($sformatf("%s: %s", job.name(), what));
  post(job);
  wait_done(100_000);

  check(output_error.fired && record_hold.taken_cycle != 0 &&
            output_error.fire_cycle > record_hold.taken_cycle &&
            output_error.fire_cycle < record_hold.release_cycle, $sformatf(
        "%s: SLVERR at %0d, first record burst taken at %0d and answered from %0d",
        what,
        output_error.fire_cycle,
        record_hold.taken_cycle,
        record_hold.release_cycle
        ));
  ro_check_answered(job, what);
endtask

// B: an export job whose second decoded-output burst gets SLVERR once the first soft-output
// burst is out, with that soft-output burst's B held past the error

task test_ro_stop_export_output_error();
  int k = 512;
  int e = 1536;
  string what = "double-binary export, second decoded-output burst SLVERR beside a held soft-output burst";
  wk_top_job job;
  wk_top_fault soft_hold;
  wk_top_fault output_hold;
  wk_top_fault output_error;
  ro_setup();

  job = export_decode(0, k, e, 0, 1, 1'b0, ChanAwgn, snr_for(k, e, 2.0), 0, 1'b1, 0, 5);
  ro_place_output(job, 96);
  check(burst_blocks(job.out_addr, job.out_bytes) == 2, "decoded output in two bursts");
  se_expect_stop(job, StatusDmaWriteError, PhaseOutputWrite, 1'b0);
  soft_hold = hold_range(1'b1, se_lo(job), se_hi(job), 1, RoHeld);
  held_error(job.out_addr, job.out_addr + addr_t'(job.out_bytes), 2, soft_hold, null, output_hold,
             output_error);
  note($sformatf("%s: %s", job.name(), what));
  post(job);
  wait_done(100_000);

  check(output_error.fired && soft_hold.taken_cycle != 0 &&
            output_error.fire_cycle < soft_hold.release_cycle, $sformatf(
        "%s: SLVERR at %0d, first soft-output burst taken at %0d and answered from %0d",
        what,
        output_error.fire_cycle,
        soft_hold.taken_cycle,
        soft_hold.release_cycle
        ));
  ro_check_answered(job, what);
endtask

// C: an export and write-back job whose last soft-output burst gets SLVERR only once every
// record payload burst has been taken. The read-out stops with the payload whole, so the header
// is written and the record stays intact: the next job of the process combines with it.

task test_ro_stop_soft_error_header();
  int k = 448;
  int e = 1229;
  string what = "soft-output SLVERR after the whole record payload";
  wk_top_packet pkt;
  wk_top_job job;
  wk_top_job next;
  wk_top_fault payload_last;
  wk_top_fault soft_hold;
  wk_top_fault soft_error;
  ro_setup();

  pkt = new_packet(k, 143, 1'b0);
  job = export_harq(0, pkt, 0, e, 4, 1'b0, 1'b0, 1'b1, snr_fail(k, e), ChanAwgn, -1, 0, 0, 0.0, 5);
  check(job.rec_written, $sformatf("%s fails and writes back in the model", job.name()));
  se_expect_stop(job, StatusDmaWriteError, PhaseSoftOutput, 1'b0);
  job.rec_written = 1'b1;
  payload_last = watch_write(rec_payload(job), rec_end(job), burst_blocks(rec_payload(job), ncb(k)));
  held_error(se_lo(job), se_hi(job), burst_blocks(se_lo(job), e), payload_last, null, soft_hold,
             soft_error);
  next = ro_next(0, pkt, 1, what);
  note($sformatf("%s: %s", job.name(), what));
  post(job);
  post(next);
  wait_done(100_000);

  check(soft_error.fired && payload_last.taken_cycle != 0 &&
            soft_error.fire_cycle > payload_last.taken_cycle, $sformatf(
        "%s: SLVERR at %0d, last record payload burst taken at %0d",
        what,
        soft_error.fire_cycle,
        payload_last.taken_cycle
        ));
  ro_check_header(job, payload_last, what);
  ro_check_answered(job, what);
endtask

// D: a write-back whose second decoded-output burst gets SLVERR only once every record payload
// burst has been taken. The header is still written, before the completion record (phase 5).

task test_ro_stop_output_error_header();
  int k = 832;
  int e = 2198;
  string what = "decoded-output SLVERR after the whole record payload";
  wk_top_packet pkt;
  wk_top_job job;
  wk_top_job next;
  wk_top_fault payload_last;
  wk_top_fault output_hold;
  wk_top_fault output_error;
  ro_setup();

  pkt = new_packet(k, 150, 1'b0);
  job = harq_job(0, pkt, 0, e, 4, 1'b0, 1'b0, 1'b1, snr_fail(k, e), ChanAwgn, -1, 0, 0);
  check(job.rec_written, $sformatf("%s fails and writes back in the model", job.name()));
  ro_place_output(job, 64);
  check(burst_blocks(job.out_addr, job.out_bytes) == 2, "decoded output in two bursts");
  se_expect_stop(job, StatusDmaWriteError, PhaseOutputWrite, 1'b0);
  job.rec_written = 1'b1;
  payload_last = watch_write(rec_payload(job), rec_end(job), burst_blocks(rec_payload(job), ncb(k)));
  held_error(job.out_addr, job.out_addr + addr_t'(job.out_bytes), 2, payload_last, null,
             output_hold, output_error);
  next = ro_next(0, pkt, 2, what);
  note($sformatf("%s: %s", job.name(), what));
  post(job);
  post(next);
  wait_done(100_000);

  check(output_error.fired && payload_last.taken_cycle != 0 &&
            output_error.fire_cycle > payload_last.taken_cycle, $sformatf(
        "%s: SLVERR at %0d, last record payload burst taken at %0d",
        what,
        output_error.fire_cycle,
        payload_last.taken_cycle
        ));
  ro_check_header(job, payload_last, what);
  ro_check_answered(job, what);
endtask

// E: an export and write-back job whose second record burst is never answered while every
// soft-output burst is. Its watchdog ends it with TIMEOUT in phase 6, and since the read-out
// had begun the record carries WRITES_PENDING. The late response then frees the process, and
// its next job refuses the torn record.

task test_ro_stop_writes_pending();
  int wdog = 400;
  int k = 256;
  int e = 406;
  string what = "record write held past the window, soft output answered";
  wk_top_packet pkt;
  wk_top_job job;
  wk_top_fault record_hold;
  int soft_bursts = 0;
  int soft_open = 0;
  ro_setup(wdog);

  pkt = new_packet(k, 72, 1'b0);
  job = export_harq(0, pkt, 3, e, 4, 1'b0, 1'b0, 1'b1, snr_fail(k, e), ChanAwgn, -1, 0, 0, 0.0, 3);
  check(job.rec_written, $sformatf("%s fails and writes back in the model", job.name()));
  se_expect_stop(job, StatusTimeout, PhaseRecordWrite, 1'b1);
  record_hold = hold_range(1'b1, rec_payload(job), rec_end(job), 2, 0);
  note($sformatf("%s: %s, WDOG_LIMIT %0d", job.name(), what, wdog));
  post(job);
  wait_done(40_000);

  foreach (wr_seen[i]) begin
    longint soft_lo = longint'(job.soft_addr);
    if (wr_seen[i].aw_cycle < job.posted_cycle ||
        !burst_reaches(wr_seen[i].addr, wr_seen[i].len, soft_lo, soft_lo + longint'(e)))
      continue;
    soft_bursts++;
    if (wr_seen[i].b_cycle == 0 || wr_seen[i].b_cycle >= job.record_aw) soft_open++;
  end
  check(record_hold.fired && !record_hold.released && soft_bursts != 0 && soft_open == 0,
        $sformatf(
        "%s: record burst held from %0d, %0d of %0d soft-output bursts unanswered at the TIMEOUT",
        what,
        record_hold.fire_cycle,
        soft_open,
        soft_bursts
        ));

  record_hold.release_hold();
  post(se_next(0, pkt, 1, 1'b1, what));
  wait_done(100_000);
endtask

// F: a decoded-output SLVERR held until both a record burst and a soft-output burst are out,
// each with its B held past the error, for either code

task test_ro_stop_output_error_both();
  ro_setup();
  for (int code = 0; code < 2; code++) begin
    int k = code ? 768 : 1088;
    int e = 2 * k;
    string what = $sformatf(
        "%sdecoded-output SLVERR beside a held record burst and a held soft-output burst",
        code_label(1'(code))
    );
    wk_top_packet pkt;
    wk_top_job job;
    wk_top_fault record_hold;
    wk_top_fault soft_hold;
    wk_top_fault output_hold;
    wk_top_fault output_error;

    pkt = new_packet(k, -1, 1'(code));
    job = export_harq(code, pkt, 0, e, 4, 1'b0, 1'b0, 1'b1, snr_fail(k, e), ChanAwgn, -1, 0, 0,
                      0.0, 9);
    check(job.rec_written, $sformatf("%s fails and writes back in the model", job.name()));
    se_expect_stop(job, StatusDmaWriteError, PhaseOutputWrite, 1'b0);
    job.rec_check = 1'b0;
    record_hold = hold_range(1'b1, rec_payload(job), rec_end(job), 1, RoHeld);
    soft_hold = hold_range(1'b1, se_lo(job), se_hi(job), 1, RoHeld + 200);
    held_error(job.out_addr, job.out_addr + addr_t'(job.out_bytes), 1, record_hold, soft_hold,
               output_hold, output_error);
    note($sformatf("%s: %s", job.name(), what));
    post(job);
    wait_done(100_000);

    check(output_error.fired && record_hold.taken_cycle != 0 && soft_hold.taken_cycle != 0 &&
              output_error.fire_cycle < record_hold.release_cycle &&
              output_error.fire_cycle < soft_hold.release_cycle, $sformatf(
          "%s: SLVERR at %0d, record burst answered from %0d, soft-output burst from %0d",
          what,
          output_error.fire_cycle,
          record_hold.release_cycle,
          soft_hold.release_cycle
          ));
    ro_check_answered(job, what);
  end
endtask
