// Configuration changes while jobs run, and queue reset against outstanding writes

task run_test_config(input string name, output bit found);
  found = 1'b1;
  case (name)
    "config_wdog_lowered": test_config_wdog();
    "config_reset_drain": test_config_reset_drain();
    "config_block_enable": test_config_block_enable();
    "config_ring_writes": test_config_ring_writes();
    "config_coal": test_config_coal();
    default: found = 1'b0;
  endcase
endtask

// Watchdog limits. The lowered limit is above the fault bound, so a window that restarted at
// the write instead of expiring would miss the bound.
localparam int CfgWdogLong = 20_000;
localparam int CfgWdogLowered = 4_500;
localparam int CfgWdogShort = 3_000;
localparam int CfgWdogRaised = 6_000;
localparam int CfgWdogHigh = 16_000;
localparam int CfgWdogMax = 65_535;
localparam int CfgIrqSlack = 40;

// Register write with both channels in one cycle. The write lands between issued and answered.
task config_write(input int addr, input logic [31:0] data, output longint unsigned issued,
                  output longint unsigned answered);
  int saved = lite.delay_max;
  lite.delay_max = 0;
  issued = cycle;
  reg_write(addr, data);
  answered = cycle;
  lite.delay_max = saved;
endtask

// Cycles a held rule has gone without a beat, counted from the hold at the latest
function longint unsigned config_quiet(wk_top_fault rule);
  longint unsigned last;
  if (!rule.fired) return 0;
  last = rule.last_beat_before(cycle + 1);
  if (rule.fire_cycle > last) last = rule.fire_cycle;
  return cycle > last ? cycle - last : 0;
endfunction

task config_wait_quiet(input wk_top_fault rule, input int cycles, input string what);
  longint unsigned start = cycle;
  while (config_quiet(rule) < longint'(cycles) && cycle - start < 100_000) @(posedge vif.clk);
  check(config_quiet(rule) >= longint'(cycles), $sformatf(
        "%s: no response for %0d cycles (quiet %0d)", what, cycles, config_quiet(rule)));
endtask

task config_wait_job(input wk_top_job job, input int limit, output longint unsigned written);
  longint unsigned start = cycle;
  while (!job.done && cycle - start < limit) @(posedge vif.clk);
  check(job.done, $sformatf("%s: no record after %0d cycles", job.name(), limit));
  written = job.done ? record_cycle(job.queue, job.index) : 0;
endtask

// Write responses seen at the port for bursts that touch [lo, hi)
function int config_responses(addr_t lo, addr_t hi);
  int count = 0;
  foreach (b_events[i]) if (burst_touches(b_events[i].addr, b_events[i].len, lo, hi)) count++;
  return count;
endfunction

function int config_open_writes(wk_top_fault rule);
  return rule.count - config_responses(rule.lo, rule.hi);
endfunction

// A TIMEOUT record that a lowered limit caused: after the write, within the bound from it
function void config_check_lowered(wk_top_job job, longint unsigned issued,
                                   longint unsigned answered);
  longint unsigned written = record_cycle(job.queue, job.index);
  check(written >= issued, $sformatf(
        "%s: TIMEOUT record at %0d, before the lowered limit was written at %0d",
        job.name(),
        written,
        issued
        ));
  check_bound(job, answered + 1);
endfunction

// WDOG_LIMIT lowered, raised and cleared while windows count

