// Two held responses on the record write and LLR read clients, and the jobs behind them

task run_test_held2(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hr_two_record_writes": test_hr_two_record_writes();
    "hr_two_held_writeback": test_hr_two_held_behind(HrRecordWrite);
    "hr_two_held_llr": test_hr_two_held_behind(HrLlr);
    default: found = 1'b0;
  endcase
endtask

localparam int HeldK = 1088;
localparam int BehindK = 256;

// A job that uses the client and stops on its held response: a write-back of a new process
// over a valid record, or a plain decode whose first LLR burst is held
function wk_top_job held2_job(hr_client_e client, int q, wk_top_packet pkt);
  wk_top_job job;
  if (client == HrRecordWrite) begin
    job = harq_job(q, pkt, 0, 2 * HeldK, 4, 1'b0, 1'b0, 1'b1, snr_fail(HeldK, 2 * HeldK));
    check(job.rec_written, $sformatf("%s fails in the model", job.name()));
  end else begin
    job = decode_job(q, BehindK, 2 * BehindK, q % 4, 4, 1'b1, ChanAwgn,
                     snr_for(BehindK, 2 * BehindK, 2.0), 3 + q, 1'(q % 2));
  end
  return job;
endfunction

// The write-back holds its second payload burst like hr_record_write. The LLR read holds its
// first burst, so that at most five reads wait on each ID and the shared read budget keeps
// room for the payload reads of the encoder.
function wk_top_fault held2_hold(hr_client_e client, wk_top_job job);
  if (client == HrRecordWrite)
    return hold_range(1'b1, job.rec_addr, job.rec_addr + addr_t'(job.rec_bytes), 2, 0);
  return hold_range(1'b0, job.in_addr, job.in_addr + addr_t'(job.e), 1, 0);
endfunction

// Two jobs stopped in turn on one client, each by its own window with its response held. The
// second is posted once the first is held, waits for it without counting, goes out on the
// other ID once the first has ended and is held there as well.
task held2_stop_pair(input hr_client_e client, input wk_top_packet pkt[2], input int wdog,
                     output wk_top_job held[2], output wk_top_fault rule[2],
                     output longint unsigned window_end[2]);
  string what = hr_name(client);
  longint unsigned second_out;
  for (int i = 0; i < 2; i++) begin
    held[i] = held2_job(client, i, pkt[i]);
    hr_expect_timeout(held[i], client);
    rule[i] = held2_hold(client, held[i]);
    post(held[i]);
    wait_fired(rule[i], 60_000, $sformatf("%s %0d", what, i));
  end
  for (int i = 0; i < 2; i++) begin
    wait_record_of(held[i], 60_000, $sformatf("%s %0d", what, i));
    window_end[i] = check_held(held[i], rule[i], wdog);
    check(record_cycle(held[i].queue, held[i].index) >= window_end[i], $sformatf(
          "%s: TIMEOUT written at %0d, its window cannot end before %0d",
          held[i].name(),
          record_cycle(
              held[i].queue, held[i].index
          ),
          window_end[i]
          ));
  end

  check(!rule[0].released && !rule[1].released, $sformatf("%s: both responses still held", what));
  check(rule[0].held_id / 2 == hr_index(client) && rule[1].held_id == (rule[0].held_id ^ 1),
        $sformatf(
        "%s: held on IDs %0d and %0d, client %0d owns IDs %0d and %0d",
        what,
        rule[0].held_id,
        rule[1].held_id,
        hr_index(
            client
        ),
        2 * hr_index(
            client
        ),
        2 * hr_index(
            client
        ) + 1
        ));
  second_out = rule[1].is_write ? first_aw(rule[1].lo, rule[1].hi, held[1].posted_cycle) :
      first_read(rule[1].lo, rule[1].hi, held[1].posted_cycle);
  check(second_out != 0 && second_out + OrderSlack > window_end[0], $sformatf(
        "%s: second job's first burst out at %0d, before the first job's window ended at %0d",
        what,
        second_out,
        window_end[0]
        ));
endtask

// Jobs behind both retired IDs end with TIMEOUT in turn. The first one's window starts once
// the second held job has ended (no earlier than its window end, no later than its record),
// and each later one's when the job before it ended.
function void check_in_turn(wk_top_job behind[$], longint unsigned held_end,
                            longint unsigned held_written, int wdog, string what);
  longint unsigned written[$];
  foreach (behind[i]) written.push_back(record_cycle(behind[i].queue, behind[i].index));
  written.sort();
  check(written[0] != 0, $sformatf("%s: every job behind has a record", what));
  if (written[0] == 0) return;
  foreach (written[i]) begin
    longint unsigned low = i == 0 ? held_end + longint'(wdog) :
        written[i-1] + longint'(wdog) - OrderSlack;
    longint unsigned high = (i == 0 ? held_written : written[i-1]) + longint'(wdog) + FaultBound;
    note($sformatf("%s: TIMEOUT %0d written at %0d, allowed %0d to %0d", what, i, written[i], low,
                   high));
    check(written[i] >= low && written[i] <= high, $sformatf(
          "%s: TIMEOUT %0d written at %0d, outside %0d to %0d", what, i, written[i], low, high));
  end
endfunction

// Bursts that touched a range between two cycles
function int bursts_between(bit is_write, addr_t lo, addr_t hi, longint unsigned from,
                            longint unsigned to);
  int count = 0;
  if (is_write) begin
    foreach (aw_events[i]) begin
      if (aw_events[i].cycle >= from && aw_events[i].cycle < to &&
          burst_touches(aw_events[i].addr, aw_events[i].len, lo, hi))
        count++;
    end
  end else begin
    foreach (ar_events[i]) begin
      if (ar_events[i].cycle >= from && ar_events[i].cycle < to &&
          burst_touches(ar_events[i].addr, ar_events[i].len, lo, hi))
        count++;
    end
  end
  return count;
endfunction

// IDs of the bursts that touched a range after a cycle, as a bit per ID
function int ids_used(bit is_write, addr_t lo, addr_t hi, longint unsigned from);
  int used = 0;
  if (is_write) begin
    foreach (aw_events[i]) begin
      if (aw_events[i].cycle >= from && burst_touches(aw_events[i].addr, aw_events[i].len, lo, hi))
        used |= 1 << aw_events[i].id;
    end
  end else begin
    foreach (ar_events[i]) begin
      if (ar_events[i].cycle >= from && burst_touches(ar_events[i].addr, ar_events[i].len, lo, hi))
        used |= 1 << ar_events[i].id;
    end
  end
  return used;
endfunction

// The record of a process is still the one it held before
function void check_record_bytes(wk_top_packet pkt, logic [7:0] kept[], string what);
  addr_t rec = sb_addr(pkt.pid);
  int bad = 0;
  foreach (kept[i]) if (mem_read_byte(rec + addr_t'(i)) !== kept[i]) bad++;
  check(bad == 0, $sformatf("%s: %0d record bytes of pid %0d changed", what, bad, pkt.pid));
endfunction

// Write-backs of processes A and B are stopped in turn with a record write response held on
// each ID. A write-back of process C then finds both IDs retired and ends with TIMEOUT a
// window later, and the next jobs of A and B wait in the interlock until neither ID is
// retired, while the next job of C does not. The release order follows the seed. Refused descriptors go on meanwhile, and a
// plain decode whose output finds the write budget full waits for the first release.

task test_hr_two_record_writes();
  int wdog = WdogLimitReset;
  int e = 2 * HeldK;
  wk_top_packet pkt[3];
  wk_top_packet pair[2];
  wk_top_job held[2];
  wk_top_fault rule[2];
  longint unsigned window_end[2];
  wk_top_job refused;
  wk_top_job behind[$];
  wk_top_job plain;
  wk_top_job next_refused;
  wk_top_job next_job[2];
  wk_top_job invalid[$];
  logic [7:0] kept[];
  logic [31:0] value;
  longint unsigned first_release;
  longint unsigned last_release;
  longint unsigned seen;
  int first = $urandom_range(1);
  hr_setup(wdog);
  check_reserve = 1'b1;
  foreach (pkt[i]) begin
    pkt[i] = new_packet(i < 2 ? HeldK : BehindK, -1, 1'(i % 2));
    preset_record(pkt[i], RecValid, snr_fail(pkt[i].k, ncb(pkt[i].k, pkt[i].code)));
  end
  pair = '{pkt[0], pkt[1]};

  // A on queue 0, then B of the double-binary code on queue 1
  held2_stop_pair(HrRecordWrite, pair, wdog, held, rule, window_end);
  foreach (pair[i]) begin
    check(record_state(pair[i]) == wk_model_dpi_pkg::RecordCrc, $sformatf(
          "pid %0d: record cut by the stopped write-back fails its CRC-32", pair[i].pid));
  end
  reg_read(RegWrDrain, value);
  check(value[3:0] != 0, $sformatf("WR_DRAIN reads %0d with both record IDs held", value[3:0]));

  // C's write-back is refused, and the next jobs of A and B wait
  kept = pkt[2].record;
  refused = harq_job(2, pkt[2], 0, 2 * BehindK, 4, 1'b0, 1'b0, 1'b1,
                     snr_fail(BehindK, 2 * BehindK));
  check(refused.rec_written, $sformatf("%s fails in the model", refused.name()));
  expect_record_fault(refused, StatusTimeout, PhaseRecordWrite, 1'b1);
  post(refused);
  foreach (next_job[i]) begin
    next_job[i] = harq_job(i, pkt[i], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(HeldK, e));
    post(next_job[i]);
  end
  for (int n = 0; n < 2; n++) begin
    wk_top_job job = invalid_job(3, n % 2 ? FieldRv : FieldIterations);
    if (n % 2) job.rv = 5;
    else job.max_iter = 0;
    invalid.push_back(job);
    post(job);
  end
  plain = decode_job(3, BehindK, 2 * BehindK, 1, 4, 1'b1, ChanAwgn,
                     snr_for(BehindK, 2 * BehindK, 2.0), 7, 1'b0);
  post(plain);

  wait_record_of(refused, 4 * wdog + 2 * FaultBound, "refused write-back");
  behind.push_back(refused);
  check_in_turn(behind, window_end[1], record_cycle(1, held[1].index), wdog,
                "write-back behind two held record writes");
  check(bursts_between(1'b1, refused.rec_addr, refused.rec_addr + addr_t'(refused.rec_bytes),
                       refused.posted_cycle, cycle) == 0,
        "refused write-back put no record write on AXI");
  check_record_bytes(pkt[2], kept, "refused write-back");
  pkt[2].record = kept;
  foreach (invalid[i]) begin
    longint unsigned written = record_cycle(3, invalid[i].index);
    check(written != 0 && written <= invalid[i].posted_cycle + FaultBound, $sformatf(
          "%s: refused descriptor posted at %0d, record written at %0d",
          invalid[i].name(),
          invalid[i].posted_cycle,
          written
          ));
  end

  // C's write-back issued no record write, so C's process is not held and its next job loads
  // while both responses are held. Its output then waits for room in the write budget.
  next_refused = harq_job(2, pkt[2], 1, 2 * BehindK, 4, 1'b1, 1'b1, 1'b0,
                          snr_pass(BehindK, 2 * BehindK));
  post(next_refused);

  // Both processes wait for as long as either ID is retired
  repeat (2 * wdog) @(posedge vif.clk);
  rule[first].release_hold();
  first_release = rule[first].release_cycle;
  note($sformatf("released the held record write of %s first", held[first].name()));
  seen = first_read(next_refused.rec_addr, next_refused.rec_addr + addr_t'(next_refused.rec_bytes),
                    next_refused.posted_cycle);
  check(seen != 0 && seen < first_release, $sformatf(
        "%s: no record read from its post at %0d to the first release at %0d, although %s put no record write on AXI",
        next_refused.name(),
        next_refused.posted_cycle,
        first_release,
        refused.name()
        ));
  repeat (3 * wdog) @(posedge vif.clk);
  foreach (next_job[i]) begin
    check(record_cycle(i, next_job[i].index) == 0 && bursts_between(
          1'b0, next_job[i].in_addr, next_job[i].in_addr + addr_t'(next_job[i].e),
          next_job[i].posted_cycle, cycle) == 0 && bursts_between(
          1'b0, next_job[i].rec_addr, next_job[i].rec_addr + addr_t'(next_job[i].rec_bytes),
          next_job[i].posted_cycle, cycle) == 0,
          $sformatf("%s ran while the record write of %s was still held", next_job[i].name(),
                    held[1-first].name()));
  end
  rule[1-first].release_hold();
  last_release = rule[1-first].release_cycle;
  wait_done(200_000);
  foreach (next_job[i]) begin
    longint unsigned read = first_read(next_job[i].in_addr,
                                       next_job[i].in_addr + addr_t'(next_job[i].e),
                                       next_job[i].posted_cycle);
    check(read > last_release, $sformatf(
          "%s: LLR read at %0d, the last held record write released at %0d",
          next_job[i].name(),
          read,
          last_release
          ));
  end

  note($sformatf(
       "%s: record read at %0d, LLR read at %0d, %s LLR read at %0d, releases at %0d and %0d",
       next_refused.name(),
       first_read(
           next_refused.rec_addr,
           next_refused.rec_addr + addr_t'(next_refused.rec_bytes),
           next_refused.posted_cycle
       ),
       first_read(
           next_refused.in_addr, next_refused.in_addr + addr_t'(next_refused.e),
           next_refused.posted_cycle
       ),
       plain.name(),
       first_read(
           plain.in_addr, plain.in_addr + addr_t'(plain.e), plain.posted_cycle
       ),
       first_release,
       last_release
       ));

  // The plain decode waits only for a full write budget
  seen = record_cycle(3, plain.index);
  note($sformatf("%s: record at %0d, first release at %0d, %0d shared write bursts at most",
                 plain.name(), seen, first_release, reserve_max_writes));
  check(seen != 0 && (seen < first_release || reserve_max_writes == MaxWritesOutstanding - 1),
        $sformatf(
        "%s: record at %0d after the first release at %0d with the write budget not full",
        plain.name(),
        seen,
        first_release
        ));
  wait_bits(RegWrDrain, 32'hF, 32'h0, 10 * wdog, "WR_DRAIN back to 0", seen);

  // Every process writes back and combines again
  for (int i = 0; i < 2; i++) begin
    wk_top_job job = harq_job(i, pkt[i], 2, e, 4, 1'b0, 1'b0, 1'b1, snr_fail(HeldK, e));
    check(job.rec_written, $sformatf("%s fails in the model", job.name()));
    post(job);
  end
  for (int i = 0; i < 3; i++) begin
    post(harq_job(i, pkt[i], 3, 2 * pkt[i].k, 4, 1'b1, 1'b1, 1'b0,
                  snr_pass(pkt[i].k, 2 * pkt[i].k)));
  end
  wait_done(200_000);
endtask

// Two held responses on one client, three jobs behind them that end with TIMEOUT in turn,
// and jobs of other clients that go on meanwhile. Once the first response is released, a
// new job takes the released ID while the other response is still held. With record writes
// held, the queue of the later release is reset before the first one.

task test_hr_two_held_behind(input hr_client_e client);
  int wdog = WdogLimitReset;
  bit is_write = hr_is_write(client);
  string what = hr_name(client);
  wk_top_packet pkt[5];
  wk_top_packet pair[2];
  wk_top_job held[2];
  wk_top_fault rule[2];
  longint unsigned window_end[2];
  wk_top_job behind[$];
  wk_top_job others[$];
  logic [7:0] kept[3][];
  wk_top_job fresh;
  longint unsigned last_behind;
  longint unsigned seen;
  int first = $urandom_range(1);
  int used;
  int reset_queue;
  longint unsigned reset_start;
  logic [31:0] value;
  hr_setup(wdog);
  check_reserve = 1'b1;
  foreach (pkt[i]) begin
    pkt[i] = new_packet(i < 2 ? HeldK : BehindK, -1, 1'(i % 2));
    if (is_write) preset_record(pkt[i], RecValid, snr_fail(pkt[i].k, ncb(pkt[i].k, pkt[i].code)));
  end
  pair = '{pkt[0], pkt[1]};
  held2_stop_pair(client, pair, wdog, held, rule, window_end);

  // Jobs behind on queues 0 to 2, and encodes of queue 3 on other clients
  for (int i = 0; i < 3; i++) begin
    wk_top_job job;
    int q = i;
    if (is_write) begin
      kept[i] = pkt[2+i].record;
      job = harq_job(q, pkt[2+i], 0, 2 * BehindK, 4, 1'b0, 1'b0, 1'b1,
                     snr_fail(BehindK, 2 * BehindK));
      check(job.rec_written, $sformatf("%s fails in the model", job.name()));
      expect_record_fault(job, StatusTimeout, PhaseRecordWrite, 1'b1);
    end else begin
      job = held2_job(client, q, null);
      hr_expect_timeout(job, client);
    end
    behind.push_back(job);
    post(job);
  end
  if (!is_write) begin
    for (int n = 0; n < 3; n++) begin
      wk_top_job job = encode_job(3, n == 1 ? 2048 : 1088, n == 1 ? 4096 : 2176, n, n, 2 * n,
                                  1'(n % 2));
      others.push_back(job);
      post(job);
    end
  end
  foreach (behind[i]) wait_record_of(behind[i], 6 * wdog + 2 * FaultBound, what);
  check_in_turn(behind, window_end[1], record_cycle(1, held[1].index), wdog, what);
  last_behind = cycle;

  // Withdrawn requests never reached AXI and left every record as it was
  foreach (behind[i]) begin
    addr_t lo = is_write ? behind[i].rec_addr : behind[i].in_addr;
    addr_t hi = lo + addr_t'(is_write ? behind[i].rec_bytes : behind[i].e);
    check(bursts_between(is_write, lo, hi, behind[i].posted_cycle, cycle) == 0, $sformatf(
          "%s: %s request of the job behind reached AXI", behind[i].name(), what));
    if (is_write) begin
      check_record_bytes(pkt[2+i], kept[i], behind[i].name());
      pkt[2+i].record = kept[i];
    end
  end
  if (is_write) begin
    foreach (pair[i]) begin
      check(record_state(pair[i]) == wk_model_dpi_pkg::RecordCrc, $sformatf(
            "pid %0d: record cut by the stopped write-back fails its CRC-32", pair[i].pid));
    end
  end
  wait_done(40_000);
  foreach (others[i]) begin
    seen = record_cycle(3, others[i].index);
    check(seen != 0 && seen < last_behind, $sformatf(
          "%s written at %0d, after the jobs behind the held %s at %0d",
          others[i].name(),
          seen,
          what,
          last_behind
          ));
  end
  check(!rule[0].released && !rule[1].released, $sformatf(
        "%s: responses still held after the jobs behind", what));

  // The context of a stopped write-back holds its queue's reset until its record writes are
  // answered, so we reset the queue whose response stays held longer
  if (is_write) begin
    reset_queue = held[1-first].queue;
    queue_polled[reset_queue] = 1'b0;
    reg_write(qreg(reset_queue, QrCtrl), 32'h2);
    reset_start = lite.aw_cycle;
  end

  // The released ID serves a new job while the other stays held
  rule[first].release_hold();
  repeat (200) @(posedge vif.clk);
  if (is_write) begin
    fresh = harq_job(2, new_packet(BehindK), 0, 2 * BehindK, 4, 1'b0, 1'b0, 1'b1,
                         snr_fail(BehindK, 2 * BehindK));
    check(fresh.rec_written, $sformatf("%s fails in the model", fresh.name()));
  end else begin
    fresh = held2_job(client, 2, null);
  end
  post(fresh);
  wait_done(8 * wdog);
  used = is_write ? ids_used(1'b1, fresh.rec_addr,
                             fresh.rec_addr + addr_t'(fresh.rec_bytes),
                             fresh.posted_cycle) : ids_used(1'b0, fresh.in_addr,
                                                                fresh.in_addr +
                                                                addr_t'(fresh.e),
                                                                fresh.posted_cycle);
  check(used == 1 << rule[first].held_id, $sformatf(
        "%s: new job used IDs %0b, released ID %0d, ID %0d still held",
        what,
        used,
        rule[first].held_id,
        rule[1-first].held_id
        ));
  check(!rule[1-first].released, $sformatf("%s: new job done with one response still held", what));
  if (is_write) begin
    reg_read(qreg(reset_queue, QrStatus), value);
    check(value[3] && !value[2], $sformatf(
          "queue %0d reset from %0d: STATUS %08h with a record write of %s still held",
          reset_queue,
          reset_start,
          value,
          held[1-first].name()
          ));
  end

  // Both released, every queue uses the client again and the held processes combine
  rule[1-first].release_hold();
  if (is_write) begin
    wait_bits(qreg(reset_queue, QrStatus), 32'hC, 32'h4, 40_000, $sformatf(
              "queue %0d reset done", reset_queue), seen);
    note($sformatf("queue %0d: reset written at %0d, RESET_DONE seen %0d cycles after the release",
                   reset_queue, reset_start, seen - rule[1-first].release_cycle));
    check(seen <= rule[1-first].release_cycle + FaultBound, $sformatf(
          "queue %0d: RESET_DONE seen at %0d, last held response released at %0d",
          reset_queue,
          seen,
          rule[1-first].release_cycle
          ));
    read_check(qreg(reset_queue, QrDqHead), 32'hFFF, 0, "DQ_HEAD cleared by the reset");
    read_check(qreg(reset_queue, QrCqProd), 32'hFFF, 0, "CQ_PROD cleared by the reset");
    check(records_written_since(reset_queue, reset_start) == 0, $sformatf(
          "queue %0d wrote a record after its reset", reset_queue));
    queue_cleared(reset_queue);
    reg_write(qreg(reset_queue, QrStatus), 32'h4);
    reg_write(qreg(reset_queue, QrIntCause), 32'hF);
    reg_write(qreg(reset_queue, QrCtrl), 32'h1);
    queue_polled[reset_queue] = 1'b1;
  end
  wait_bits(RegWrDrain, 32'hF, 32'h0, 10 * wdog, "WR_DRAIN back to 0", seen);
  for (int q = 0; q < NumQueues; q++) post(hr_job(client, q, 576, 1'(q % 2)));
  if (is_write) begin
    for (int i = 0; i < 2; i++) post(harq_job(i, pkt[i], 1, 2 * HeldK, 4, 1'b1, 1'b1, 1'b0,
                                              snr_pass(HeldK, 2 * HeldK)));
    for (int i = 2; i < 5; i++) post(harq_job(i - 2, pkt[i], 1, 2 * BehindK, 4, 1'b1,
                                              1'b1, 1'b0, snr_pass(BehindK, 2 * BehindK)));
  end
  wait_done(200_000);
endtask
