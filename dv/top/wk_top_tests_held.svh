// Held AXI responses, the reserved bursts and responses reordered across IDs

task run_test_held(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hr_descriptor": test_hr_client(HrDescriptor);
    "hr_record_read": test_hr_client(HrRecordRead);
    "hr_llr": test_hr_client(HrLlr);
    "hr_payload": test_hr_client(HrPayload);
    "hr_output": test_hr_client(HrOutput);
    "hr_record_write": test_hr_client(HrRecordWrite);
    "hr_encoded": test_hr_client(HrEncoded);
    "hr_completion": test_hr_completion(1'b0);
    "hr_completion_reset": test_hr_completion(1'b1);
    "hr_two_held": test_hr_two_held();
    "hr_reserve_write": test_hr_reserve(1'b1);
    "hr_reserve_read": test_hr_reserve(1'b0);
    "hr_wdog_off": test_hr_wdog_off();
    "hr_random_reorder": begin
      hr_reorder_on();
      test_random();
    end
    "hr_random_reorder_errors": begin
      hr_reorder_on();
      test_random(1'b1);
    end
    "harq_dr3_held_fetch": test_harq_dr3(1'b1);
    default: found = 1'b0;
  endcase
endtask

typedef enum int {
  HrDescriptor,
  HrRecordRead,
  HrLlr,
  HrPayload,
  HrCompletion,
  HrOutput,
  HrRecordWrite,
  HrEncoded
} hr_client_e;

// Client index of the AXI IDs, and the TIMEOUT phase of a job held on the client
function int hr_index(hr_client_e client);
  return client >= HrCompletion ? int'(client) - int'(HrCompletion) : int'(client);
endfunction

function bit hr_is_write(hr_client_e client);
  return client >= HrCompletion;
endfunction

function logic [7:0] hr_phase(hr_client_e client);
  case (client)
    HrDescriptor: return PhaseDescriptor;
    HrRecordRead: return PhaseRecordRead;
    HrLlr: return PhaseLlrRead;
    HrPayload: return PhasePayloadRead;
    HrOutput: return PhaseOutputWrite;
    HrRecordWrite: return PhaseRecordWrite;
    HrEncoded: return PhaseEncodedWrite;
    default: return PhaseNone;
  endcase
endfunction

function string hr_name(hr_client_e client);
  string names[8] = '{
      "descriptor read",
      "record read",
      "LLR read",
      "payload read",
      "completion write",
      "decoded output",
      "record write",
      "encoded output"
  };
  return names[int'(client)];
endfunction

task hr_reorder_on();
  db_pct = 50;
  reorder = 1'b1;
  reorder_delay = 120;
  reorder_interleave = 1'b1;
  note("responses reordered across IDs by up to 120 cycles, read beats interleaved");
endtask

// Hold rules. A hold of 0 cycles lasts until release_hold().
function wk_top_fault hold_range(bit is_write, addr_t lo, addr_t hi, int nth, int cycles);
  wk_top_fault rule = add_fault(is_write, lo, hi, nth, AxiRespOkay, cycles);
  rule.until_release = cycles == 0;
  return rule;
endfunction

function wk_top_fault hold_id(bit is_write, int id, int nth, int cycles);
  wk_top_fault rule = add_fault(is_write, '0, '0, nth, AxiRespOkay, cycles);
  rule.id = id;
  rule.until_release = cycles == 0;
  return rule;
endfunction

// ID of the client's last request at the port, 2c before its first
function int current_id(bit is_write, int index);
  int id = 2 * index;
  if (is_write) begin
    foreach (aw_events[i]) if (aw_events[i].id / 2 == index) id = aw_events[i].id;
  end else begin
    foreach (ar_events[i]) if (ar_events[i].id / 2 == index) id = ar_events[i].id;
  end
  return id;
endfunction

// A job that uses the client, of either code
function wk_top_job hr_job(hr_client_e client, int q, int k, bit code);
  wk_top_packet pkt;
  wk_top_job job;
  int e = 2 * k;
  int rv = $urandom_range(3);
  case (client)
    HrRecordRead: begin
      pkt = new_packet(k, -1, code);
      preset_record(pkt, RecValid, snr_fail(k, ncb(k, code)));
      job = harq_job(q, pkt, rv, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
    end
    HrRecordWrite: begin
      pkt = new_packet(k, -1, code);
      job = harq_job(q, pkt, 0, e, 4, 1'b0, 1'b0, 1'b1, snr_fail(k, e));
      check(job.rec_written, $sformatf("%s fails in the model", job.name()));
    end
    HrPayload, HrEncoded:
    job = encode_job(q, k, e, rv, $urandom_range(31), $urandom_range(31), code);
    default:
    job = decode_job(q, k, e, rv, 4, 1'b1, ChanAwgn, snr_for(k, e, 2.0), $urandom_range(31), code);
  endcase
  return job;
endfunction

// Turns a job into one that the held response on the client ends with TIMEOUT
function void hr_expect_timeout(wk_top_job job, hr_client_e client);
  case (client)
    HrDescriptor: begin
      if (job.opcode == OpEncode) expect_encode_fault(job, StatusTimeout, PhaseDescriptor);
      else expect_fault(job, StatusTimeout, PhaseDescriptor, 1'b0);
      job.expect_tag = 1'b0;
    end
    HrRecordRead: expect_record_fault(job, StatusTimeout, PhaseRecordRead, 1'b0);
    HrLlr: expect_fault(job, StatusTimeout, PhaseLlrRead, 1'b0);
    HrPayload: expect_encode_fault(job, StatusTimeout, PhasePayloadRead);
    HrOutput: begin
      expect_fault(job, StatusTimeout, PhaseOutputWrite, 1'b1);
      job.flags[FlagWritesPending] = 1'b1;
    end
    HrRecordWrite: begin
      expect_record_fault(job, StatusTimeout, PhaseRecordWrite, 1'b1);
      expect_torn(job.packet);
    end
    HrEncoded: begin
      expect_encode_fault(job, StatusTimeout, PhaseEncodedWrite);
      job.flags[FlagWritesPending] = 1'b1;
    end
    default: ;
  endcase
endfunction

// The burst of the job that the memory holds, and every later one of its ID with it. The
// record write-back holds its second payload burst, so the header stays unwritten.
function wk_top_fault hr_hold(hr_client_e client, wk_top_job job, int cycles);
  int q = job.queue;
  addr_t desc = dq_base[q] + addr_t'(dq_tail[q] * DescBytes);
  int nth;
  case (client)
    HrDescriptor: return hold_range(1'b0, desc, desc + DescBytes, 1, cycles);
    HrRecordRead:
    return hold_range(1'b0, job.rec_addr, job.rec_addr + addr_t'(job.rec_bytes), 2, cycles);
    HrLlr: return hold_range(1'b0, job.in_addr, job.in_addr + addr_t'(job.e), 2, cycles);
    HrPayload: begin
      nth = burst_blocks(job.in_addr, payload_bytes(job)) > 1 ? 2 : 1;
      return hold_range(1'b0, job.in_addr, job.in_addr + addr_t'(payload_bytes(job)), nth, cycles);
    end
    HrRecordWrite:
    return hold_range(1'b1, job.rec_addr, job.rec_addr + addr_t'(job.rec_bytes), 2, cycles);
    default:
    return hold_range(1'b1, job.out_addr, job.out_addr + addr_t'(job.out_bytes), 1, cycles);
  endcase
endfunction

function longint unsigned last_aw(addr_t lo, addr_t hi, longint unsigned limit);
  longint unsigned found = 0;
  foreach (aw_events[i]) begin
    if (aw_events[i].cycle < limit && burst_touches(aw_events[i].addr, aw_events[i].len, lo, hi))
      found = aw_events[i].cycle;
  end
  return found;
endfunction

function longint unsigned first_aw(addr_t lo, addr_t hi, longint unsigned since);
  foreach (aw_events[i]) begin
    if (aw_events[i].cycle >= since && burst_touches(aw_events[i].addr, aw_events[i].len, lo, hi))
      return aw_events[i].cycle;
  end
  return 0;
endfunction

// Start of the held job's last watchdog window as the port shows it: its last read beat or
// write response, or with none its first request
function longint unsigned window_start(wk_top_job job, wk_top_fault rule);
  longint unsigned written = record_cycle(job.queue, job.index);
  longint unsigned start = rule.last_beat_before(written != 0 ? written : cycle);
  if (start == 0) begin
    if (rule.is_write) start = first_aw(rule.lo, rule.hi, job.posted_cycle);
    else start = first_read(rule.lo, rule.hi, job.posted_cycle);
  end
  return start;
endfunction

// TIMEOUT of the held job no earlier than its window allows, and its record in the bound
function longint unsigned check_held(wk_top_job job, wk_top_fault rule, int wdog,
                                     wk_top_job older = null);
  longint unsigned written = record_cycle(job.queue, job.index);
  longint unsigned start = window_start(job, rule);
  check(rule.fired, $sformatf("%s: held response never reached the bus", job.name()));
  if (!rule.is_write) begin
    check(start != 0 && written >= start + longint'(wdog), $sformatf(
          "%s: TIMEOUT record at %0d, window from %0d", job.name(), written, start));
  end
  check_bound(job, start + longint'(wdog), older);
  return start + longint'(wdog);
endfunction

// After the held job's window, the client's requests go out on its other ID until the held
// response is released
function void check_spare_id(bit is_write, int index, wk_top_fault rule, longint unsigned from,
                             string what);
  longint unsigned stop = rule.release_cycle != 0 ? rule.release_cycle : cycle;
  int seen = 0;
  int wrong = 0;
  if (is_write) begin
    foreach (aw_events[i]) begin
      if (aw_events[i].cycle > from && aw_events[i].cycle < stop && aw_events[i].id / 2 == index)
      begin
        seen++;
        if (aw_events[i].id != (rule.held_id ^ 1)) wrong++;
      end
    end
  end else begin
    foreach (ar_events[i]) begin
      if (ar_events[i].cycle > from && ar_events[i].cycle < stop && ar_events[i].id / 2 == index)
      begin
        seen++;
        if (ar_events[i].id != (rule.held_id ^ 1)) wrong++;
      end
    end
  end
  note($sformatf(
       "%s: held on ID %0d, %0d requests of the client from %0d to %0d",
       what,
       rule.held_id,
       seen,
       from,
       stop
       ));
  check(rule.held_id / 2 == index, $sformatf(
        "%s: held burst on ID %0d, client %0d owns IDs %0d and %0d",
        what,
        rule.held_id,
        index,
        2 * index,
        2 * index + 1
        ));
  check(seen != 0 && wrong == 0, $sformatf(
        "%s: %0d of %0d requests from %0d to %0d not on the spare ID %0d",
        what,
        wrong,
        seen,
        from,
        stop,
        rule.held_id ^ 1
        ));
endfunction

task hr_setup(input int wdog);
  bus_setup(20, 5, 5, 2);
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 16, 32'h100, 1, 0, 32'h0);
  reg_write(RegWdogLimit, wdog);
  service_on = 1'b1;
endtask

task wait_record_of(input wk_top_job job, input int limit, input string what);
  longint unsigned start = cycle;
  while (record_cycle(job.queue, job.index) == 0 && cycle - start < limit) @(posedge vif.clk);
  check(record_cycle(job.queue, job.index) != 0, $sformatf(
        "%s: no record of %s after %0d cycles", what, job.name(), limit));
endtask

// One held response per client. The held job is the first of queue 0, jobs of queues 1 and 2
// use the same client meanwhile, and a job of queue 3 on other clients must not wait for it.
// Once the response is released, a second round on every queue uses the client again.

task test_hr_client(input hr_client_e client);
  int wdog = WdogLimitReset;
  bit held_code = int'(client) % 2 == 0;
  bit is_write = hr_is_write(client);
  string what = hr_name(client);
  wk_top_job held;
  wk_top_job bystander;
  wk_top_job behind[$];
  wk_top_fault rule;
  longint unsigned window_end;
  hr_setup(wdog);

  held = hr_job(client, 0, 1088, held_code);
  hr_expect_timeout(held, client);
  rule = hr_hold(client, held, 3 * wdog);
  post(held);
  for (int n = 0; n < 2; n++) begin
    for (int q = 1; q < 3; q++) begin
      wk_top_job job = hr_job(client, q, n == 0 ? 1088 : 320, 1'((q + n) % 2));
      if (n == 0) behind.push_back(job);
      post(job);
    end
  end
  wait_fired(rule, 40_000, what);

  // A job on other clients, which the held response must not hold up
  if (client != HrDescriptor) begin
    if (client inside {HrPayload, HrEncoded})
      bystander = decode_job(
          3, 256, 2 * 256, 0, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 5, !held_code
      );
    else bystander = encode_job(3, 320, 2 * 320, 1, 3, 9, !held_code);
    post(bystander);
  end
  wait_done(200_000);
  window_end = check_held(held, rule, wdog);
  if (bystander != null) begin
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
  end
  wait_released();

  // The jobs queued behind wait at most for the held job's window and its end, which is well
  // before the response comes back two windows later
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

  // The released ID is back in use
  for (int q = 0; q < 3; q++) post(hr_job(client, q, 576, 1'(q % 2)));
  wait_done(200_000);
endtask

// A held completion write puts its queue in ERROR and the other queues' records go on. With
// reset set, queue 0 is reset while the write is still held and runs again on the spare ID.

task test_hr_completion(input bit with_reset);
  int wdog = WdogLimitReset;
  wk_top_job held;
  wk_top_job kept;
  wk_top_fault rule;
  longint unsigned error_seen;
  longint unsigned start;
  longint unsigned window_end;
  longint unsigned reset_start;
  longint unsigned seen;
  logic [31:0] value;
  int during = 0;
  hr_setup(wdog);
  queue_polled[0] = 1'b0;

  held = decode_job(0, 256, 2 * 256, 0, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 3, with_reset);
  rule = hold_range(
      1'b1,
      record_addr(
          0, dq_tail[0]
      ),
      record_addr(
          0, dq_tail[0]
      ) + CplBytes,
      1,
      with_reset ? 0 : 4 * wdog
  );
  post(held);
  kept = decode_job(0, 320, 2 * 320, 1, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 4, 1'b0);
  post(kept);
  for (int q = 1; q < NumQueues; q++) begin
    post(hr_job(HrOutput, q, 1088, 1'(q % 2)));
    post(hr_job(HrEncoded, q, 2048, 1'((q + 1) % 2)));
    post(hr_job(HrOutput, q, 6144, 1'(q % 2)));
  end

  wait_bits(qreg(0, QrStatus), 32'h2, 32'h2, 20_000, "queue 0 ERROR after a held completion write",
            error_seen);
  // Without the completion window the queue waits for the response for good, so we let it go
  // and carry on to the checks that follow
  reg_read(qreg(0, QrStatus), value);
  if (with_reset && !value[1]) rule.release_hold();
  // The window counts from the first cycle of AWVALID and the log has the handshake, so a
  // few cycles of AW backpressure are allowed for
  start = last_aw(rule.lo, rule.hi, error_seen);
  window_end = start + longint'(wdog);
  check(
      rule.fired && start != 0 && error_seen + 8 >= window_end &&
        error_seen <= window_end + FaultBound,
      $sformatf("queue 0 ERROR seen at %0d, held record write issued at %0d", error_seen, start));
  read_check(qreg(0, QrStatus), 32'h3, 32'h2, "queue 0 inactive in ERROR");
  read_check(qreg(0, QrIntCause), 32'h4, 32'h4, "queue 0 INT_CAUSE.ERROR");
  check(vif.irq[0] === 1'b1, "irq[0] high for ERROR");
  read_check(qreg(0, QrCqProd), 32'hFFF, 32'h0, "queue 0 CQ_PROD leaves out the held record");

  if (with_reset) begin
    // Reset while the write is still held: the ID is retired, so the reset completes
    reg_write(qreg(0, QrCtrl), 32'h2);
    reset_start = lite.aw_cycle;
    wait_bits(qreg(0, QrStatus), 32'hC, 32'h4, 20_000, "queue 0 reset done with its write held",
              seen);
    check(seen <= reset_start + FaultBound, $sformatf(
          "queue 0 reset from %0d done at %0d", reset_start, seen));
    check(!rule.released, "completion write still held at RESET_DONE");
    read_check(qreg(0, QrStatus), 32'h2, 32'h0, "queue 0 ERROR cleared by reset");
    queue_cleared(0);
    reg_write(qreg(0, QrStatus), 32'h4);
    reg_write(qreg(0, QrIntCause), 32'hF);
    reg_write(qreg(0, QrCtrl), 32'h1);
    queue_polled[0] = 1'b1;
    for (int n = 0; n < 3; n++) post(hr_job(HrOutput, 0, 576, 1'(n % 2)));
    wait_done(200_000);
    check(!rule.released, "queue 0 ran again with its old completion write still held");
    rule.release_hold();
    repeat (200) @(posedge vif.clk);
    check(records_written_since(0, 0) == 4, $sformatf(
          "queue 0: %0d record responses, expected the held one and three after the reset",
          records_written_since(
              0, 0
          )
          ));
    post(hr_job(HrOutput, 0, 320, 1'b0));
    post(hr_job(HrOutput, 1, 320, 1'b1));
  end else begin
    wait_done(200_000);
    wait_released();
    foreach (finished[i]) begin
      longint unsigned written = record_cycle(finished[i].queue, finished[i].index);
      if (finished[i].queue != 0 && written > error_seen && written < rule.release_cycle) during++;
    end
    check(during != 0, $sformatf(
          "no record of another queue written from ERROR at %0d to the release at %0d",
          error_seen,
          rule.release_cycle
          ));
    reg_read(qreg(0, QrCqProd), value);
    check(value[11:0] == 0, $sformatf("queue 0 in ERROR moved CQ_PROD to %0d", value[11:0]));
    check(last_aw(record_addr(0, kept.index), record_addr(0, kept.index) + CplBytes, cycle) == 0,
          "queue 0 wrote no record after its ERROR");
    check_spare_id(1'b1, 0, rule, window_end, "completion write");
    harq_queue_reset(0, rule.release_cycle, "queue 0 after ERROR");
    post(hr_job(HrOutput, 0, 320, 1'b1));
  end
  wait_done(100_000);
endtask

// Two held output responses on one client with encode traffic on other clients. A is held on
// one ID and times out, B waits without counting, goes out on the other ID and is held as
// well, and C finds both IDs retired, so its own window counts. Released IDs serve D and E.

task test_hr_two_held();
  int wdog = WdogLimitReset;
  wk_top_job held_a;
  wk_top_job held_b;
  wk_top_job refused;
  wk_top_fault rule_a;
  wk_top_fault rule_b;
  longint unsigned end_a;
  longint unsigned end_b;
  longint unsigned written_c;
  int encodes = 0;
  hr_setup(wdog);

  held_a = decode_job(0, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 3, 1'b0);
  hr_expect_timeout(held_a, HrOutput);
  rule_a = hold_range(1'b1, held_a.out_addr, held_a.out_addr + addr_t'(held_a.out_bytes), 1, 0);
  held_b = decode_job(1, 1088, 2 * 1088, 2, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 7, 1'b1);
  hr_expect_timeout(held_b, HrOutput);
  rule_b = hold_range(1'b1, held_b.out_addr, held_b.out_addr + addr_t'(held_b.out_bytes), 1, 0);
  refused = decode_job(2, 1088, 2 * 1088, 1, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 11, 1'b0);
  expect_fault(refused, StatusTimeout, PhaseOutputWrite, 1'b1);
  refused.flag_mask[FlagWritesPending] = 1'b0;
  post(held_a);
  post(held_b);
  post(refused);
  for (int n = 0; n < 4; n++) begin
    post(encode_job(3, n % 2 ? 2048 : 512, n % 2 ? 4096 : 1024, n, n, 2 * n, 1'(n % 2)));
    encodes++;
  end

  // C ends once both IDs are retired, A and B still held
  wait_record_of(refused, 60_000, "two held");
  end_a = check_held(held_a, rule_a, wdog);
  end_b = check_held(held_b, rule_b, wdog);
  written_c = record_cycle(2, refused.index);
  check(!rule_a.released && !rule_b.released, "both responses still held when C ends");
  check(record_cycle(1, held_b.index) > record_cycle(0, held_a.index), $sformatf(
        "B's TIMEOUT at %0d after A's at %0d",
        record_cycle(
            1, held_b.index
        ),
        record_cycle(
            0, held_a.index
        )
        ));
  check(rule_b.fire_cycle + OrderSlack > end_a, $sformatf(
        "B's output went out at %0d, before A's window ended at %0d", rule_b.fire_cycle, end_a));
  check(rule_b.held_id == (rule_a.held_id ^ 1), $sformatf(
        "B held on ID %0d, A on ID %0d", rule_b.held_id, rule_a.held_id));
  check(
      written_c + OrderSlack >= end_b + longint'(wdog) &&
        written_c <= end_b + longint'(wdog) + FaultBound,
      $sformatf("C refused from B's end at %0d, TIMEOUT written at %0d", end_b, written_c));
  foreach (finished[i]) begin
    if (finished[i].queue == 3) begin
      // With no record of C, its own check has failed already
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
  check(encodes == 0, $sformatf("%0d encodes of queue 3 waited for the held output", encodes));

  // A's ID returns to use, B's still held
  rule_a.release_hold();
  repeat (200) @(posedge vif.clk);
  post(decode_job(2, 576, 2 * 576, 0, 4, 1'b1, ChanAwgn, snr_for(576, 1152, 2.0), 13, 1'b1));
  post(decode_job(0, 320, 2 * 320, 3, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 17, 1'b0));
  wait_done(100_000);
  check(!rule_b.released, "jobs after A's release complete while B is held");
  rule_b.release_hold();
  post(decode_job(1, 256, 2 * 256, 0, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 19, 1'b0));
  post(encode_job(3, 320, 640, 0, 1, 2, 1'b1));
  wait_done(100_000);
endtask

// Held responses on two write or two read clients fill the budget outside the reserved
// bursts. Each held transfer is longer than one ID may carry, so the second one takes what the
// first leaves. Refused descriptors need only the fetch and the completion writer. A job whose
// burst finds the budget full waits, without a window, for the first held response.

task test_hr_reserve(input bit writes);
  int wdog = WdogLimitReset;
  wk_top_job first;
  wk_top_job second;
  wk_top_job starved;
  wk_top_job refused[$];
  wk_top_fault rule_first;
  wk_top_fault rule_second;
  longint unsigned seen;
  hr_setup(wdog);
  check_reserve = 1'b1;

  if (writes) begin
    first = decode_job(0, 8192, 2 * 8192, 0, 4, 1'b1, ChanAwgn, snr_for(8192, 16384, 2.0), 0, 1'b1);
    hr_expect_timeout(first, HrOutput);
    rule_first = hold_range(1'b1, first.out_addr, first.out_addr + addr_t'(first.out_bytes), 1, 0);
    second = encode_job(1, 8192, 3 * 8192 + 12, 0, 0, 0, 1'b0);
    hr_expect_timeout(second, HrEncoded);
    rule_second =
        hold_range(1'b1, second.out_addr, second.out_addr + addr_t'(second.out_bytes), 1, 0);
  end else begin
    first = encode_job(0, 8192, 2 * 8192, 0, 0, 0, 1'b1);
    hr_expect_timeout(first, HrPayload);
    rule_first =
        hold_range(1'b0, first.in_addr, first.in_addr + addr_t'(payload_bytes(first)), 1, 0);
    second = decode_job(1, 8192, 3 * 8192 + 12, 0, 4, 1'b0, ChanAwgn, snr_for(8192, 24588, 2.0), 0,
                        1'b0);
    hr_expect_timeout(second, HrLlr);
    rule_second = hold_range(1'b0, second.in_addr, second.in_addr + addr_t'(second.e), 1, 0);
  end
  post(first);
  wait_record_of(first, 40_000, "first held job");
  post(second);
  wait_record_of(second, 60_000, "second held job");
  void'(check_held(first, rule_first, wdog));
  void'(check_held(second, rule_second, wdog));
  note($sformatf(
       "%0d write and %0d read bursts outstanding at most outside the reserved IDs",
       reserve_max_writes,
       reserve_max_reads
       ));
  check(
      writes ? reserve_max_writes == MaxWritesOutstanding - 1 :
        reserve_max_reads == MaxReadsOutstanding - 1,
      $sformatf(
      "held bursts fill the budget: %0d write and %0d read bursts",
      reserve_max_writes,
      reserve_max_reads
      ));

  // Fetches and records on the reserved bursts
  for (int n = 0; n < 4; n++) begin
    wk_top_job job = invalid_job(3, n % 2 ? FieldRv : FieldIterations);
    if (n % 2) job.rv = 5;
    else job.max_iter = 0;
    refused.push_back(job);
    post(job);
    repeat (300) @(posedge vif.clk);
  end

  // A job of the filled side waits for room without counting
  starved = decode_job(2, 256, 2 * 256, 0, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 1, 1'b0);
  check(starved.status == StatusOk, "K=256 burst of the held-back job decodes in the model");
  post(starved);
  while (pending[3].size() != 0 && cycle < starved.posted_cycle + 60_000) @(posedge vif.clk);
  foreach (refused[i]) begin
    longint unsigned written = record_cycle(3, refused[i].index);
    check(written != 0 && written <= refused[i].posted_cycle + FaultBound, $sformatf(
          "%s: refused descriptor posted at %0d, record written at %0d",
          refused[i].name(),
          refused[i].posted_cycle,
          written
          ));
  end

  // Long enough for any counted window to have ended the job and written its record
  while (cycle < starved.posted_cycle + 4 * wdog + FaultBound) @(posedge vif.clk);
  check(record_cycle(2, starved.index) == 0, $sformatf(
        "%s: record written at %0d while the budget is still full",
        starved.name(),
        record_cycle(
            2, starved.index
        )
        ));
  check(!rule_first.released && !rule_second.released,
        "every refused descriptor completed while both responses were held");

  // The first response frees room, the second stays held until the job is done
  rule_first.release_hold();
  wait_record_of(starved, 2 * FaultBound, "held-back job after the first release");
  seen = record_cycle(2, starved.index);
  if (writes) begin
    check(first_aw(starved.out_addr, starved.out_addr + addr_t'(starved.out_bytes),
                   starved.posted_cycle) > rule_first.release_cycle,
          "held-back decoded output reached the port only after the first release");
  end else begin
    check(first_read(starved.in_addr, starved.in_addr + addr_t'(starved.e),
                     starved.posted_cycle) > rule_first.release_cycle,
          "held-back LLR read reached the port only after the first release");
  end
  check(seen > rule_first.release_cycle && seen <= rule_first.release_cycle + FaultBound,
        $sformatf(
        "%s: first release at %0d, record written at %0d",
        starved.name(),
        rule_first.release_cycle,
        seen
        ));
  note($sformatf("%s: record %0d cycles after the first release", starved.name(),
                 seen - rule_first.release_cycle));

  rule_second.release_hold();
  wait_bits(RegWrDrain, 32'hF, 32'h0, 10 * wdog, "WR_DRAIN back to 0", seen);
  for (int q = 0; q < 3; q++) begin
    post(hr_job(writes ? HrOutput : HrLlr, q, 576, 1'(q % 2)));
    post(hr_job(writes ? HrEncoded : HrPayload, q, 576, 1'((q + 1) % 2)));
  end
  wait_done(200_000);
endtask

// With WDOG_LIMIT at 0 a held output holds its job and the outputs behind it until it is
// released, while encodes, fetches and records go on. The first hold is set on the client's
// current ID, so it catches the held job's first burst.

task test_hr_wdog_off();
  wk_top_job held;
  wk_top_job behind;
  wk_top_job big;
  wk_top_job encodes[$];
  wk_top_job refused[$];
  wk_top_fault rule;
  wk_top_fault rule_big;
  longint unsigned released;
  hr_setup(0);

  post(decode_job(0, 320, 2 * 320, 0, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 1, 1'b1));
  wait_done(40_000);
  held = decode_job(0, 256, 2 * 256, 0, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 2, 1'b0);
  rule = hold_id(1'b1, current_id(1'b1, hr_index(HrOutput)), 1, 0);
  post(held);
  wait_fired(rule, 40_000, "held output with the watchdog off");
  behind = decode_job(1, 320, 2 * 320, 1, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 3, 1'b1);
  post(behind);
  for (int n = 0; n < 4; n++) begin
    wk_top_job job = encode_job(
        2 + n % 2, n < 2 ? 1088 : 2048, n < 2 ? 2176 : 6144, n, n, n, 1'(n % 2)
    );
    encodes.push_back(job);
    post(job);
  end
  while ((pending[2].size() != 0 || pending[3].size() != 0) && cycle < rule.fire_cycle + 60_000)
    @(posedge vif.clk);
  check(pending[2].size() == 0 && pending[3].size() == 0,
        "encodes of queues 2 and 3 complete while the output is held");
  check(pending[0].size() == 1 && pending[1].size() == 1, $sformatf(
        "held job and the output behind it wait: %0d and %0d jobs pending",
        pending[0].size(),
        pending[1].size()
        ));
  repeat (5000) @(posedge vif.clk);
  check(pending[0].size() == 1, "held job still waits 5,000 cycles later with the watchdog off");
  rule.release_hold();
  released = rule.release_cycle;
  wait_done(100_000);
  check(record_cycle(0, held.index) > released && record_cycle(1, behind.index) > released,
        "held job and the one behind it complete after the release");

  // Held decoded and encoded outputs fill the write budget
  check_reserve = 1'b1;
  held = decode_job(0, 8192, 2 * 8192, 0, 4, 1'b1, ChanAwgn, snr_for(8192, 16384, 2.0), 4, 1'b1);
  rule = hold_range(1'b1, held.out_addr, held.out_addr + addr_t'(held.out_bytes), 1, 0);
  big = encode_job(1, 8192, 3 * 8192 + 12, 0, 0, 0, 1'b0);
  rule_big = hold_range(1'b1, big.out_addr, big.out_addr + addr_t'(big.out_bytes), 1, 0);
  post(held);
  post(big);
  wait_fired(rule, 100_000, "held decoded output with the watchdog off");
  wait_fired(rule_big, 100_000, "held encoded output with the watchdog off");
  repeat (500) @(posedge vif.clk);
  for (int n = 0; n < 4; n++) begin
    wk_top_job job = invalid_job(2 + n % 2, FieldIterations);
    job.max_iter = 0;
    refused.push_back(job);
    post(job);
    repeat (200) @(posedge vif.clk);
  end
  while (pending[2].size() + pending[3].size() != 0 && cycle < rule_big.fire_cycle + 40_000)
    @(posedge vif.clk);
  foreach (refused[i]) begin
    longint unsigned written = record_cycle(refused[i].queue, refused[i].index);
    check(written != 0 && written <= refused[i].posted_cycle + FaultBound, $sformatf(
          "%s: refused descriptor posted at %0d, record written at %0d",
          refused[i].name(),
          refused[i].posted_cycle,
          written
          ));
  end
  check(pending[0].size() == 1 && pending[1].size() == 1,
        "both held jobs wait with the watchdog off");
  check(reserve_max_writes == MaxWritesOutstanding - 1, $sformatf(
        "held outputs fill the write budget: %0d bursts", reserve_max_writes));
  rule.release_hold();
  rule_big.release_hold();
  wait_done(100_000);
endtask
