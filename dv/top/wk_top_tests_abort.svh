// Aborts in the early and late windows of each job phase. Every injection waits for the
// state it aims at through the probe, then lands a queue reset, a held response or an error
// in it. A timed queue reset hands its data to the register port at a falling edge, and
// qctl.qreset_req rises three cycles after that handshake (data register, RESET_BUSY, request).

task run_test_abort(input string name, output bit found);
  found = 1'b1;
  case (name)
    "abort_record_read": test_abort_record_read();
    "abort_rr_verdict": test_abort_rr_verdict();
    "abort_writeback": test_abort_writeback();
    "abort_sched": test_abort_sched();
    "abort_sched_drain": test_abort_sched_drain();
    "abort_fetch": test_abort_fetch();
    default: found = 1'b0;
  endcase
endtask

// State codes of the probed units
localparam int CtxLoadCode = 3;
localparam int CtxReadyCode = 4;
localparam int CtxOutputCode = 6;
localparam int FIdleCode = 0;
localparam int FRequestCode = 1;
localparam int FDataCode = 2;
localparam int FSumsCode = 3;
localparam int FSelectCode = 5;
localparam int FLookupCode = 6;
localparam int FLookupWaitCode = 7;
localparam int FAbortCode = 9;
localparam int ReadIdleCode = 0;
localparam int ReadAddrCode = 1;
localparam int ReadReqCode = 2;
localparam int ReadHeaderCode = 3;
localparam int ReadFinishCode = 5;
localparam int StIdleCode = 0;
localparam int StCheckCode = 6;
localparam int StDoneCode = 8;
localparam int WbAbortCode = 7;

localparam int ResetLag = 3;
localparam int AbortWdog = 400;

typedef enum int {
  WinRecAddr,
  WinRecPending,
  WinRecHeader,
  WinRecFinish,
  WinRrVerdict,
  WinWbHandshake,
  WinWbRequest,
  WinWbWithdraw,
  WinSchedReady,
  WinFetchRequest,
  WinFetchSelect,
  WinFetchWait
} window_e;

// Cycles counted at falling edges, where the probe shows the state of the current cycle
longint edge_count;
longint fire_edge = -1;

task next_edge();
  @(negedge vif.clk);
  edge_count++;
endtask

function bit probe_ok();
  if (probe == null) probe = top_probe;
  if (probe == null) check(0, "no state probe in this build");
  return probe != null;
endfunction

function bit fetch_flush();
  return probe.qreset_req[probe.fetch_qid] && probe.fetch_state != 4'(FIdleCode);
endfunction

