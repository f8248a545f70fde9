// Encode results against slow older jobs

task run_test_order(input string name, output bit found);
  found = 1'b1;
  case (name)
    "encode_order_read_error": test_encode_order(1'b0, 0, 1, 1'b0, AxiRespSlvErr);
    "encode_order_write_error": test_encode_order(1'b1, 0, 1, 1'b0, AxiRespDecErr);
    "encode_order_read_error_swapped": test_encode_order(1'b0, 1, 0, 1'b0, AxiRespDecErr);
    "encode_order_write_error_swapped": test_encode_order(1'b1, 1, 0, 1'b0, AxiRespSlvErr);
    "encode_order_read_error_other_buffer": test_encode_order(1'b0, 2, 3, 1'b1, AxiRespSlvErr);
    "encode_order_write_error_other_buffer": test_encode_order(1'b1, 2, 3, 1'b1, AxiRespDecErr);
    "encode_order_random": test_encode_order_random();
    default: found = 1'b0;
  endcase
endtask

// B responses of the older job come this far apart, well inside the default watchdog window
localparam int OrderPaceGap = 1200;

// Slows every encoded-output write of a job with paced B responses
function wk_top_fault pace_output(wk_top_job job, int gap);
  return add_fault(1'b1, job.out_addr, job.out_addr + addr_t'(job.out_bytes), -1, AxiRespOkay, gap);
endfunction

// The paced job got every response within the window, so its watchdog never expired
function void check_paced(wk_top_job job, wk_top_fault pace, int wdog);
  longint unsigned widest = 0;
  int responses = pace.beat_cycles.size();
  for (int i = 1; i < responses; i++) begin
    if (pace.beat_cycles[i] - pace.beat_cycles[i-1] > widest)
      widest = pace.beat_cycles[i] - pace.beat_cycles[i-1];
  end
  check(responses > 1 && widest < longint'(wdog), $sformatf(
        "%s: %0d paced write responses, widest gap %0d cycles, window %0d",
        job.name(),
        responses,
        widest,
        wdog
        ));
  if (responses > 1) begin
    note($sformatf(
         "%s: %0d paced write responses from %0d to %0d, widest gap %0d",
         job.name(),
         responses,
         pace.beat_cycles[0],
         pace.beat_cycles[responses-1],
         widest
         ));
  end
endfunction

// Records of every queue were written in descriptor order
function void check_record_order();
  for (int q = 0; q < NumQueues; q++) begin
    longint unsigned previous = 0;
    string previous_name = "";
    foreach (finished[i]) begin
      if (finished[i].queue == q) begin
        longint unsigned written = record_cycle(q, finished[i].index);
        check(written > previous, $sformatf(
              "%s: record at %0d, the one before (%s) at %0d",
              finished[i].name(),
              written,
              previous_name,
              previous
              ));
        previous = written;
        previous_name = finished[i].name();
      end
    end
  end
endfunction

task wait_beat(input wk_top_fault rule, input int limit, input string what);
  longint unsigned start = cycle;
  while (rule.beat_cycles.size() == 0 && cycle - start < limit) @(posedge vif.clk);
  check(rule.beat_cycles.size() != 0, $sformatf("%s: nothing after %0d cycles", what, limit));
endtask

task wait_record(input wk_top_job job, input int limit);
  longint unsigned start = cycle;
  while (!job.done && cycle - start < limit) @(posedge vif.clk);
  check(job.done, $sformatf("%s: no record after %0d cycles", job.name(), limit));
endtask