task test_config_wdog();
  wk_top_job lost;
  wk_top_job late;
  wk_top_job stuck;
  wk_top_job slow;
  wk_top_job bystander;
  wk_top_fault desc_hold;
  wk_top_fault llr_hold;
  wk_top_fault out_hold;
  longint unsigned issued;
  longint unsigned answered;
  longint unsigned written;
  longint unsigned last;
  longint unsigned drained;
  longint unsigned desc_read;
  longint unsigned seen;
  logic [31:0] value;

  bus_setup(20, 0, 0, 2);
  block_enable();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;

  // Lowered under an LLR read and a descriptor read that have waited past the new limit. A
  // held descriptor holds back the fetches of every queue, so the other jobs are fetched first.
  reg_write(RegWdogLimit, CfgWdogLong);
  late = decode_job(1, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 8);
  expect_fault(late, StatusTimeout, PhaseLlrRead, 1'b0);
  llr_hold = add_fault(1'b0, late.in_addr, late.in_addr + addr_t'(late.e), 2, AxiRespOkay, 14_000);
  post(late);
  config_wait_quiet(llr_hold, 1, "LLR burst of queue 1");

  // Jobs of other queues in flight across the write: one waits for the load, one encodes
  bystander = decode_job(3, 1088, 2 * 1088, 1, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 9);
  post(bystander);
  post(encode_job(2, 2048, 3 * 2048 + 12, 1, 3, 5));
  wait_bits(qreg(3, QrDqHead), 32'hFFF, 32'(dq_tail[3]), 5_000, "queue 3 job fetched", seen);
  wait_bits(qreg(2, QrDqHead), 32'hFFF, 32'(dq_tail[2]), 5_000, "queue 2 job fetched", seen);
  lost = abort_lost_job(0);
  desc_hold = hold_next_descriptor(0, 12_000);
  post(lost);
  config_wait_quiet(desc_hold, CfgWdogLowered + 1000, "descriptor of queue 0");
  config_wait_quiet(llr_hold, CfgWdogLowered + 1000, "LLR burst of queue 1");
  check(!lost.done && !late.done, "no TIMEOUT under the long limit");
  config_write(RegWdogLimit, CfgWdogLowered, issued, answered);
  note($sformatf("WDOG_LIMIT lowered to %0d between %0d and %0d", CfgWdogLowered, issued, answered
       ));
  wait_done(40_000);
  config_check_lowered(lost, issued, answered);
  config_check_lowered(late, issued, answered);
  check(llr_hold.release_cycle > record_cycle(1, late.index), $sformatf(
        "%s: TIMEOUT record at %0d, before the held LLR response at %0d",
        late.name(),
        record_cycle(
            1, late.index
        ),
        llr_hold.release_cycle
        ));
  wait_released();

  // Lowered under a decoded output whose first write response is held
  reg_write(RegWdogLimit, CfgWdogLong);
  stuck = decode_job(2, 1088, 2 * 1088, 0, 4, 1'b1, ChanRandom, 0.0, 19);
  expect_fault(stuck, StatusTimeout, PhaseOutputWrite, 1'b1);
  stuck.flags[FlagWritesPending] = 1'b1;
  out_hold = add_fault(1'b1, stuck.out_addr, stuck.out_addr + addr_t'(stuck.out_bytes), 1,
                       AxiRespOkay, 14_000);
  post(stuck);
  config_wait_quiet(out_hold, 1, "decoded output of queue 2");

  // A long decode is in flight across the write and writes its output after the release
  bystander =
      decode_job(3, 8192, 3 * 8192 + 12, 0, 16, 1'b0, ChanAwgn, snr_for(8192, 24588, 1.0), 1);
  post(bystander);
  config_wait_quiet(out_hold, CfgWdogLowered + 1000, "decoded output of queue 2");
  read_check(RegWrDrain, 32'hF, 32'h0, "WR_DRAIN while the job still waits");
  check(!stuck.done, "no TIMEOUT of the output under the long limit");
  config_write(RegWdogLimit, CfgWdogLowered, issued, answered);
  config_wait_job(stuck, FaultBound + 2000, written);
  config_check_lowered(stuck, issued, answered);
  check(written < out_hold.release_cycle, $sformatf(
        "%s: TIMEOUT record at %0d, held B response released at %0d",
        stuck.name(),
        written,
        out_hold.release_cycle
        ));
  reg_read(RegWrDrain, value);
  if (cycle < out_hold.release_cycle) begin
    check(value[3:0] != 0, $sformatf("WR_DRAIN reads %0d while a B response is held", value[3:0]));
  end
  wait_bits(RegWrDrain, 32'hF, 32'h0, 40_000, "WR_DRAIN back to 0", drained);
  check(drained + 2 >= out_hold.release_cycle, $sformatf(
        "WR_DRAIN read 0 at %0d, before the held response at %0d", drained, out_hold.release_cycle
        ));
  wait_done(longint'(60_000) * longint'(8 / num_siso));
  wait_released();

  // Raised while the window counts: the job outlives the old limit and completes
  reg_write(RegWdogLimit, CfgWdogShort);
  slow = decode_job(1, 1088, 2 * 1088, 2, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 10);
  llr_hold = add_fault(1'b0, slow.in_addr, slow.in_addr + addr_t'(slow.e), 2, AxiRespOkay, 9_000);
  post(slow);
  config_wait_quiet(llr_hold, CfgWdogShort / 2, "LLR burst of queue 1");
  post(decode_job(3, 320, 2 * 320, 1, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 11));
  config_write(RegWdogLimit, CfgWdogHigh, issued, answered);
  config_wait_job(slow, 30_000, written);
  check(written > llr_hold.release_cycle, $sformatf(
        "%s: record at %0d, held LLR response released at %0d",
        slow.name(),
        written,
        llr_hold.release_cycle
        ));
  wait_done(30_000);
  wait_released();

  // Raised while the window counts and still passed: TIMEOUT at the new limit
  reg_write(RegWdogLimit, CfgWdogShort);
  late = decode_job(1, 1088, 2 * 1088, 3, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 12);
  expect_fault(late, StatusTimeout, PhaseLlrRead, 1'b0);
  llr_hold = add_fault(1'b0, late.in_addr, late.in_addr + addr_t'(late.e), 2, AxiRespOkay, 14_000);
  post(late);
  config_wait_quiet(llr_hold, CfgWdogShort / 2, "LLR burst of queue 1");
  config_write(RegWdogLimit, CfgWdogRaised, issued, answered);
  config_wait_job(late, 30_000, written);
  last = llr_hold.last_beat_before(written);
  check(last != 0 && written >= last + longint'(CfgWdogRaised), $sformatf(
        "%s: TIMEOUT record at %0d, %0d cycles after the last beat at %0d, raised limit %0d",
        late.name(),
        written,
        written - last,
        last,
        CfgWdogRaised
        ));
  check_bound(late, last + longint'(CfgWdogRaised));
  wait_done(30_000);
  wait_released();

  // Cleared to 0 while the window counts: no watchdog, the job completes
  reg_write(RegWdogLimit, CfgWdogShort);
  slow = decode_job(1, 1088, 2 * 1088, 1, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 13);
  llr_hold = add_fault(1'b0, slow.in_addr, slow.in_addr + addr_t'(slow.e), 2, AxiRespOkay, 9_000);
  post(slow);
  config_wait_quiet(llr_hold, CfgWdogShort / 2, "LLR burst of queue 1");
  config_write(RegWdogLimit, 0, issued, answered);
  config_wait_job(slow, 30_000, written);
  check(written > llr_hold.release_cycle, $sformatf(
        "%s: record at %0d with the watchdog off, held LLR response released at %0d",
        slow.name(),
        written,
        llr_hold.release_cycle
        ));
  wait_done(30_000);
  wait_released();

  // Back to the reset value: a held descriptor times out at the window
  reg_write(RegWdogLimit, WdogLimitReset);
  lost = abort_lost_job(0);
  desc_hold = hold_next_descriptor(0, 3 * WdogLimitReset);
  post(lost);
  post(decode_job(3, 256, 512, 2, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 14));
  wait_done(30_000);
  desc_read = cover_first_read(cover_desc_addr(0, lost.index), cover_desc_addr(0, lost.index + 1));
  written   = record_cycle(0, lost.index);
  check(desc_read != 0 && written >= desc_read + longint'(WdogLimitReset), $sformatf(
        "%s: descriptor read at %0d, TIMEOUT record at %0d, window %0d",
        lost.name(),
        desc_read,
        written,
        WdogLimitReset
        ));
  check_bound(lost, desc_read + longint'(WdogLimitReset));
endtask

// Queue reset with decoded and encoded output writes still waiting for their responses

task config_drain_phase(input int q, input bit with_others, input int first_hold);
  wk_top_job decode;
  wk_top_job encode;
  wk_top_fault decode_hold;
  wk_top_fault encode_hold;
  int decode_bursts;
  int encode_bursts;
  int open_writes;
  longint unsigned issued;
  longint unsigned answered;
  longint unsigned start;
  longint unsigned seen;
  longint unsigned drained;
  logic [31:0] value;

  // Every output burst of both jobs is held, the encoded ones longest
  decode = decode_job(q, 1088, 2 * 1088, 1, 4, 1'b1, ChanRandom, 0.0, 7);
  encode = encode_job(q, 1088, 2 * 1088, 2, 3, 11);
  decode_hold = add_fault(1'b1, decode.out_addr, decode.out_addr + addr_t'(decode.out_bytes), 0,
                          AxiRespOkay, first_hold);
  encode_hold = add_fault(
      1'b1,
      encode.out_addr,
      encode.out_addr + addr_t'(encode.out_bytes),
      0,
      AxiRespOkay,
      first_hold + 6_000
  );
  decode_bursts = burst_blocks(decode.out_addr, decode.out_bytes);
  encode_bursts = burst_blocks(encode.out_addr, encode.out_bytes);
  queue_polled[q] = 1'b0;
  post(decode);
  post(encode);

  // Other queues: a long decode and an encode in flight across the reset, and short jobs
  if (with_others) begin
    int next = (q + 1) % NumQueues;
    int after = (q + 2) % NumQueues;
    int last = (q + 3) % NumQueues;
    post(decode_job(next, 6144, 3 * 6144 + 12, 0, 6, 1'b0, ChanAwgn, snr_for(6144, 18444, 1.5), 3));
    post(encode_job(after, 4096, 2 * 4096, 1, 1, 2));
    post(decode_job(last, 320, 2 * 320, 3, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 6));
    post(decode_job(after, 256, 3 * 256 + 12, 2, 4, 1'b1, ChanAwgn, snr_for(256, 780, 2.0), 8));
  end

  start = cycle;
  while (!(decode_hold.count == decode_bursts && encode_hold.count == encode_bursts &&
           decode_hold.fired && encode_hold.fired) && cycle - start < 50_000)
    @(posedge vif.clk);
  check(decode_hold.count == decode_bursts && encode_hold.count == encode_bursts, $sformatf(
        "queue %0d: %0d of %0d decoded and %0d of %0d encoded output bursts issued",
        q,
        decode_hold.count,
        decode_bursts,
        encode_hold.count,
        encode_bursts
        ));
  repeat (50) @(posedge vif.clk);
  read_check(RegWrDrain, 32'hF, 32'h0, "WR_DRAIN with the output jobs still running");
  check(!decode.done && !encode.done, $sformatf(
        "queue %0d: no record while the output responses are held", q));

  // Reset with every output response held
  config_write(qreg(q, QrCtrl), 32'h2, issued, answered);
  wait_bits(qreg(q, QrStatus), 32'hC, 32'h4, 20_000, $sformatf(
            "queue %0d RESET_DONE with output writes held", q), seen);
  note($sformatf("queue %0d reset took about %0d cycles", q, seen - issued));
  check(seen < decode_hold.release_cycle, $sformatf(
        "queue %0d: RESET_DONE at %0d, first held response released at %0d",
        q,
        seen,
        decode_hold.release_cycle
        ));
  open_writes = config_open_writes(decode_hold) + config_open_writes(encode_hold);
  reg_read(RegWrDrain, value);
  note($sformatf(
       "queue %0d: WR_DRAIN reads %0d after RESET_DONE with %0d bursts open",
       q,
       value[3:0],
       open_writes
       ));
  if (cycle < decode_hold.release_cycle) begin
    check(int'(value[3:0]) == open_writes, $sformatf(
          "queue %0d: WR_DRAIN reads %0d after RESET_DONE, %0d output bursts without a response",
          q,
          value[3:0],
          open_writes
          ));
  end else begin
    check(0, $sformatf("queue %0d: WR_DRAIN read at %0d, after the first release", q, cycle));
  end
  read_check(qreg(q, QrCtrl), 32'h3, 32'h0, $sformatf("queue %0d ENABLE and RESET clear", q));
  read_check(qreg(q, QrDqHead), 32'hFFF, 0, $sformatf("queue %0d DQ_HEAD cleared", q));
  read_check(qreg(q, QrCqProd), 32'hFFF, 0, $sformatf("queue %0d CQ_PROD cleared", q));
  read_check(qreg(q, QrStatus), 32'hFF0F, 32'h4, $sformatf(
             "queue %0d empty with RESET_DONE after the reset", q));
  read_check(qreg(q, QrIntCause), 32'h8, 32'h8, $sformatf("queue %0d INT_CAUSE.RESET_DONE", q));
  check(records_written_since(q, issued) == 0, $sformatf(
        "%0d records of queue %0d written after its reset", records_written_since(q, issued), q));

  // Nothing else runs, so the block is idle with writes still draining
  if (!with_others) begin
    reg_read(RegStatus, value);
    if (cycle < decode_hold.release_cycle) begin
      check(value[0], $sformatf("STATUS %08h: IDLE waits for WR_DRAIN", value));
      read_check(RegWrDrain, 32'hF, 32'(open_writes), "WR_DRAIN while the block is idle");
    end else begin
      check(0, $sformatf("queue %0d: IDLE read at %0d, after the first release", q, cycle));
    end
  end

  // The queue takes new jobs at once, with outputs in fresh buffers
  queue_cleared(q);
  reg_write(qreg(q, QrStatus), 32'h4);
  reg_write(qreg(q, QrIntCause), 32'hF);
  reg_write(qreg(q, QrCtrl), 32'h1);
  queue_polled[q] = 1'b1;
  post(decode_job(q, 1088, 2 * 1088, 3, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 13));
  post(encode_job(q, 320, 2 * 320, 0, 9, 17));

  // WR_DRAIN steps down as the held responses come back
  start = cycle;
  while (config_open_writes(decode_hold) != 0 && cycle - start < 50_000) @(posedge vif.clk);
  repeat (20) @(posedge vif.clk);
  reg_read(RegWrDrain, value);
  if (cycle < encode_hold.release_cycle) begin
    check(int'(value[3:0]) == config_open_writes(encode_hold), $sformatf(
          "queue %0d: WR_DRAIN reads %0d with the decoded output drained, %0d encoded bursts open",
          q,
          value[3:0],
          config_open_writes(
              encode_hold
          )
          ));
  end else begin
    check(0, $sformatf("queue %0d: decoded output drained only at %0d", q, cycle));
  end
  wait_bits(RegWrDrain, 32'hF, 32'h0, 50_000, "WR_DRAIN back to 0", drained);
  check(config_open_writes(encode_hold) == 0 && drained + 2 >= encode_hold.release_cycle, $sformatf(
        "queue %0d: WR_DRAIN read 0 at %0d, last held response released from %0d",
        q,
        drained,
        encode_hold.release_cycle
        ));
  wait_done(100_000);
endtask

task test_config_reset_drain();
  bus_setup(20, 0, 0, 2);
  block_enable();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;

  // The held responses must not end the jobs before the reset does
  reg_write(RegWdogLimit, CfgWdogMax);
  config_drain_phase(0, 1'b1, 12_000);
  wait_released();
  config_drain_phase(2, 1'b0, 8_000);
endtask

// Block ENABLE cleared with jobs in flight

task test_config_block_enable();
  int used = 3;
  int heads[NumQueues];
  int order[$];
  int late_fetches;
  int waiting;
  longint unsigned issued;
  longint unsigned answered;
  longint unsigned start;
  logic [31:0] value;
  bus_setup(20, 0, 0, 2);
  block_enable();
  for (int q = 0; q < used; q++) queue_setup(q, 16);
  service_on = 1'b1;
  for (int n = 0; n < 8; n++) begin
    for (int q = 0; q < used; q++) begin
      int k = (n + q) % 3 == 0 ? 1088 : (n + q) % 3 == 1 ? 320 : 256;
      if ((n + q) % 4 == 3) post(encode_job(q, 2 * k, 4 * k, n % 4, n, q));
      else post(decode_job(q, k, 2 * k, n % 4, 4, 1'b1, ChanAwgn, snr_for(k, 2 * k, 2.0), n + q));
    end
  end

  // Clear ENABLE once a few descriptors have been fetched
  start = cycle;
  do begin
    repeat (20) @(posedge vif.clk);
    fetch_order(0, order);
  end while (order.size() < 6 && cycle - start < 50_000);
  check(order.size() >= 6, $sformatf(
        "%0d descriptors fetched before ENABLE is cleared", order.size()));
  config_write(RegCtrl, 0, issued, answered);

  // A read already started and the picks of the cycle of the write and the next still land
  repeat (2_000) @(posedge vif.clk);
  fetch_order(answered + 1, order);
  late_fetches = order.size();
  note($sformatf("%0d descriptor reads after ENABLE was cleared", late_fetches));
  check(late_fetches <= 3, $sformatf(
        "%0d descriptor reads issued after ENABLE was cleared", late_fetches));
  for (int q = 0; q < used; q++) begin
    reg_read(qreg(q, QrDqHead), value);
    heads[q] = int'(value[11:0]);
  end

  // Posting while disabled fetches nothing
  post(decode_job(0, 256, 512, 1, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 40));
  start = cycle;
  do begin
    repeat (100) @(posedge vif.clk);
    waiting = 0;
    for (int q = 0; q < used; q++)
    waiting += pending[q].size() - (dq_tail[q] + dq_size[q] - heads[q]) % dq_size[q];
  end while (waiting != 0 && cycle - start < 100_000);
  check(waiting == 0, $sformatf("%0d fetched jobs without a record with ENABLE clear", waiting));
  repeat (5_000) @(posedge vif.clk);
  for (int q = 0; q < used; q++) begin
    read_check(qreg(q, QrDqHead), 32'hFFF, 32'(heads[q]), $sformatf(
               "queue %0d fetches nothing with ENABLE clear", q));
    read_check(qreg(q, QrStatus), 32'hFF00, 32'h0, $sformatf(
               "queue %0d has no job in flight with ENABLE clear", q));
  end
  fetch_order(answered + 2_000, order);
  check(order.size() == 0, $sformatf(
        "%0d descriptor reads long after ENABLE was cleared", order.size()));
  check(jobs_pending() != 0, "descriptors left unfetched while ENABLE is clear");
  read_check(RegStatus, 32'h1, 32'h1, "block IDLE with descriptors posted and ENABLE clear");

  // Set again, the rest runs
  reg_write(RegCtrl, 1);
  wait_done(300_000);
endtask

// Ring registers written with jobs in flight

task test_config_ring_writes();
  int tail;
  int cons;
  int bad_tails[4];
  int bad_cons[3];
  addr_t old_cq;
  addr_t new_cq;
  addr_t new_dq;
  wk_top_job long_job;
  longint unsigned start;
  longint unsigned seen;
  logic [31:0] value;
  bus_setup(20, 0, 0, 2);
  block_enable();
  for (int q = 0; q < 3; q++) queue_setup(q, 8);
  service_on = 1'b1;

  // Queue 1: tail and consumer writes at or past the ring size with jobs in flight
  for (int n = 0; n < 6; n++) begin
    post(decode_job(1, 1088, 2 * 1088, n % 4, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), n));
  end
  for (int n = 0; n < 2; n++) post(encode_job(0, 2048, 2 * 2048, n, n, 3 * n));
  start = cycle;
  do reg_read(qreg(1, QrStatus), value); while (value[15:8] == 0 && cycle - start < 20_000);
  check(value[15:8] != 0, $sformatf("queue 1 has jobs in flight (STATUS %08h)", value));
  service_stop();
  tail = dq_tail[1];
  cons = cq_cons[1];
  bad_tails = '{8, 8 + (tail + 3) % 8, 13, 4095};
  bad_cons = '{8, 8 + (cons + 5) % 8, 4095};
  foreach (bad_tails[i]) begin
    reg_write(qreg(1, QrDqTail), bad_tails[i]);
    read_check(qreg(1, QrDqTail), 32'hFFF, 32'(tail), $sformatf(
               "DQ_TAIL write of %0d ignored with jobs in flight", bad_tails[i]));
  end
  foreach (bad_cons[i]) begin
    reg_write(qreg(1, QrCqCons), bad_cons[i]);
    read_check(qreg(1, QrCqCons), 32'hFFF, 32'(cons), $sformatf(
               "CQ_CONS write of %0d ignored with jobs in flight", bad_cons[i]));
  end

  // Ring base and size writes are ignored while the queue is enabled
  reg_write(qreg(1, QrDqBaseLo), dq_base[1][31:0] ^ 32'h0004_0000);
  reg_write(qreg(1, QrDqBaseHi), 32'(dq_base[1][47:32]) ^ 32'h1);
  reg_write(qreg(1, QrDqSize), 16);
  reg_write(qreg(1, QrCqBaseLo), cq_base[1][31:0] ^ 32'h0004_0000);
  reg_write(qreg(1, QrCqSize), 4);
  read_check(qreg(1, QrDqBaseLo), 32'hFFFF_FFC0, dq_base[1][31:0], "DQ_BASE_LO kept while enabled");
  read_check(qreg(1, QrDqBaseHi), 32'hFFFF, 32'(dq_base[1][47:32]),
             "DQ_BASE_HI kept while enabled");
  read_check(qreg(1, QrDqSize), 32'h1FFF, 8, "DQ_SIZE kept while enabled");
  read_check(qreg(1, QrCqBaseLo), 32'hFFFF_FFE0, cq_base[1][31:0], "CQ_BASE_LO kept while enabled");
  read_check(qreg(1, QrCqSize), 32'h1FFF, 8, "CQ_SIZE kept while enabled");
  service_on = 1'b1;
  for (int n = 0; n < 3; n++) begin
    post(decode_job(1, 320, 2 * 320, n, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 10 + n));
  end
  wait_done(200_000);

  // Queue 2: completion ring moved while the queue is disabled with jobs in flight
  long_job = decode_job(2, 6144, 3 * 6144 + 12, 0, 6, 1'b0, ChanAwgn, snr_for(6144, 18444, 2.0), 4);
  post(long_job);
  post(decode_job(2, 320, 2 * 320, 2, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 5));
  post(encode_job(2, 512, 2 * 512, 3, 6, 7));
  wait_bits(qreg(2, QrDqHead), 32'hFFF, 32'(dq_tail[2]), 20_000, "queue 2 fetched its jobs", seen);
  reg_write(qreg(2, QrCtrl), 0);
  old_cq = cq_base[2];
  new_cq = cq_base[2] + 48'h0004_0000 + 48'h0001_0000_0000;
  reg_write(qreg(2, QrCqBaseLo), new_cq[31:0]);
  reg_write(qreg(2, QrCqBaseHi), 32'(new_cq[47:32]));
  check(records_written_since(2, 0) == 0, "no record of queue 2 before its ring moved");
  read_check(qreg(2, QrCqBaseLo), 32'hFFFF_FFE0, new_cq[31:0], "CQ_BASE_LO written while disabled");
  read_check(qreg(2, QrCqBaseHi), 32'hFFFF, 32'(new_cq[47:32]),
             "CQ_BASE_HI written while disabled");
  cq_base[2] = new_cq;
  allow(new_cq, cq_size[2] * CplBytes);
  wait_done(100_000);
  check(config_responses(old_cq, old_cq + addr_t'(cq_size[2] * CplBytes)) == 0, $sformatf(
        "%0d records of queue 2 written to the old ring",
        config_responses(
            old_cq, old_cq + addr_t'(cq_size[2] * CplBytes)
        )
        ));
  read_check(qreg(2, QrStatus), 32'hFF00, 32'h0, "queue 2 empty after its records");

  // Descriptor ring moved and resized while disabled and empty, then the queue wraps in it
  check(
      descriptor_reads(2) == posted[2], $sformatf(
      "queue 2: %0d descriptor reads for %0d posted before the move", descriptor_reads(2), posted[2]
      ));
  new_dq = dq_base[2] + 48'h0004_0000;
  reg_write(qreg(2, QrDqBaseLo), new_dq[31:0]);
  reg_write(qreg(2, QrDqBaseHi), 32'(new_dq[47:32]));
  reg_write(qreg(2, QrDqSize), 4);
  dq_base[2] = new_dq;
  dq_size[2] = 4;
  // The final read count looks at the new ring alone
  posted[2]  = 0;
  reg_write(qreg(2, QrCtrl), 1);
  for (int n = 0; n < 5; n++) begin
    post(decode_job(2, 256, 512, n % 4, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 20 + n));
  end
  wait_done(100_000);
endtask

// COAL_COUNT and COAL_TIMER written while a count or a timer runs

task config_irq_rise(input int q, input longint unsigned limit, output longint unsigned rise);
  longint unsigned start = cycle;
  while (vif.irq[q] !== 1'b1 && cycle - start < limit) @(posedge vif.clk);
  rise = vif.irq[q] === 1'b1 ? cycle : 0;
endtask

task config_post_wait(input int q, input int seed, output longint unsigned written);
  wk_top_job job = decode_job(q, 256, 512, seed % 4, 2, 1'b1, ChanAwgn, 3.0, seed);
  post(job);
  config_wait_job(job, 50_000, written);
endtask

task test_config_coal();
  int q = 2;
  longint unsigned written;
  longint unsigned rise;
  longint unsigned issued;
  longint unsigned answered;
  bus_setup(20, 0, 0, 1);
  block_enable();
  queue_setup(q, 16, 32'h100, 8, 0, 32'h0);
  service_on = 1'b1;

  // Lowered below the running count: fires at the next record, not at the write
  for (int n = 0; n < 3; n++) config_post_wait(q, n, written);
  repeat (50) @(posedge vif.clk);
  check(vif.irq[q] === 1'b0, "no interrupt after three of eight records");
  reg_write(qreg(q, QrCoalCount), 2);
  repeat (300) @(posedge vif.clk);
  check(vif.irq[q] === 1'b0, "COAL_COUNT lowered to 2 under a count of 3 waits for a record");
  read_check(qreg(q, QrIntCause), 32'hF, 32'h0, "no cause before the next record");
  config_post_wait(q, 3, written);
  config_irq_rise(q, 200, rise);
  check(rise != 0 && rise <= written + CfgIrqSlack, $sformatf(
        "COUNT interrupt at %0d, record written at %0d", rise, written));
  read_check(qreg(q, QrIntCause), 32'hF, 32'h1, "INT_CAUSE.COUNT after the lowered count");
  reg_write(qreg(q, QrIntCause), 32'h1);

  // Raised above the running count: waits for the new count
  config_post_wait(q, 4, written);
  reg_write(qreg(q, QrCoalCount), 4);
  for (int n = 0; n < 2; n++) config_post_wait(q, 5 + n, written);
  repeat (100) @(posedge vif.clk);
  check(vif.irq[q] === 1'b0, "COAL_COUNT raised to 4 holds the interrupt at three records");
  config_post_wait(q, 7, written);
  config_irq_rise(q, 200, rise);
  check(rise != 0 && rise <= written + CfgIrqSlack, $sformatf(
        "COUNT interrupt at %0d, fourth record written at %0d", rise, written));
  read_check(qreg(q, QrIntCause), 32'hF, 32'h1, "INT_CAUSE.COUNT after the raised count");
  reg_write(qreg(q, QrIntCause), 32'h1);

  // Timer lowered under its running value: fires in the next cycle
  reg_write(qreg(q, QrCoalCount), 100);
  reg_write(qreg(q, QrCoalTimer), 100_000);
  config_post_wait(q, 8, written);
  while (cycle < written + 600) @(posedge vif.clk);
  check(vif.irq[q] === 1'b0, "no interrupt 600 cycles into a timer of 100000");
  config_write(qreg(q, QrCoalTimer), 300, issued, answered);
  config_irq_rise(q, 200, rise);
  check(rise != 0 && rise <= answered + 4, $sformatf(
        "TIMER interrupt at %0d, COAL_TIMER lowered between %0d and %0d", rise, issued, answered));
  read_check(qreg(q, QrIntCause), 32'hF, 32'h2, "INT_CAUSE.TIMER after the lowered timer");
  reg_write(qreg(q, QrIntCause), 32'h2);

  // Timer raised while it runs: fires at the new value
  reg_write(qreg(q, QrCoalTimer), 400);
  config_post_wait(q, 9, written);
  while (cycle < written + 150) @(posedge vif.clk);
  config_write(qreg(q, QrCoalTimer), 1500, issued, answered);
  check(answered + 100 < written + 400, $sformatf(
        "COAL_TIMER raised at %0d, record written at %0d", answered, written));
  config_irq_rise(q, 3000, rise);
  check(rise + 4 >= written + 1500 && rise <= written + 1500 + CfgIrqSlack, $sformatf(
        "TIMER interrupt %0d cycles after the record, COAL_TIMER raised to 1500", rise - written));
  read_check(qreg(q, QrIntCause), 32'hF, 32'h2, "INT_CAUSE.TIMER after the raised timer");
  reg_write(qreg(q, QrIntCause), 32'h2);

  // Timer cleared while it runs: no TIMER, and the count goes on
  reg_write(qreg(q, QrCoalTimer), 1000);
  config_post_wait(q, 10, written);
  while (cycle < written + 300) @(posedge vif.clk);
  reg_write(qreg(q, QrCoalTimer), 0);
  while (cycle < written + 3000) @(posedge vif.clk);
  check(vif.irq[q] === 1'b0, "COAL_TIMER cleared to 0 stops the running timer");
  read_check(qreg(q, QrIntCause), 32'hF, 32'h0, "no cause after the timer was stopped");
  reg_write(qreg(q, QrCoalCount), 1);
  repeat (300) @(posedge vif.clk);
  check(vif.irq[q] === 1'b0, "COAL_COUNT lowered to 1 under a count of 1 waits for a record");
  config_post_wait(q, 11, written);
  config_irq_rise(q, 200, rise);
  check(rise != 0 && rise <= written + CfgIrqSlack, $sformatf(
        "COUNT interrupt at %0d, record written at %0d", rise, written));
  read_check(qreg(q, QrIntCause), 32'hF, 32'h1, "INT_CAUSE.COUNT after the stopped timer");
  reg_write(qreg(q, QrIntCause), 32'h1);
endtask
