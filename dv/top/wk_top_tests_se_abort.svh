// Soft-output export at the top level: a read-out stopped by its watchdog after its walk

task run_test_se_abort(input string name, output bit found);
  found = 1'b1;
  case (name)
    "se_abort_after_walk": test_se_abort_after_walk();
    default: found = 1'b0;
  endcase
endtask

// The next job of a stopped job's process, combining with the record the model expects
function wk_top_job se_abort_next(int q, wk_top_packet pkt, int rv);
  wk_top_job job = export_harq(q, pkt, rv, 2 * pkt.k, 4, 1'b0, 1'b1, 1'b0,
                               snr_pass(pkt.k, 2 * pkt.k), ChanAwgn, -1, 0, 0, 0.0, 11);
  check(!job.flags[FlagSbDiscarded], $sformatf(
        "%s: the model accepts the record of the stopped job", job.name()));
  return job;
endfunction

// Last B response of a stopped job's soft output, and of its record with one, before a cycle
function longint unsigned se_last_response(wk_top_job job, longint unsigned limit);
  longint unsigned found = 0;
  foreach (b_events[i]) begin
    if (b_events[i].cycle >= limit) continue;
    if (burst_touches(b_events[i].addr, b_events[i].len, se_lo(job), se_hi(job)) ||
        (job.rec_check && burst_touches(b_events[i].addr, b_events[i].len, job.rec_addr,
                                        rec_end(job))))
      found = b_events[i].cycle;
  end
  return found;
endfunction

// The last soft-output burst of an export job is held until released, so its walk is over and
// only that response is outstanding when its window runs out. The job ends with TIMEOUT in
// phase 10 and WRITES_PENDING, and its read-out ends with it, so the export and write-back
// read-out of another process and the next job of the held job's own process complete while
// the response is still held. Round 0 holds an export-only read-out with an OKAY response,
// round 1 a read-out that also writes its record back, with SLVERR. The record part of round 1
// is over before the window starts and stays whole. Once released, the late response is
// dropped: WR_DRAIN returns to 0 and no queue sees an error.

