// Read-out stopped by a write error and then by its watchdog while a write of the job stays held

task run_test_ro_stop2(input string name, output bit found);
  found = 1'b1;
  case (name)
    "ro_stop_watchdog_record": test_ro_stop_watchdog_record();
    "ro_stop_watchdog_soft": test_ro_stop_watchdog_soft();
    default: found = 1'b0;
  endcase
endtask

localparam int RecordWriteClient = 2;
localparam int RoWatchdog = 400;

// Cycles that the held burst stays out after the other jobs have finished
localparam int RoReleaseDelay = 3000;

// Bus history of one job

// Last B response of the job's write bursts before a cycle, 0 when none
function longint unsigned ro_last_response(wk_top_job job, longint unsigned limit);
  longint unsigned last = 0;
  foreach (wr_seen[i]) begin
    if (!ro_burst_of(job, i)) continue;
    if (wr_seen[i].b_cycle != 0 && wr_seen[i].b_cycle < limit && wr_seen[i].b_cycle > last)
      last = wr_seen[i].b_cycle;
  end
  return last;
endfunction

// Write bursts of the job issued before a cycle and still without their B response in it
function int ro_open_at(wk_top_job job, longint unsigned at);
  int open = 0;
  foreach (wr_seen[i]) begin
    if (!ro_burst_of(job, i) || wr_seen[i].aw_cycle >= at) continue;
    if (wr_seen[i].b_cycle == 0 || wr_seen[i].b_cycle > at) open++;
  end
  return open;
endfunction

// Checks

// The decoded-output SLVERR came after the held burst was taken, and the TIMEOUT record went
// out a full window after the job's last response, with the held burst still unanswered
function void ro_check_timeout(wk_top_job job, wk_top_fault hold, wk_top_fault error, int wdog,
                               string what);
  longint unsigned written = record_cycle(job.queue, job.index);
  longint unsigned last = ro_last_response(job, job.record_aw);
  int open = ro_open_at(job, job.record_aw);
  check(error.fired && hold.taken_cycle != 0 && error.fire_cycle > hold.taken_cycle, $sformatf(
        "%s: SLVERR at %0d, held burst taken at %0d",
        what,
        error.fire_cycle,
        hold.taken_cycle
        ));
  note($sformatf("%s: completion record issued at %0d with %0d write bursts of the job open", what,
                 job.record_aw, open));
  check(job.record_aw != 0 && !hold.released && open != 0, $sformatf(
        "%s: completion record issued at %0d with %0d write bursts of the job open, held burst %s",
        what,
        job.record_aw,
        open,
        hold.released ? $sformatf("released at %0d", hold.release_cycle) : "still held"
        ));
  check(last != 0 && written >= last + longint'(wdog), $sformatf(
        "%s: TIMEOUT record written at %0d, last response of the job at %0d, WDOG_LIMIT %0d",
        what,
        written,
        last,
        wdog
        ));
  check_bound(job, last + longint'(wdog));
endfunction

// WR_DRAIN counts the held bursts until the release and returns to 0 after it
task ro_release(input wk_top_fault hold, input int wdog, input string what);
  logic [31:0] value;
  longint unsigned drained;
  int open = writes_open_in(hold.lo, hold.hi);
  reg_read(RegWrDrain, value);
  check(!hold.released && value[3:0] != 0 && int'(value[3:0]) == open, $sformatf(
        "%s: WR_DRAIN reads %0d with %0d bursts of the stopped job held", what, value[3:0], open));
  hold.release_hold();
  note($sformatf("%s: held response released at %0d", what, hold.release_cycle));
  wait_bits(RegWrDrain, 32'hF, 32'h0, 8 * wdog, {what, ": WR_DRAIN back to 0"}, drained);
endtask

// A: a combining binary write-back (K=512, one iteration) whose decoded output gets SLVERR once
// its first record burst is out, with that burst's B held until the test releases it. The job
// ends with TIMEOUT in phase 6 without WRITES_PENDING and leaves a torn record, which the next
// job of the process refuses after the release.