// An older K=8192 encode of one queue with slow output writes, and a younger encode of another
// queue that stops on a payload read error or an encoded-output write error. With a lead job the
// older encode starts while the first payload buffer is taken, so the younger one gets the first
// buffer when buffers are handed out in turn or lowest first.
task test_encode_order(input bit write_error, input int older_q, input int younger_q,
                       input bit lead, input logic [1:0] resp);
  int wdog = WdogLimitReset;
  wk_top_job lead_job;
  wk_top_job older;
  wk_top_job failed;
  wk_top_fault pace;
  wk_top_fault older_start;
  wk_top_fault failed_start;
  wk_top_fault cause;
  longint unsigned older_written;
  longint unsigned failed_written;
  int spare[$];
  real snr = snr_for(1088, 2176, 2.0);

  bus_setup(20, 10, 0, 2);
  block_enable();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 16);
  reg_write(RegWdogLimit, wdog);
  service_on = 1'b1;
  for (int q = 0; q < NumQueues; q++) if (q != older_q && q != younger_q) spare.push_back(q);

  // Decodes beside the encoder on the other queues
  foreach (spare[i]) begin
    post(decode_job(spare[i], 1088, 2 * 1088, i, 4, 1'b1, ChanAwgn, snr, 5 + i));
  end

  // Older encode, behind a lead encode of its own queue when asked
  if (lead) begin
    lead_job = encode_job(older_q, 8192, 2 * 8192, 0, 3, 7);
    post(lead_job);
  end
  older = encode_job(older_q, 8192, 3 * 8192 + 12, 1, 5, 9);
  pace = pace_output(older, OrderPaceGap);
  older_start = payload_fault(older, 0, AxiRespOkay);
  post(older);
  post(decode_job(older_q, 1088, 2 * 1088, 2, 4, 1'b1, ChanAwgn, snr, 11));
  wait_beat(older_start, 50_000, $sformatf("payload read of %s", older.name()));
  if (lead) wait_record(lead_job, 50_000);

  // Younger encode of another queue that stops on an error, then a decode of its queue. The
  // watching rule goes first because a later rule on the same burst sets its response.
  if (write_error) failed = encode_job(younger_q, 2048, 5000, 2, 9, 21);
  else failed = encode_job(younger_q, 4096, 9000, 1, 13, 0);
  failed_start = payload_fault(failed, 0, AxiRespOkay);
  if (write_error) begin
    expect_encode_fault(failed, StatusDmaWriteError, PhaseEncodedWrite);
    cause = output_fault(failed, 1, resp);
  end else begin
    expect_encode_fault(failed, StatusDmaReadError, PhasePayloadRead);
    cause = payload_fault(failed, 2, resp);
  end
  post(failed);
  post(decode_job(younger_q, 1088, 2 * 1088, 3, 4, 1'b1, ChanAwgn, snr, 12));

  // Encodes of the other queues once the younger one has started
  wait_beat(failed_start, 50_000, $sformatf("payload read of %s", failed.name()));
  foreach (spare[i]) begin
    post(encode_job(spare[i], 320, 2 * 320, i, 1, 30));
    post(decode_job(spare[i], 256, 3 * 256 + 12, 0, 4, 1'b1, ChanAwgn, snr_for(256, 780, 2.0), i));
  end
  wait_done(400_000);

  // A payload error must land while the older encode still writes, or the case proves nothing.
  // The encoder's output writes come on one AXI ID and are answered in order, so a write error
  // comes after every response of the older job. There the younger job must have started while
  // the older one was still in the encoder.
  older_written  = record_cycle(older_q, older.index);
  failed_written = record_cycle(younger_q, failed.index);
  check(cause.fired, $sformatf("%s: fault never reached the bus", failed.name()));
  if (write_error) begin
    check(failed_start.beat_cycles.size() != 0 && failed_start.beat_cycles[0] < older_written,
          $sformatf(
          "%s: payload read starts while %s writes (written at %0d)",
          failed.name(),
          older.name(),
          older_written
          ));
  end else begin
    check(cause.fired && cause.fire_cycle < older_written, $sformatf(
          "%s: fault at %0d lands while %s writes (written at %0d)",
          failed.name(),
          cause.fire_cycle,
          older.name(),
          older_written
          ));
  end
  check_bound(failed, cause.fire_cycle);
  note($sformatf(
       "%s written at %0d, %s written at %0d",
       failed.name(),
       failed_written,
       older.name(),
       older_written
       ));
  check_paced(older, pace, wdog);
  check_record_order();
endtask

// Random traffic with two kinds of queue. Two queues carry K=8192 encodes with slow output writes
// among other jobs, and the other two carry decodes and encodes that all stop on an error, so
// that a failed encode seldom has an older job of its own queue that is slow.

task test_encode_order_random();
  int jobs_per_queue = 6;
  int posters;
  int wdog = WdogLimitReset;
  bit slow_queue[NumQueues];
  wk_top_job faulted[$];
  wk_top_job older_jobs[$];
  wk_top_fault causes[$];
  wk_top_job paced_jobs[$];
  wk_top_fault paces[$];
  int first_slow = $urandom_range(NumQueues - 1);
  int second_slow = (first_slow + $urandom_range(1, NumQueues - 1)) % NumQueues;
  void'($value$plusargs("jobs=%d", jobs_per_queue));
  slow_queue = '{default: 1'b0};
  slow_queue[first_slow] = 1'b1;
  slow_queue[second_slow] = 1'b1;
  bus_setup($urandom_range(10, 60), $urandom_range(30), $urandom_range(10), 3);
  note($sformatf(
       "read latency %0d, backpressure %0d%%, response gaps %0d%%, slow queues %0d and %0d",
       read_latency,
       backpressure_pct,
       response_gap_pct,
       first_slow,
       second_slow
       ));
  block_enable();
  for (int q = 0; q < NumQueues; q++) begin
    int prio = $urandom_range(1) ? 32'h101 : 32'h100 * $urandom_range(1, 4);
    queue_setup(q, jobs_per_queue + 8, prio);
  end
  reg_write(RegWdogLimit, wdog);
  service_on = 1'b1;
  posters = NumQueues;
  for (int q = 0; q < NumQueues; q++) begin
    fork
      automatic int qq = q;
      begin
        for (int n = 0; n < jobs_per_queue; n++) begin
          wk_top_job job;
          int roll = $urandom_range(99);
          if (slow_queue[qq] && (n == 0 || roll < 40)) begin
            job = encode_job(qq, 8192, 3 * 8192 + 12, $urandom_range(3), $urandom_range(31),
                             $urandom_range(31));
            paces.push_back(pace_output(job, $urandom_range(700, OrderPaceGap + 200)));
            paced_jobs.push_back(job);
          end else if (roll < 70) begin
            job = random_encode_job(qq);
            if (!slow_queue[qq]) begin
              logic [1:0] resp = $urandom_range(1) ? AxiRespSlvErr : AxiRespDecErr;
              causes.push_back(encode_fault(job, resp));
              faulted.push_back(job);
              older_jobs.push_back(pending[qq].size() != 0 ? pending[qq][$] : null);
            end
          end else begin
            job = random_decode(qq, roll < 80 ? 256 : roll < 90 ? 320 : 1088);
          end
          post(job);
          repeat ($urandom_range(2000)) @(posedge vif.clk);
        end
        posters--;
      end
    join_none
  end
  while (posters != 0) @(posedge vif.clk);
  wait_done(1_500_000);
  foreach (faulted[i]) begin
    check(causes[i].fired, $sformatf("%s: fault never reached the bus", faulted[i].name()));
    check_bound(faulted[i], causes[i].fire_cycle, older_jobs[i]);
  end
  foreach (paced_jobs[i]) check_paced(paced_jobs[i], paces[i], wdog);
  check_record_order();
  note($sformatf(
       "%0d encode jobs stopped on an injected error, %0d with slow output writes",
       faulted.size(),
       paced_jobs.size()
       ));
endtask