task test_se_abort_after_walk();
  int wdog = WdogLimitReset;
  hr_setup(wdog);

  for (int round = 0; round < 2; round++) begin
    wk_top_job held;
    wk_top_job behind;
    wk_top_job next = null;
    wk_top_fault rule;
    wk_top_fault late = null;
    logic [7:0] soft_want[$];
    longint unsigned written;
    longint unsigned last;
    longint unsigned window_end;
    longint unsigned held_aw;
    addr_t held_addr = '0;
    longint unsigned drained;
    logic [31:0] value;
    logic [31:0] cq_prod[NumQueues];
    bit record_whole;
    int bursts;
    int bad = 0;
    string what = round == 0 ? "export-only read-out" : "export and write-back read-out";

    // The held job, and with a record the next job of its process
    if (round == 0) held = se_decode(0, 1088, 2 * 1088, 0, 4, 1'b0, 0, 3);
    else held = se_harq(0, 1088, 2 * 1088, 0, 1'b0, 1'b1);
    record_whole = held.rec_written;
    foreach (held.expect_soft[j]) soft_want.push_back(held.expect_soft[j]);
    se_expect_stop(held, StatusTimeout, PhaseSoftOutput, 1'b1);
    held.rec_written = record_whole;
    bursts = burst_blocks(se_lo(held), held.e);
    rule = hold_range(1'b1, se_lo(held), se_hi(held), bursts, 0);
    if (round == 1) late = add_fault(1'b1, se_lo(held), se_hi(held), bursts, AxiRespSlvErr);
    post(held);
    if (round == 1) begin
      next = se_abort_next(2, held.packet, 2);
      post(next);
    end

    // The last burst is on the bus once the walk has handed over every byte
    wait_fired(rule, 60_000, what);
    behind = se_harq(1, 576, 2 * 576, 1, 1'b0, 1'b1);
    post(behind);

    wait_record_of(held, 60_000, what);
    written = record_cycle(0, held.index);
    window_end = check_held(held, rule, wdog);
    last = se_last_response(held, written);
    check(!rule.released && last != 0 && written >= last + longint'(wdog), $sformatf(
          "%s: TIMEOUT record at %0d, last response of the read-out at %0d", what, written, last));

    // Every soft-output byte went out before the stop. Memory keeps no data of a burst that it
    // answers with SLVERR, so the held burst's bytes are left out then.
    held_aw = last_aw(se_lo(held), se_hi(held), written);
    foreach (aw_events[i]) begin
      if (aw_events[i].cycle == held_aw &&
          burst_touches(aw_events[i].addr, aw_events[i].len, se_lo(held), se_hi(held)))
        held_addr = aw_events[i].addr;
    end
    check(held_aw != 0 && held_aw <= rule.fire_cycle && aw_after(se_lo(held), se_hi(held), held_aw)
          == 0, $sformatf("%s: held burst at 0x%012h, the last of the soft output", what, held_addr));
    foreach (soft_want[j]) begin
      addr_t addr = se_lo(held) + addr_t'(j);
      if (late != null && addr >= held_addr) continue;
      if (!mem_byte_written(addr) || soft_read(held, j) !== soft_want[j]) bad++;
    end
    check(bad == 0, $sformatf(
          "%s: %0d of %0d soft-output bytes missing or differing from the model at the TIMEOUT",
          what, bad, held.e));

    // Jobs that need the read-out, and the next job of the process, while the response is held
    wait_record_of(behind, 60_000, what);
    if (next != null) wait_record_of(next, 60_000, what);
    check(!rule.released, $sformatf("%s: jobs behind complete with the response held", what));
    note($sformatf("%s: TIMEOUT at %0d, read-out behind written at %0d%s", what, written,
                   record_cycle(1, behind.index),
                   next != null ? $sformatf(", next job of the process at %0d",
                                            record_cycle(2, next.index)) : ""));
    check_spare_id(1'b1, SeClient, rule, window_end, what);
    reg_read(RegWrDrain, value);
    check(int'(value[3:0]) == writes_open_in(rule.lo, rule.hi) && value[3:0] == 4'd1, $sformatf(
          "%s: WR_DRAIN reads %0d with %0d held soft-output bursts", what, value[3:0],
          writes_open_in(rule.lo, rule.hi)));

    // The late response changes nothing
    for (int q = 0; q < NumQueues; q++) reg_read(qreg(q, QrCqProd), cq_prod[q]);
    rule.release_hold();
    wait_bits(RegWrDrain, 32'hF, 32'h0, 4 * wdog, {what, ": WR_DRAIN back to 0"}, drained);
    check(drained + 2 >= rule.release_cycle, $sformatf(
          "%s: WR_DRAIN read 0 at %0d, before the held response at %0d", what, drained,
          rule.release_cycle));
    if (late != null) begin
      check(late.fired && late.fire_cycle >= rule.release_cycle, $sformatf(
            "%s: SLVERR of the held burst at %0d, released at %0d", what, late.fire_cycle,
            rule.release_cycle));
    end
    repeat (100) @(posedge vif.clk);
    for (int q = 0; q < NumQueues; q++) begin
      read_check(qreg(q, QrCqProd), 32'hFFF, cq_prod[q], $sformatf(
                 "%s: queue %0d CQ_PROD after the late response", what, q));
      read_check(qreg(q, QrStatus), 32'h2, 32'h0, $sformatf(
                 "%s: queue %0d not in ERROR after the late response", what, q));
      read_check(qreg(q, QrIntCause), 32'h4, 32'h0, $sformatf(
                 "%s: queue %0d INT_CAUSE.ERROR after the late response", what, q));
    end

    // Both soft-output IDs serve again
    post(se_decode(0, 576, 2 * 576, 2, 4, 1'b1, 1, 5));
    post(se_harq(3, 320, 2 * 320, 3, 1'b0, 1'b1));
    wait_done(100_000);
  end
endtask