task test_ro_stop_watchdog_record();
  int k = 512;
  int e = 2 * k;
  string what = "decoded-output SLVERR of a write-back whose first record burst stays unanswered";
  wk_top_packet pkt;
  wk_top_packet other;
  wk_top_job job;
  wk_top_job next;
  wk_top_job others[$];
  wk_top_fault record_hold;
  wk_top_fault output_hold;
  wk_top_fault output_error;
  ro_setup(RoWatchdog);

  pkt = new_packet(k);
  preset_record(pkt, RecValid, snr_fail(k, ncb(k)));
  job = harq_job(0, pkt, 0, e, 1, 1'b0, 1'b1, 1'b1, snr_fail(k, e), ChanAwgn, -1, 0, 0);
  check(job.rec_written && !job.flags[FlagSbDiscarded], $sformatf(
        "%s combines, fails and writes back in the model", job.name()));
  se_expect_stop(job, StatusTimeout, PhaseRecordWrite, 1'b0);
  record_hold = hold_range(1'b1, rec_payload(job), rec_end(job), 1, 0);
  held_error(job.out_addr, job.out_addr + addr_t'(job.out_bytes), 1, record_hold, null, output_hold,
             output_error);
  note($sformatf("%s: %s, WDOG_LIMIT %0d", job.name(), what, RoWatchdog));
  post(job);
  wait_done(40_000);
  ro_check_timeout(job, record_hold, output_error, RoWatchdog, what);
  check(first_aw(job.rec_addr, rec_payload(job), job.posted_cycle) == 0,
        $sformatf("%s: no record header written", what));

  // Other queue while the burst is held
  other = new_packet(1088);
  others.push_back(harq_job(1, other, 2, 2 * 1088, 4, 1'b0, 1'b0, 1'b1, snr_fail(1088, 2 * 1088)));
  check(others[0].rec_written, $sformatf("%s fails and writes back in the model", others[0].name()));
  others.push_back(decode_job(1, 1088, 2 * 1088, 1, 4, 1'b1, ChanAwgn, snr_for(1088, 2 * 1088, 2.0),
                              7));
  foreach (others[i]) post(others[i]);
  wait_done(100_000);
  repeat (RoReleaseDelay) @(posedge vif.clk);
  check_spare_id(1'b1, RecordWriteClient, record_hold, job.record_aw, "record write-back");
  check(aw_after(job.rec_addr, rec_end(job), job.record_aw) == 0, $sformatf(
        "%s: no record burst of the process after the TIMEOUT", what));
  ro_release(record_hold, RoWatchdog, what);

  // Next job of the process
  pkt.record.delete();
  next = harq_job(0, pkt, 1, e, 4, 1'b0, 1'b1, 1'b0, snr_pass(k, e));
  check(next.flags[FlagSbDiscarded], $sformatf(
        "%s: the model refuses the torn record for %s", what, next.name()));
  post(next);
  wait_done(100_000);
endtask

// B: an export-only job (K=512, one iteration) whose decoded output gets SLVERR once its first
// soft-output burst is out, with that burst's B held until the test releases it. The job ends
// with TIMEOUT in phase 10 and WRITES_PENDING.

task test_ro_stop_watchdog_soft();
  int k = 512;
  int e = 2 * k;
  string what = "decoded-output SLVERR of an export whose first soft-output burst stays unanswered";
  wk_top_job job;
  wk_top_job others[$];
  wk_top_fault soft_hold;
  wk_top_fault output_hold;
  wk_top_fault output_error;
  ro_setup(RoWatchdog);

  job = export_decode(0, k, e, 0, 1, 1'b0, ChanAwgn, snr_fail(k, e), 0, 1'b0, 0, 11);
  se_expect_stop(job, StatusTimeout, PhaseSoftOutput, 1'b1);
  soft_hold = hold_range(1'b1, se_lo(job), se_hi(job), 1, 0);
  held_error(job.out_addr, job.out_addr + addr_t'(job.out_bytes), 1, soft_hold, null, output_hold,
             output_error);
  note($sformatf("%s: %s, WDOG_LIMIT %0d", job.name(), what, RoWatchdog));
  post(job);
  wait_done(40_000);
  ro_check_timeout(job, soft_hold, output_error, RoWatchdog, what);

  // Other queue while the burst is held
  others.push_back(export_decode(1, 1088, 2 * 1088, 2, 4, 1'b1, ChanAwgn,
                                 snr_for(1088, 2 * 1088, 2.0), 0, 1'b0, 0, 21));
  others.push_back(decode_job(1, 576, 2 * 576, 1, 4, 1'b1, ChanAwgn, snr_for(576, 2 * 576, 2.0), 5));
  foreach (others[i]) post(others[i]);
  wait_done(100_000);
  repeat (RoReleaseDelay) @(posedge vif.clk);
  check_spare_id(1'b1, SeClient, soft_hold, job.record_aw, "soft output");
  check(aw_after(se_lo(job), se_hi(job), job.record_aw) == 0, $sformatf(
        "%s: no soft-output burst of the job after the TIMEOUT", what));
  ro_release(soft_hold, RoWatchdog, what);

  // The queue runs on
  post(export_decode(0, k, e, 1, 4, 1'b1, ChanAwgn, snr_for(k, e, 2.0), 0, 1'b0, 0, 13));
  wait_done(100_000);
endtask