// Context of queue q flushed while loaded or loading, -1 when none
function int ready_flush(int q);
  for (int i = 0; i < NumCtx; i++) begin
    if (probe.ctx_flush[i] && int'(probe.ctx_qid[i]) == q && (probe.ctx_state[i] == 4'(CtxReadyCode)
        || (probe.ctx_state[i] == 4'(CtxLoadCode) && !probe.load_done)))
      return i;
  end
  return -1;
endfunction

// The event that an abort reaches the unit, in the cycle it acts
function bit window_event(window_e win, int q, bit last);
  case (win)
    WinRecAddr, WinRecPending, WinRecHeader, WinRecFinish: return probe.rd_abort;
    WinRrVerdict: return probe.rr_abort_seen && !last;
    WinWbHandshake, WinWbRequest, WinWbWithdraw: return probe.wb_stopping && !last;
    WinSchedReady: return ready_flush(q) >= 0;
    default: return fetch_flush() && !last;
  endcase
endfunction

function bit window_level(window_e win, int q);
  case (win)
    WinRecAddr, WinRecPending, WinRecHeader, WinRecFinish: return 1'b0;
    WinRrVerdict: return probe.rr_abort_seen;
    WinWbHandshake, WinWbRequest, WinWbWithdraw: return probe.wb_stopping;
    WinSchedReady: return 1'b0;
    default: return fetch_flush();
  endcase
endfunction

// Whether the unit is in the window when the abort acts. A fetch reset that rises in the
// checks or in the lookup reaches the select or wait state with the request still high.
function bit window_state(window_e win, int q);
  int i;
  case (win)
    WinRecAddr: return probe.rd_state == 3'(ReadAddrCode);
    WinRecPending: return probe.rd_state == 3'(ReadReqCode) && !probe.rec_req_ready;
    WinRecHeader: return probe.rd_state == 3'(ReadHeaderCode);
    WinRecFinish: return probe.rd_state == 3'(ReadFinishCode);
    WinRrVerdict: return probe.rr_state == 4'(StCheckCode);
    WinWbHandshake: return probe.wb_ro_valid && probe.wb_ro_ready;
    WinWbRequest: return probe.wb_req_valid && probe.wb_req_ready;
    WinWbWithdraw: return probe.wb_ro_valid && !probe.wb_ro_ready;
    WinSchedReady: begin
      i = ready_flush(q);
      return i >= 0 && probe.ctx_state[i] == 4'(CtxReadyCode) &&
          !(probe.dec_start_valid && int'(probe.dec_start_ctx) == i);
    end
    WinFetchRequest: return probe.fetch_state == 4'(FRequestCode);
    WinFetchSelect: return probe.fetch_state inside {4'(FSumsCode), 4'(FSumsCode + 1), 4'(FSelectCode)};
    default: return probe.fetch_state inside {4'(FLookupCode), 4'(FLookupWaitCode)};
  endcase
endfunction

// Waits for the abort to act and checks that it met the unit in the window
task expect_window(input window_e win, input int q, input int limit, input string what);
  bit last;
  int waited = 0;
  longint lag = -1;
  if (!probe_ok()) return;
  last = window_level(win, q);
  if (probe.qreset_req[q]) lag = edge_count - fire_edge;
  while (!window_event(win, q, last) && waited < limit) begin
    last = window_level(win, q);
    next_edge();
    waited++;
    if (lag < 0 && probe.qreset_req[q]) lag = edge_count - fire_edge;
  end
  if (fire_edge >= 0) begin
    check(lag == ResetLag, $sformatf(
          "%s: reset request %0d cycles after the data, expected %0d", what, lag, ResetLag));
    fire_edge = -1;
  end
  if (!window_event(win, q, last)) begin
    check(0, $sformatf("%s: the abort did not act within %0d cycles", what, limit));
    return;
  end
  check(window_state(win, q), $sformatf(
        "%s: abort acted at %0d outside the window (fetch %0d, read %0d, rr %0d, wb %0d)",
        what,
        cycle,
        probe.fetch_state,
        probe.rd_state,
        probe.rr_state,
        probe.wb_state
        ));
  note($sformatf("%s: abort met the window at %0d", what, cycle));
endtask

// Waits at falling edges until the probe shows the condition, false on time-out
task wait_state(input int what, input int arg, input int limit, input string label,
                output bit seen);
  int waited = 0;
  seen = 1'b0;
  while (waited < limit) begin
    case (what)
      0: seen = probe.load_start_valid && probe.load_start_ready;
      1: seen = probe.wb_start_valid && probe.wb_start_ready;
      2: seen = probe.wb_ro_valid && !probe.wb_ro_ready;
      3: seen = probe.fetch_state == 4'(FRequestCode) && !probe.desc_req_ready &&
          int'(probe.fetch_qid) == arg;
      4: seen = probe.fetch_state == 4'(FDataCode) && probe.desc_beat && !probe.desc_last &&
          int'(probe.fetch_qid) == arg;
      5: seen = probe.rd_state == 3'(ReadReqCode) && !probe.rec_req_ready;
      default: seen = 1'b0;
    endcase
    if (seen) break;
    next_edge();
    waited++;
  end
  check(seen, $sformatf("%s: state not reached within %0d cycles", label, limit));
endtask

// Hands over the reset data in this cycle; expect_window then checks the lag
task timed_fire();
  qreset_fire();
  fire_edge = edge_count;
endtask

// Queue reset issued at once, for windows that last many cycles
task abort_qreset(input int q);
  queue_polled[q] = 1'b0;
  reg_write(qreg(q, QrCtrl), 32'h2);
endtask

// Waits for RESET_DONE of a reset issued since, with no record of the queue after it
task abort_reset_done(input int q, input longint unsigned since, input string what);
  longint unsigned seen;
  wait_bits(qreg(q, QrStatus), 32'hC, 32'h4, 40_000, $sformatf("%s: queue %0d reset done", what, q),
            seen);
  read_check(qreg(q, QrDqHead), 32'hFFF, 0, $sformatf("%s: DQ_HEAD cleared", what));
  read_check(qreg(q, QrCqProd), 32'hFFF, 0, $sformatf("%s: CQ_PROD cleared", what));
  check(records_written_since(q, since) == 0, $sformatf(
        "%s: %0d records of queue %0d written after its reset",
        what,
        records_written_since(
            q, since
        ),
        q
        ));
  queue_cleared(q);
  reg_write(qreg(q, QrStatus), 32'h4);
  reg_write(qreg(q, QrIntCause), 32'hF);
  reg_write(qreg(q, QrCtrl), 32'h1);
  queue_polled[q] = 1'b1;
endtask

// Holds the response of the next descriptor of queue q, so that a timed reset can be armed
// before the job starts
function wk_top_fault hold_next_descriptor(int q, int cycles);
  addr_t desc = dq_base[q] + addr_t'(dq_tail[q] * DescBytes);
  return add_fault(1'b0, desc, desc + DescBytes, 1, AxiRespOkay, cycles);
endfunction

// A descriptor whose response is held past the watchdog, which ends with TIMEOUT and TAG 0
function wk_top_job abort_lost_job(int q);
  wk_top_job job = new_job(q, 1088, 2 * 1088, 0, 4, 1'b0);
  job.status = StatusTimeout;
  job.detail = PhaseDescriptor;
  job.flags = '0;
  job.half_iters = '0;
  job.crc_rem = '0;
  job.check_output = 1'b0;
  job.expect_tag = 1'b0;
  return job;
endfunction

// The record of a process must be the one preset before the aborted job
function void check_record_kept(wk_top_packet pkt, string what);
  addr_t rec = sb_addr(pkt.pid);
  int bad = 0;
  for (int i = 0; i < record_bytes(pkt.k); i++) begin
    if (mem_read_byte(rec + addr_t'(i)) !== pkt.record[i]) bad++;
  end
  check(bad == 0, $sformatf("%s: %0d record bytes of pid %0d changed", what, bad, pkt.pid));
endfunction

// After a stopped write-back the record is either the earlier one or fails its CRC-32
function void check_record_after_writeback(wk_top_packet pkt, logic [7:0] kept[], string what);
  addr_t rec = sb_addr(pkt.pid);
  int changed = 0;
  int state = record_state(pkt);
  for (int i = 0; i < record_bytes(pkt.k); i++) begin
    if (mem_read_byte(rec + addr_t'(i)) !== kept[i]) changed++;
  end
  note($sformatf("%s: %0d record bytes changed, record check %0d", what, changed, state));
  check(changed == 0 || state == wk_model_dpi_pkg::RecordCrc, $sformatf(
        "%s: record changed in %0d bytes and still passes its CRC-32", what, changed));
  pkt.record = new[0];
endfunction

// Record of a combining load: the cycles of its record beats and windows from its start
class wk_abort_trace;
  int beat_at[$];
  int finish_first = -1;
  int finish_last = -1;
  int check_first = -1;
  int check_last = -1;
  int llr_last = -1;
  int llr_count = 0;
  int done_at = -1;
endclass

task trace_load(input int limit, output wk_abort_trace trace);
  int t = 0;
  bit seen;
  trace = new();
  wait_state(0, 0, limit, "traced load start", seen);
  if (!seen) return;
  while (t < limit) begin
    if (probe.rec_beat) trace.beat_at.push_back(t);
    if (probe.llr_beat) begin
      trace.llr_last = t;
      trace.llr_count++;
    end
    if (probe.rd_state == 3'(ReadFinishCode)) begin
      if (trace.finish_first < 0) trace.finish_first = t;
      trace.finish_last = t;
    end
    if (probe.rr_state == 4'(StCheckCode)) begin
      if (trace.check_first < 0) trace.check_first = t;
      trace.check_last = t;
    end
    if (probe.rr_state == 4'(StDoneCode)) begin
      trace.done_at = t;
      break;
    end
    next_edge();
    t++;
  end
  note($sformatf(
       "traced load: %0d record beats, last LLR beat %0d, finish %0d-%0d, check %0d-%0d, done %0d",
       trace.beat_at.size(),
       trace.llr_last,
       trace.finish_first,
       trace.finish_last,
       trace.check_first,
       trace.check_last,
       trace.done_at
       ));
endtask

// Fires a timed reset of queue q so that it acts at offset target of a load, counted from
// its start, with lead cycles from the data handshake to the action. The reference is the
// latest beat far enough ahead, a record beat or the last LLR beat, taken by its number,
// because the start of a load varies with the order of the read responses.
task fire_in_load(input int q, input wk_abort_trace trace, input bit use_llr, input int target,
                  input int lead, input string what);
  int ref_at = -1;
  int ref_count = 0;
  int beats = 0;
  int waited = 0;
  bit seen;
  if (use_llr) begin
    ref_at = trace.llr_last;
    ref_count = trace.llr_count;
  end else begin
    foreach (trace.beat_at[i]) begin
      if (trace.beat_at[i] + lead <= target) begin
        ref_at = trace.beat_at[i];
        ref_count = i + 1;
      end
    end
  end
  check(ref_at >= 0 && ref_at + lead <= target, $sformatf(
        "%s: no reference beat %0d cycles ahead of offset %0d", what, lead, target));
  wait_state(0, 0, 50_000, {what, ": load start"}, seen);
  if (!seen || ref_at < 0) return;
  while (waited < 50_000) begin
    if (use_llr ? probe.llr_beat : probe.rec_beat) beats++;
    if (beats == ref_count) break;
    next_edge();
    waited++;
  end
  check(beats == ref_count, $sformatf("%s: reference beat %0d not seen", what, ref_count));
  note($sformatf("%s: reference beat %0d at offset %0d, traced at %0d", what, ref_count, waited,
                 ref_at));
  repeat (target - lead - ref_at) next_edge();
  timed_fire();
endtask

// Record read: an abort while the address is computed, while the header is awaited, and
// while the request is refused because both record IDs are retired

task test_abort_record_read();
  int k = 1088;
  int e = 2 * k;
  wk_top_packet pkt[5];
  wk_top_job victim;
  wk_top_job timed[2];
  wk_top_fault hold[2];
  wk_top_fault desc_hold;
  wk_top_job behind[3];
  wk_top_job after[3];
  longint unsigned refused_from[$];
  longint unsigned start;
  addr_t rec;
  bit seen;
  bit watching;
  bit refused;
  if (!probe_ok()) return;
  bus_setup(1, 0, 0, 1);
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;
  reg_write(RegWdogLimit, AbortWdog);
  foreach (pkt[i]) begin
    pkt[i] = new_packet(k);
    preset_record(pkt[i], RecValid, snr_fail(k, 3 * k + 12));
  end

  // Queue 1: a reset that acts while the record address is computed. The descriptor
  // response is held so that the reset is armed before the load starts. The load starts in
  // cycle S, the address takes S+3 to S+7, and the reset data in S acts there at S+6.
  victim = harq_job(1, pkt[0], 2, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
  desc_hold = hold_next_descriptor(1, 200);
  post(victim);
  service_stop();
  qreset_arm(1);
  queue_polled[1] = 1'b0;
  wait_state(0, 0, 5_000, "combining load start", seen);
  if (seen) begin
    timed_fire();
    start = cycle;
    expect_window(WinRecAddr, 1, 20, "record address window");
  end
  service_on = 1'b1;
  abort_reset_done(1, start, "record address window");
  check_record_kept(pkt[0], "record address window");
  post(harq_job(1, pkt[0], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));
  post(decode_job(0, 1088, 2 * 1088, 1, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 1));
  wait_done(100_000);

  // Queues 2 and 3: record headers held past the watchdog, which stops each job while its
  // header is awaited and leaves both record IDs retired until the responses come
  for (int i = 0; i < 2; i++) begin
    rec = sb_addr(pkt[1+i].pid);
    timed[i] = harq_job(2 + i, pkt[1+i], 2, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
    expect_record_fault(timed[i], StatusTimeout, PhaseRecordRead, 1'b0);
    hold[i] = add_fault(1'b0, rec, rec + SbHeaderBytes, 1, AxiRespOkay, 8 * AbortWdog);
    post(timed[i]);
    expect_window(WinRecHeader, 2 + i, 5_000, $sformatf("record header window %0d", i));
    while (pending[2+i].size() != 0 && cycle < hold[i].release_cycle) @(posedge vif.clk);
    check(record_cycle(2 + i, timed[i].index) != 0, $sformatf(
          "%s: TIMEOUT record written while its header is still held", timed[i].name()));
  end

  // Queue 1: the next record request is refused while both IDs are retired, and a reset
  // withdraws it without waiting for the held responses
  victim = harq_job(1, pkt[3], 2, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
  post(victim);
  wait_state(5, 0, 5_000, "record request refused", seen);
  start = cycle;
  if (seen) begin
    abort_qreset(1);
    expect_window(WinRecPending, 1, 8 * AbortWdog, "record request window");
  end
  abort_reset_done(1, start, "record request window");
  check(cycle < hold[0].release_cycle, $sformatf(
        "record request reset done at %0d, the first held header returns at %0d",
        cycle,
        hold[0].release_cycle
        ));
  check_record_kept(pkt[3], "record request window");

  // Combining jobs behind the retired IDs end in turn with TIMEOUT, each in its own window,
  // while a decode that reads no record runs beside them
  behind[0] = harq_job(1, pkt[3], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
  for (int i = 0; i < 2; i++) behind[1+i] = harq_job(2 + i, pkt[1+i], 1, e, 4, 1'b1, 1'b1, 1'b0,
                                                       snr_pass(k, e));
  foreach (behind[i]) expect_record_fault(behind[i], StatusTimeout, PhaseRecordRead, 1'b0);
  watching = 1'b1;
  fork
    begin
      bit was_refused = 1'b0;
      while (watching) begin
        @(negedge vif.clk);
        refused = probe.rd_state == 3'(ReadReqCode) && !probe.rec_req_ready;
        if (refused && !was_refused) refused_from.push_back(cycle);
        was_refused = refused;
      end
    end
  join_none
  foreach (behind[i]) post(behind[i]);
  post(decode_job(0, 256, 512, 2, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 2));
  wait_done(20 * AbortWdog);
  watching = 1'b0;
  check_behind(behind, refused_from, hold[0].release_cycle);
  foreach (behind[i]) check_record_kept(behind[i].packet, behind[i].name());

  // Once the held headers are in, the client takes requests again
  wait_released();
  for (int i = 0; i < 2; i++) check_bound(timed[i], hold[i].fire_cycle + AbortWdog);
  after[0] = harq_job(1, pkt[3], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
  for (int i = 0; i < 2; i++) after[1+i] = harq_job(2 + i, pkt[1+i], 1, e, 4, 1'b1, 1'b1, 1'b0,
                                                      snr_pass(k, e));
  foreach (after[i]) begin
    check(after[i].status == StatusOk, $sformatf("%s decodes in the model", after[i].name()));
    post(after[i]);
  end
  post(decode_job(0, 256, 512, 2, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 3));
  wait_done(200_000);
endtask

// Jobs behind a refused record request: one TIMEOUT per refusal, a window or more apart, each
// within the fault bound of its own window's end, and every window over before the first held
// header returns. Refusals and records are paired in time order.
function void check_behind(wk_top_job behind[3], longint unsigned refused_from[$],
                           longint unsigned returned);
  longint unsigned written[$];
  foreach (behind[i]) written.push_back(record_cycle(behind[i].queue, behind[i].index));
  written.sort();
  check(written[0] != 0, "every combining job behind the retired IDs has a record");
  check(refused_from.size() == $size(behind), $sformatf(
        "%0d refused record requests for %0d combining jobs", refused_from.size(), $size(behind)));
  if (written[0] == 0 || refused_from.size() != $size(behind)) return;
  foreach (written[i]) begin
    longint unsigned window_end = refused_from[i] + AbortWdog;
    note($sformatf("TIMEOUT %0d: window from %0d, record written at %0d", i, refused_from[i],
                   written[i]));
    check(written[i] >= window_end && written[i] <= window_end + FaultBound, $sformatf(
          "TIMEOUT %0d: refused from %0d, window ends at %0d, record written at %0d",
          i,
          refused_from[i],
          window_end,
          written[i]
          ));
    check(window_end < returned, $sformatf(
          "TIMEOUT %0d: window ends at %0d, after the first held header returned at %0d",
          i,
          window_end,
          returned
          ));
    if (i > 0) begin
      check(written[i] >= written[i-1] + AbortWdog, $sformatf(
            "TIMEOUT %0d written at %0d, less than a window after the one before at %0d",
            i,
            written[i],
            written[i-1]
            ));
      check(refused_from[i] >= refused_from[i-1] + AbortWdog, $sformatf(
            "refusal %0d from %0d, inside the window of the one before from %0d",
            i,
            refused_from[i],
            refused_from[i-1]
            ));
    end
  end
endfunction

// Rate recovery's wait for the CRC-32 verdict and the record read's last CRC cycles, each
// hit by a reset timed from a traced twin load with the same sizes

task test_abort_rr_verdict();
  int k = 1088;
  int e = 2 * k;
  wk_top_packet pkt[4];
  wk_top_job twin;
  wk_abort_trace trace;
  wk_top_fault desc_hold;
  longint unsigned start;
  int target;
  if (!probe_ok()) return;
  bus_setup(1, 0, 0, 1);
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;
  foreach (pkt[i]) begin
    pkt[i] = new_packet(k);
    preset_record(pkt[i], RecValid, snr_fail(k, 3 * k + 12));
  end

  // The twin runs alone and is checked like any job
  twin = harq_job(1, pkt[0], 0, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
  desc_hold = hold_next_descriptor(1, 200);
  post(twin);
  trace_load(50_000, trace);
  wait_done(100_000);
  check(trace.finish_first >= 0 && trace.check_first >= 0, "twin load passes both windows");

  // Rate recovery in its verdict wait: abort_seen lands five cycles after the data
  target = (trace.check_first + trace.check_last) / 2;
  desc_hold = hold_next_descriptor(1, 200);
  post(harq_job(1, pkt[1], 0, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));
  service_stop();
  qreset_arm(1);
  queue_polled[1] = 1'b0;
  fire_in_load(1, trace, 1'b0, target, ResetLag + 2, "verdict window");
  start = cycle;
  expect_window(WinRrVerdict, 1, 20, "verdict window");
  service_on = 1'b1;
  abort_reset_done(1, start, "verdict window");
  check_record_kept(pkt[1], "verdict window");

  // Record read after its last beat: the request to stop reaches it six cycles after the data
  target = (trace.finish_first + trace.finish_last) / 2;
  desc_hold = hold_next_descriptor(1, 200);
  post(harq_job(1, pkt[2], 0, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));
  service_stop();
  qreset_arm(1);
  queue_polled[1] = 1'b0;
  fire_in_load(1, trace, 1'b0, target, ResetLag + 3, "record finish window");
  start = cycle;
  expect_window(WinRecFinish, 1, 20, "record finish window");
  service_on = 1'b1;
  abort_reset_done(1, start, "record finish window");
  check_record_kept(pkt[2], "record finish window");

  // The next jobs of both processes, and another queue beside them
  post(harq_job(1, pkt[1], 2, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));
  post(harq_job(1, pkt[2], 3, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));
  post(harq_job(2, pkt[3], 1, e, 4, 1'b1, 1'b1, 1'b1, snr_pass(k, e)));
  wait_done(200_000);
endtask

// Write-back: an abort that meets the read-out handshake and the request, and one that
// withdraws a read-out offer while rate recovery loads another job

task test_abort_writeback();
  int k = 256;
  int e = 2 * k;
  wk_top_packet pkt[2];
  wk_top_job writer;
  wk_top_job long_job;
  logic [7:0] kept[];
  longint unsigned start;
  bit seen;
  if (!probe_ok()) return;
  bus_setup(1, 0, 0, 1);
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;
  foreach (pkt[i]) begin
    pkt[i] = new_packet(k);
    preset_record(pkt[i], RecValid, snr_fail(k, 3 * k + 12));
  end

  // Queue 1: the write-back starts in cycle S, its address is ready in S+5 and the read-out
  // is offered and taken in S+6. The reset data in S+2 raises the request in S+5, and the
  // scheduler's abort meets the handshake in S+6.
  kept = pkt[0].record;
  writer = harq_job(1, pkt[0], 0, e, 4, 1'b0, 1'b0, 1'b1, snr_fail(k, e));
  check(writer.rec_written, "write-back job fails its decode in the model");
  post(writer);
  service_stop();
  qreset_arm(1);
  queue_polled[1] = 1'b0;
  wait_state(1, 0, 50_000, "write-back start", seen);
  if (seen) begin
    repeat (2) next_edge();
    timed_fire();
    start = cycle;
    expect_window(WinWbHandshake, 1, 20, "read-out handshake window");
    check(window_state(WinWbRequest, 1), "payload request taken in the cycle the abort acts");
  end
  service_on = 1'b1;
  abort_reset_done(1, start, "read-out handshake window");
  check_record_after_writeback(pkt[0], kept, "read-out handshake window");

  // Queue 2 writes back while queue 3 loads a long burst, so the read-out offer waits
  kept = pkt[1].record;
  writer = harq_job(2, pkt[1], 0, e, 4, 1'b0, 1'b0, 1'b1, snr_fail(k, e));
  check(writer.rec_written, "second write-back job fails its decode in the model");
  long_job = decode_job(3, 6144, 3 * 6144 + 12, 0, 4, 1'b0, ChanAwgn, snr_for(6144, 18444, 2.0), 3);
  post(writer);
  post(long_job);
  wait_state(2, 0, 100_000, "read-out offer waiting", seen);
  start = cycle;
  if (seen) begin
    abort_qreset(2);
    expect_window(WinWbWithdraw, 2, 2_000, "read-out offer window");
    next_edge();
    check(probe.wb_state == 4'(WbAbortCode) && !probe.wb_ro_accepted && !probe.wb_ro_valid,
          "write-back stops with its read-out never accepted");
  end
  abort_reset_done(2, start, "read-out offer window");
  check_record_after_writeback(pkt[1], kept, "read-out offer window");

  // The next job of each process combines with what memory holds
  post(harq_job(1, pkt[0], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));
  post(harq_job(2, pkt[1], 2, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));
  post(decode_job(0, 1088, 2 * 1088, 3, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 4));
  wait_done(200_000);
endtask

// Scheduler: a reset of a job that is loaded and waits for the decoder, before it is offered

task test_abort_sched();
  wk_top_job twin;
  wk_abort_trace trace;
  wk_top_fault desc_hold;
  longint unsigned start;
  if (!probe_ok()) return;
  bus_setup(1, 0, 0, 1);
  block_enable();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;

  // The twin gives the cycles from the last LLR beat to the end of the load. The load
  // reports done the cycle after StDone and the job is CtxReady from the next one, where a
  // reset request rising in either of them frees the job before the decoder is offered it.
  twin = decode_job(1, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 1);
  desc_hold = hold_next_descriptor(1, 200);
  post(twin);
  trace_load(50_000, trace);
  wait_done(100_000);
  check(trace.done_at > trace.llr_last + ResetLag + 2, "twin load ends after its last LLR beat");

  desc_hold = hold_next_descriptor(1, 200);
  post(decode_job(1, 1088, 2 * 1088, 0, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 2));
  service_stop();
  qreset_arm(1);
  queue_polled[1] = 1'b0;
  fire_in_load(1, trace, 1'b1, trace.done_at + 2, ResetLag, "loaded job window");
  start = cycle;
  expect_window(WinSchedReady, 1, 20, "loaded job window");
  service_on = 1'b1;
  abort_reset_done(1, start, "loaded job window");

  // The queue runs again beside another queue
  post(decode_job(1, 1088, 2 * 1088, 2, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 3));
  post(decode_job(0, 256, 512, 1, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 4));
  wait_done(100_000);
endtask

// Record write: the write-back's watchdog expires while the same job's decoded output still
// drains. The first payload burst of the record is held past the watchdog, and the bursts
// after it wait behind it on their ID. The output's B responses are paced under the window,
// so the output drains slowly and its own watchdog never expires.

task test_abort_sched_drain();
  int k = 6144;
  int e = 2 * k;
  int pace = 3 * AbortWdog / 4;
  wk_top_packet pkt[2];
  wk_top_job victim;
  wk_top_job next_job;
  wk_top_fault hold;
  longint unsigned expired = 0;
  longint unsigned written;
  longint unsigned drained;
  longint unsigned reread = 0;
  logic [31:0] value;
  addr_t rec;
  int waited = 0;
  if (!probe_ok()) return;
  bus_setup(1, 0, 0, 1);
  block_enable();
  sb_setup();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;
  reg_write(RegWdogLimit, AbortWdog);
  pkt[0] = new_packet(k);
  preset_record(pkt[0], RecValid, snr_fail(k, 3 * k + 12));
  pkt[1] = new_packet(1088);
  preset_record(pkt[1], RecValid, snr_fail(1088, 3 * 1088 + 12));

  // Queue 1: the write-back job, and the next job of its process behind it. Some payload has
  // landed when the write-back stops, so the next job refuses the record and decodes alone.
  rec = sb_addr(pkt[0].pid);
  victim = harq_job(1, pkt[0], 2, e, 2, 1'b0, 1'b1, 1'b1, snr_fail(k, e));
  check(victim.rec_written, "draining write-back job fails its decode in the model");
  expect_record_fault(victim, StatusTimeout, PhaseRecordWrite, 1'b1);
  victim.flags[FlagWritesPending] = 1'b1;
  victim.flag_mask[FlagWritesPending] = 1'b1;
  expect_torn(pkt[0]);
  hold = add_fault(1'b1, rec + SbHeaderBytes, rec + addr_t'(record_bytes(k)), 1, AxiRespOkay,
                   4 * AbortWdog);
  void'(add_fault(1'b1, victim.out_addr, victim.out_addr + addr_t'(victim.out_bytes), -1,
                  AxiRespOkay, pace));
  post(victim);
  next_job = harq_job(1, pkt[0], 1, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e));
  post(next_job);

  // Other queues run beside it
  post(decode_job(0, 1088, 2 * 1088, 1, 4, 1'b1, ChanAwgn, snr_for(1088, 2176, 2.0), 1));
  post(harq_job(2, pkt[1], 1, 2 * 1088, 4, 1'b1, 1'b1, 1'b0, snr_pass(1088, 2 * 1088)));
  post(decode_job(3, 512, 1024, 0, 4, 1'b1, ChanAwgn, snr_for(512, 1024, 2.0), 2));

  // The expiry must find the job still in its output phase, with no result on the way
  while (!probe.wb_wdog_hit && waited < 100_000) begin
    next_edge();
    waited++;
  end
  check(probe.wb_wdog_hit, "record write watchdog never expired");
  if (probe.wb_wdog_hit) begin
    expired = cycle;
    check(probe.wb_ctx_state == 4'(CtxOutputCode) && !probe.ctx_abort_dec[probe.wb_ctx] &&
              !(probe.dec_result_valid && probe.dec_result_ctx == probe.wb_ctx),
          $sformatf("record write timeout at %0d outside the output phase (context state %0d)",
                    cycle, probe.wb_ctx_state));
    check(probe.out_busy && probe.out_pending,
          "decoded output has writes in flight when the record write times out");
    check(hold.fired && cycle < hold.release_cycle,
          "record write timeout before the held response is released");
    note($sformatf("record write timeout met the output phase at %0d", cycle));
  end

  // The TIMEOUT record goes out while the held responses are still outstanding
  while (record_cycle(1, victim.index) == 0 && cycle < expired + FaultBound) @(posedge vif.clk);
  written = record_cycle(1, victim.index);
  check(written != 0 && written < hold.release_cycle, $sformatf(
        "TIMEOUT record at %0d, held record response released at %0d", written, hold.release_cycle));
  reg_read(RegWrDrain, value);
  if (cycle < hold.release_cycle) begin
    check(value[3:0] != 0, $sformatf("WR_DRAIN reads %0d while record responses are held",
                                     value[3:0]));
  end
  wait_bits(RegWrDrain, 32'hF, 32'h0, 16 * AbortWdog, "WR_DRAIN back to 0", drained);
  check(drained >= hold.release_cycle, $sformatf(
        "WR_DRAIN read 0 at %0d, before the held response at %0d", drained, hold.release_cycle));
  wait_done(200_000);
  wait_released();
  check_bound(victim, expired);

  // The next job of the process reads the record only after the stopped write-back's
  // responses, and memory holds a record that fails its CRC-32
  foreach (ar_events[i]) begin
    if (reread == 0 && ar_events[i].cycle > expired &&
        burst_touches(ar_events[i].addr, ar_events[i].len, rec, rec + addr_t'(record_bytes(k))))
      reread = ar_events[i].cycle;
  end
  check(reread != 0 && reread >= hold.release_cycle, $sformatf(
        "next job read the record at %0d, held response released at %0d", reread,
        hold.release_cycle));
  check(record_state(pkt[0]) == wk_model_dpi_pkg::RecordCrc,
        "record cut by the write timeout fails its CRC-32 in memory");

  // The queue and process run again beside the other queues
  pkt[0].record.delete();
  post(harq_job(1, pkt[0], 3, e, 4, 1'b1, 1'b1, 1'b0, snr_pass(k, e)));
  post(decode_job(0, 256, 512, 2, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 3));
  post(harq_job(2, pkt[1], 2, 2 * 1088, 4, 1'b1, 1'b1, 1'b0, snr_pass(1088, 2 * 1088)));
  wait_done(200_000);
endtask

// Descriptor fetch: a reset while the request waits for a free ID (the fetch abort), and
// resets that reach the field checks and the table lookup

task test_abort_fetch();
  wk_top_job lost[2];
  wk_top_fault hold[2];
  wk_top_fault desc_hold;
  longint unsigned start;
  int wdog = 200;
  bit seen;
  if (!probe_ok()) return;
  bus_setup(1, 0, 0, 1);
  block_enable();
  for (int q = 0; q < NumQueues; q++) queue_setup(q, 8);
  service_on = 1'b1;
  reg_write(RegWdogLimit, wdog);

  // Queue 0: two descriptor responses held past the watchdog retire both descriptor IDs
  for (int i = 0; i < 2; i++) begin
    lost[i] = abort_lost_job(0);
    hold[i] = hold_next_descriptor(0, 12 * wdog);
    post(lost[i]);
    while (pending[0].size() != 0 && cycle < 100_000) @(posedge vif.clk);
  end

  // Queue 2: its fetch waits for an ID, and the reset acts there
  post(decode_job(2, 256, 512, 0, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 1));
  wait_state(3, 2, 5_000, "descriptor request held", seen);
  start = cycle;
  if (seen) begin
    abort_qreset(2);
    expect_window(WinFetchRequest, 2, 2_000, "descriptor request window");
    while (probe.fetch_state == 4'(FRequestCode) && cycle < hold[0].release_cycle + 1_000)
      next_edge();
    check(probe.fetch_state == 4'(FAbortCode), $sformatf(
          "descriptor request window: fetch leaves the request for state %0d, expected FAbort",
          probe.fetch_state));
  end
  abort_reset_done(2, start, "descriptor request window");
  wait_released();
  foreach (lost[i]) check_bound(lost[i], hold[i].fire_cycle + wdog);
  reg_write(RegWdogLimit, WdogLimitReset);

  // Queue 3: resets whose data goes in at the first descriptor beat and two cycles later
  for (int i = 0; i < 2; i++) begin
    desc_hold = hold_next_descriptor(3, 100);
    post(decode_job(3, 256, 512, 1, 4, 1'b1, ChanAwgn, snr_for(256, 512, 2.0), 5 + i));
    service_stop();
    qreset_arm(3);
    queue_polled[3] = 1'b0;
    wait_state(4, 3, 5_000, "first descriptor beat", seen);
    if (seen) begin
      repeat (2 * i) next_edge();
      timed_fire();
      start = cycle;
      expect_window(i == 0 ? WinFetchSelect : WinFetchWait, 3, 5, i == 0 ?
                    "descriptor check window" : "table lookup window");
    end
    service_on = 1'b1;
    abort_reset_done(3, start, "descriptor fetch window");
  end

  // Every queue runs again
  for (int q = 0; q < NumQueues; q++) begin
    post(decode_job(q, 320, 640, q, 4, 1'b1, ChanAwgn, snr_for(320, 640, 2.0), 10 + q));
  end
  wait_done(100_000);
endtask
