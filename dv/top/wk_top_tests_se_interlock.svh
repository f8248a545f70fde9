// Process interlock of a job that exports and writes its record back, seen at the ports

task run_test_se_interlock(input string name, output bit found);
  found = 1'b1;
  case (name)
    "se_interlock": test_se_interlock();
    default: found = 1'b0;
  endcase
endtask

localparam int SeInterlockHold = 5000;
localparam int SeInterlockWdog = 20000;

// B response of a record's header write after a cycle, 0 when none
function longint unsigned header_response(wk_top_job job, longint unsigned since);
  foreach (b_events[i]) begin
    if (b_events[i].cycle >= since && burst_touches(
            b_events[i].addr, b_events[i].len, job.rec_addr, job.rec_addr + addr_t'(SbHeaderBytes)
        ))
      return b_events[i].cycle;
  end
  return 0;
endfunction

// Both jobs of a pair share one queue, so the older one is fetched first. The younger one
// combines with the record that the older one writes back, and has HARQ clear, so that the
// record range sees no other write.
task se_interlock_pair(input bit code, input int k, output wk_top_job older,
                       output wk_top_job younger);
  int e = 2 * k;
  wk_top_packet pkt = new_packet(k, -1, code);
  older = export_harq(0, pkt, 0, e, 4, 1'b0, 1'b0, 1'b1, snr_fail(k, e), ChanAwgn, -1, 0, -1);
  check(older.rec_written, $sformatf("%s: model fails the decode", older.name()));
  younger = harq_job(0, pkt, 2, e, 4, 1'b0, 1'b1, 1'b0, snr_pass(k, e));
endtask

// The soft output's last burst is answered long after the record's header. The next job of
// the process reads its record once the header is answered, while that soft response is still
// held, and the completion of the older job waits for it. Then the record's first payload
// burst is held instead, and the next job waits for the header behind it.
task test_se_interlock();
  se_setup();
  reg_write(RegWdogLimit, SeInterlockWdog);
  for (int code = 0; code < 2; code++) begin
    int k = 1088;
    wk_top_job older;
    wk_top_job younger;
    wk_top_fault hold;
    longint unsigned header_end;
    longint unsigned younger_read;
    longint unsigned soft_end;
    longint unsigned completion;

    // Soft output held
    se_interlock_pair(1'(code), k, older, younger);
    hold = hold_range(
        1'b1,
        older.soft_addr + addr_t'(older.e - 1),
        older.soft_addr + addr_t'(older.e),
        1,
        SeInterlockHold
    );
    post(older);
    post(younger);
    wait_done(400_000);
    header_end = header_response(older, older.posted_cycle);
    younger_read =
        first_read(older.rec_addr, older.rec_addr + addr_t'(older.rec_bytes), older.posted_cycle);
    soft_end = soft_last_response(older);
    completion = record_aw_cycle(older);
    note($sformatf(
         "%s: header answered at %0d, soft output at %0d, completion at %0d, next job reads the record at %0d",
         older.name(),
         header_end,
         soft_end,
         completion,
         younger_read
         ));
    check(hold.fired && soft_end >= hold.release_cycle, $sformatf(
          "%s: last soft-output response held until %0d", older.name(), hold.release_cycle));
    check(header_end != 0 && soft_end > header_end + SeInterlockHold / 2, $sformatf(
          "%s: soft output answered at %0d, long after the header at %0d",
          older.name(),
          soft_end,
          header_end
          ));
    check(younger_read > header_end && younger_read < hold.release_cycle, $sformatf(
          "%s: record read at %0d, between the header response at %0d and the soft response at %0d",
          younger.name(),
          younger_read,
          header_end,
          hold.release_cycle
          ));
    check(completion > soft_end, $sformatf(
          "%s: completion written at %0d, soft output answered at %0d",
          older.name(),
          completion,
          soft_end
          ));
    faults.delete();

    // Record held
    se_interlock_pair(1'(code), k, older, younger);
    hold = hold_range(
        1'b1,
        older.rec_addr + addr_t'(SbHeaderBytes),
        older.rec_addr + addr_t'(older.rec_bytes),
        1,
        SeInterlockHold
    );
    post(older);
    post(younger);
    wait_done(400_000);
    header_end = header_response(older, older.posted_cycle);
    younger_read =
        first_read(older.rec_addr, older.rec_addr + addr_t'(older.rec_bytes), older.posted_cycle);
    soft_end = soft_last_response(older);
    note($sformatf(
         "%s: record payload held until %0d, header answered at %0d, soft output at %0d, next job reads the record at %0d",
         older.name(),
         hold.release_cycle,
         header_end,
         soft_end,
         younger_read
         ));
    check(hold.fired && header_end > hold.release_cycle && younger_read > header_end, $sformatf(
          "%s: record read at %0d, header answered at %0d after the payload held until %0d",
          younger.name(),
          younger_read,
          header_end,
          hold.release_cycle
          ));
    faults.delete();
  end
endtask
