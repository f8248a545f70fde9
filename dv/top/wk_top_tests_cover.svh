// Directed cases for cover points that the other top-level tests leave open

task run_test_cover(input string name, output bit found);
  found = 1'b1;
  case (name)
    "cover_fetch": test_cover_fetch();
    "cover_reset": test_cover_reset();
    default: found = 1'b0;
  endcase
endtask

// A decode job whose descriptor read never completes, so no burst is read
function wk_top_job cover_lost_job(int q, logic [7:0] status);
  wk_top_job job = new_job(q, 1088, 2 * 1088, 0, 4, 1'b0);
  job.status = status;
  job.detail = PhaseDescriptor;
  job.flags = '0;
  job.half_iters = '0;
  job.crc_rem = '0;
  job.check_output = 1'b0;
  job.expect_tag = 1'b0;
  return job;
endfunction

function addr_t cover_desc_addr(int q, int index);
  return dq_base[q] + addr_t'(index * DescBytes);
endfunction

// First read at the port that touches [lo, hi), 0 when none
function longint unsigned cover_first_read(addr_t lo, addr_t hi);
  foreach (ar_events[i]) begin
    if (burst_touches(ar_events[i].addr, ar_events[i].len, lo, hi)) return ar_events[i].cycle;
  end
  return 0;
endfunction

function longint unsigned cover_bytes_read(addr_t lo, addr_t hi);
  longint unsigned bytes = 0;
  foreach (ar_events[i]) begin
    if (burst_touches(ar_events[i].addr, ar_events[i].len, lo, hi))
      bytes += longint'((ar_events[i].len + 1) * BeatBytes);
  end
  return bytes;
endfunction

task cover_wait_read(input addr_t lo, input addr_t hi, input int limit, input string what,
                     output longint unsigned seen);
  longint unsigned start = cycle;
  while (cover_first_read(lo, hi) == 0 && cycle - start < limit) @(posedge vif.clk);
  seen = cover_first_read(lo, hi);
  check(seen != 0, $sformatf("%s: no read after %0d cycles", what, limit));
endtask

// Queue reset by firmware, with no record of the queue written after it
task cover_queue_reset(input int q, input string why);
  longint unsigned reset_cycle;
  longint unsigned seen;
  queue_polled[q] = 1'b0;
  reg_write(qreg(q, QrCtrl), 32'h2);
  reset_cycle = lite.aw_cycle;
  wait_bits(qreg(q, QrStatus), 32'hC, 32'h4, 20_000, $sformatf("queue %0d reset %s", q, why),
            seen);
  note($sformatf("queue %0d reset %s took %0d cycles", q, why, seen - reset_cycle));
  read_check(qreg(q, QrStatus), 32'hFF03, 32'h0, $sformatf("queue %0d idle after its reset", q));
  read_check(qreg(q, QrDqHead), 32'hFFF, 0, $sformatf("queue %0d DQ_HEAD cleared", q));
  read_check(qreg(q, QrCqProd), 32'hFFF, 0, $sformatf("queue %0d CQ_PROD cleared", q));
  check(records_written_since(q, reset_cycle) == 0, $sformatf(
        "%0d records of queue %0d written after its reset %s",
        records_written_since(q, reset_cycle),
        q,
        why
        ));
  queue_cleared(q);
  reg_write(qreg(q, QrStatus), 32'h4);
  reg_write(qreg(q, QrIntCause), 32'hF);
  reg_write(qreg(q, QrCtrl), 32'h1);
  queue_polled[q] = 1'b1;
endtask

// Descriptor reads held past the watchdog and at a queue reset

task test_cover_fetch();
  wk_top_job late;
  wk_top_job next;
  wk_top_fault hold;
  wk_top_fault reset_hold;
  longint unsigned issued;
  longint unsigned next_read;
  longint unsigned written;
  int wdog = WdogLimitReset;
  bus_setup(20, 0, 0, 2);
  block_enable();
  queue_setup(0, 8);
  queue_setup(1, 8);
  queue_setup(2, 8);
  service_on = 1'b1;
  reg_write(RegWdogLimit, wdog);

  // Queue 0: the second descriptor's response is held three windows long
  post(decode_job(0, 256, 2 * 256, 0, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 1));
  wait_done(50_000);
  late = cover_lost_job(0, StatusTimeout);
  hold = add_fault(1'b0, cover_desc_addr(0, dq_tail[0]), cover_desc_addr(0, dq_tail[0] + 1), 1,
                   AxiRespOkay, 3 * wdog);
  post(late);

  // The next descriptors go out on the spare ID while the held one is outstanding
  next = decode_job(0, 320, 2 * 320, 1, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 2);
  post(next);
  post(decode_job(1, 1088, 2 * 1088, 2, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 3));
  wait_done(100_000);
  wait_released();
  issued = cover_first_read(cover_desc_addr(0, late.index), cover_desc_addr(0, late.index + 1));
  written = record_cycle(0, late.index);
  check(issued != 0 && written >= issued + longint'(wdog), $sformatf(
        "%s: descriptor read at %0d, TIMEOUT record at %0d, before the window of %0d",
        late.name(),
        issued,
        written,
        wdog
        ));
  check_bound(late, issued + longint'(wdog));
  check(hold.fired && written < hold.release_cycle, $sformatf(
        "%s: TIMEOUT record at %0d, held response released at %0d",
        late.name(),
        written,
        hold.release_cycle
        ));
  next_read = cover_first_read(cover_desc_addr(0, next.index), cover_desc_addr(0, next.index + 1));
  check(next_read > issued && next_read < hold.release_cycle, $sformatf(
        "next descriptor read at %0d, held read issued at %0d and released at %0d",
        next_read,
        issued,
        hold.release_cycle
        ));

  // Queue 2: reset while its descriptor read is held, then the queue runs again
  reset_hold = add_fault(1'b0, cover_desc_addr(2, dq_tail[2]), cover_desc_addr(2, dq_tail[2] + 1),
                         1, AxiRespOkay, 3 * wdog);
  post(decode_job(2, 256, 2 * 256, 3, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 4));
  post(decode_job(1, 320, 2 * 320, 0, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 5));
  cover_wait_read(cover_desc_addr(2, 0), cover_desc_addr(2, 1), 5_000, "queue 2 descriptor",
                  issued);
  repeat (200) @(posedge vif.clk);
  check(reset_hold.fired && cycle < reset_hold.release_cycle,
        "queue 2 descriptor response still held at its reset");
  cover_queue_reset(2, "with its descriptor read held");
  post(decode_job(2, 1088, 2 * 1088, 1, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 6));
  post(decode_job(0, 256, 2 * 256, 2, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 7));
  wait_done(100_000);
endtask

// Full completion rings on queues 1 to 3 and queue resets with jobs in every stage

task test_cover_reset();
  wk_top_job long_job;
  wk_top_job ready_job;
  wk_top_job loading_job;
  wk_top_fault hold;
  longint unsigned seen;
  logic [31:0] value;
  bus_setup(20, 10, 5, 2);
  block_enable();

  // Completion rings of two entries on queues 1 to 3, not read by firmware
  for (int q = 1; q < NumQueues; q++) begin
    queue_setup(q, 2);
    reg_write(qreg(q, QrCtrl), 0);
    reg_write(qreg(q, QrDqSize), 8);
    reg_write(qreg(q, QrCtrl), 1);
    dq_size[q] = 8;
    queue_polled[q] = 1'b0;
  end
  service_on = 1'b1;
  for (int n = 0; n < 3; n++) begin
    for (int q = 1; q < NumQueues; q++) begin
      post(decode_job(q, 256, 512, n, 2, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 3 * n + q));
    end
  end
  for (int q = 1; q < NumQueues; q++) begin
    wait_bits(qreg(q, QrCqProd), 32'hFFF, 32'h1, 50_000, $sformatf("queue %0d first record", q),
              seen);
  end
  repeat (3000) @(posedge vif.clk);
  for (int q = 1; q < NumQueues; q++) begin
    read_check(qreg(q, QrCqProd), 32'hFFF, 32'h1, $sformatf(
               "queue %0d stops after one record in a ring of two", q));
    check(records_written_since(q, 0) == 1, $sformatf(
          "queue %0d wrote %0d records into a full ring", q, records_written_since(q, 0)));
    reg_read(qreg(q, QrStatus), value);
    check(value[15:8] == 8'd2, $sformatf(
          "queue %0d holds its two later jobs while the ring is full (%08h)", q, value));
  end

  // Queues 1 and 2 drain, queue 3 is reset with its records waiting
  queue_polled[1] = 1'b1;
  queue_polled[2] = 1'b1;
  check_record(3, 0);
  cover_queue_reset(3, "with records waiting on a full ring");
  wait_done(100_000);
  queue_setup(0, 8);

  // A long decode holds the decoder while queue 0 has one job loaded and one staged
  long_job = decode_job(1, 6144, 3 * 6144 + 12, 0, 6, 1'b0, ChanAwgn, snr_for(6144, 18444, 2.0),
                        20);
  post(long_job);
  cover_wait_read(long_job.in_addr, long_job.in_addr + addr_t'(long_job.e), 20_000,
                  "long decode burst", seen);
  while (cover_bytes_read(long_job.in_addr, long_job.in_addr + addr_t'(long_job.e)) <
         longint'(long_job.e) && cycle - seen < 20_000)
    @(posedge vif.clk);
  ready_job = decode_job(0, 1088, 2 * 1088, 1, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 21);
  post(ready_job);
  post(decode_job(0, 256, 2 * 256, 2, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 22));
  cover_wait_read(ready_job.in_addr, ready_job.in_addr + addr_t'(ready_job.e), 20_000,
                  "loaded job burst", seen);
  while (cover_bytes_read(ready_job.in_addr, ready_job.in_addr + addr_t'(ready_job.e)) <
         longint'(ready_job.e) && cycle - seen < 20_000)
    @(posedge vif.clk);
  repeat (500) @(posedge vif.clk);
  check(record_cycle(1, long_job.index) == 0, "long decode still running at the queue 0 reset");
  cover_queue_reset(0, "with a job loaded and one staged");

  // A load stalled on a held LLR response, reset while it loads
  loading_job = decode_job(0, 6144, 3 * 6144 + 12, 3, 4, 1'b1, ChanAwgn,
                           snr_for(6144, 18444, 2.0), 23);
  hold = add_fault(1'b0, loading_job.in_addr, loading_job.in_addr + addr_t'(loading_job.e), 2,
                   AxiRespOkay, 1500);
  post(loading_job);
  cover_wait_read(loading_job.in_addr, loading_job.in_addr + addr_t'(loading_job.e), 20_000,
                  "stalled load burst", seen);
  repeat (300) @(posedge vif.clk);
  check(hold.fired && cycle < hold.release_cycle, "LLR response still held at the queue 0 reset");
  cover_queue_reset(0, "while a job loads");

  // Every queue runs again
  for (int q = 0; q < NumQueues; q++) begin
    post(decode_job(q, 320, 2 * 320, q, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 30 + q));
  end
  wait_done(200_000);
  wait_released();
endtask
