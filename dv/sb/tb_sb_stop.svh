// Stops of a read-out by the scheduler (wb.stop), included in tb_sb

typedef enum {
  StopNever,
  StopAtCycle,
  StopRefused,
  StopMidWalk,
  StopMidSoft,
  StopAfterPayload,
  StopHeaderOffered,
  StopHeaderTaken,
  StopSoftOnly
} stop_place_e;

typedef struct {
  int start_at;
  int stop_at;
  int done_at;
  status_e status;
  phase_e phase;
  bit issued;
  bit offered;
  bit ro_offered;
  bit ro_taken;
  bit released;
  bit payload_whole;
  int payload_whole_at;
  bit whole_at_stop;
  bit offered_at_stop;
  bit header_at_stop;
  bit rec_busy_at_stop;
  bit header_offered;
  bit header_taken;
  int outstanding_at_stop;
  int rec_left_at_done;
  int soft_left_at_done;
  int rec_bursts_at_done;
  int soft_bursts_at_done;
  int aborts;
  int retired;
  int so_error_at;
  int rb_error_at;
  int rec_error_at;
} stop_result_s;

// Observations of the read-out that runs, taken at the falling edge so that every model
// has moved. A handshake seen here is taken at the next rising edge, so the stop is looked
// at first: a last payload beat taken in the cycle of the stop does not count as whole.
bit stop_watch = 1'b0;
bit stop_header_req;
int stop_rec_left;
int stop_soft_left;
int stop_rec_base;
int stop_soft_base;
stop_result_s stop_seen;

always @(negedge clk) begin
  if (stop_watch) begin
    if (wb.stop && stop_seen.stop_at < 0) begin
      stop_seen.stop_at = cycle;
      stop_seen.whole_at_stop = stop_seen.payload_whole;
      stop_seen.offered_at_stop = stop_seen.offered;
      stop_seen.header_at_stop = stop_seen.header_taken;
      stop_seen.rec_busy_at_stop = rec_wr.busy;
      stop_seen.outstanding_at_stop = u_wr_dma.resp_time.size() + u_soft_dma.resp_time.size();
    end
    if (wb.done && stop_seen.done_at < 0) begin
      stop_seen.done_at = cycle;
      stop_seen.status = wb.done_status;
      stop_seen.phase = wb.done_phase;
      stop_seen.issued = wb.issued;
      // done rose at the last rising edge, from what the unit saw before it
      stop_seen.rec_left_at_done = stop_rec_left;
      stop_seen.soft_left_at_done = stop_soft_left;
      stop_seen.rec_bursts_at_done = u_wr_dma.bursts_total - stop_rec_base;
      stop_seen.soft_bursts_at_done = u_soft_dma.bursts_total - stop_soft_base;
    end
    stop_rec_left = u_wr_dma.resp_time.size();
    stop_soft_left = u_soft_dma.resp_time.size();

    if (rec_wr.req_valid) begin
      stop_seen.offered = 1'b1;
      if (rec_wr.req_len == XferLenWidth'(SbHeaderBytes)) stop_seen.header_offered = 1'b1;
    end
    if (rec_wr.req_valid && rec_wr.req_ready) begin
      stop_header_req = (rec_wr.req_len == XferLenWidth'(SbHeaderBytes));
      if (stop_header_req) stop_seen.header_taken = 1'b1;
    end
    if (rec_wr.dat_valid && rec_wr.dat_ready && rec_wr.dat_last && !stop_header_req &&
        !stop_seen.payload_whole) begin
      stop_seen.payload_whole = 1'b1;
      stop_seen.payload_whole_at = cycle;
    end
    if (sb.ro_valid) stop_seen.ro_offered = 1'b1;
    if (sb.ro_valid && sb.ro_ready) stop_seen.ro_taken = 1'b1;
    if (wb.released) stop_seen.released = 1'b1;
    if (rec_wr.abort || sb.so_abort) stop_seen.aborts++;
    if (rec_wr.abandoned || soft_wr.abandoned) stop_seen.retired++;
    if (sb.so_error && stop_seen.so_error_at < 0) stop_seen.so_error_at = cycle;
    if (sb.rb_error && stop_seen.rb_error_at < 0) stop_seen.rb_error_at = cycle;
    if (rec_wr.error && stop_seen.rec_error_at < 0) stop_seen.rec_error_at = cycle;
  end
end

function automatic bit stop_due(input job_s job, input stop_place_e place, input int delay,
                                input int start_cycle, inout int count);
  case (place)
    StopAtCycle: return cycle - start_cycle == delay;
    StopRefused: begin
      if (rec_wr.req_valid && !rec_wr.req_ready) count++;
      return count > delay;
    end
    StopMidWalk:
    return !stop_seen.payload_whole && u_wr_dma.bursts_total - stop_rec_base >= delay;
    StopMidSoft: return u_soft_dma.bursts_total - stop_soft_base >= delay && u_soft_dma.left > 0;
    StopAfterPayload: begin
      if (stop_seen.payload_whole) count++;
      return count > delay;
    end
    StopHeaderOffered: begin
      if (rec_wr.req_valid && !rec_wr.req_ready && stop_seen.header_offered) count++;
      return count > delay;
    end
    StopHeaderTaken: return stop_seen.header_taken;
    // Walk over, record part over and the whole soft output with the client
    StopSoftOnly:
    return stop_seen.released && u_soft_dma.left == 0 && soft_wr.busy &&
        (!job.record || (stop_seen.header_taken && !rec_wr.busy));
    default: return 1'b0;
  endcase
endfunction

// Old record: every byte marked, so that a header write and a whole payload both show
function automatic void mark_record(input job_s job);
  longint addr;
  addr = record_addr(job.pid);
  for (int n = 0; n < SbHeaderBytes + ncb_of(job.k, job.code); n++) mem[addr+n] = 8'hEE;
endfunction

// Starts a read-out, gives wb.stop at its place and holds the responses of both writers from
// the stop for hold cycles. refuse_header makes the client refuse the header request until
// hold cycles after the stop. The knobs of the memory models change at the falling edge,
// because a change at the rising edge races with the models' own processes.
task automatic stop_run(input job_s job, input bit buf_sel, input stop_place_e place,
                        input int delay, input int hold, input bit refuse_header,
                        output stop_result_s result);
  int start_cycle;
  int count;
  int guard;
  bit stopped;
  stop_seen = '{stop_at: -1, done_at: -1, payload_whole_at: -1, so_error_at: -1,
                rb_error_at: -1, rec_error_at: -1, status: StatusOk, phase: PhaseNone,
                default: 0};
  stop_header_req = 1'b0;
  stop_rec_base = u_wr_dma.bursts_total;
  stop_soft_base = u_soft_dma.bursts_total;
  mark_record(job);
  if (job.record) begin
    wk_dpi_record_build_code(int'(job.code), job.pid, job.ndi, job.k, job.seq, cb, record);
  end
  stop_watch = 1'b1;
  start_wb(job, buf_sel);
  start_cycle = cycle;
  stop_seen.start_at = cycle;
  count = 0;
  stopped = (place == StopNever);
  guard = 0;
  while (stop_seen.done_at < 0 && guard < 40_000) begin
    @(posedge clk);
    guard++;
    if (!stopped && stop_seen.done_at < 0 && stop_due(job, place, delay, start_cycle, count)) begin
      stopped = 1'b1;
      wb.stop <= 1'b1;
      @(posedge clk);
      wb.stop <= 1'b0;
      @(negedge clk);
      if (hold > 0) begin
        u_wr_dma.hold_responses = 1'b1;
        u_soft_dma.hold_responses = 1'b1;
        repeat (hold) @(negedge clk);
      end
      u_wr_dma.hold_responses = 1'b0;
      u_soft_dma.hold_responses = 1'b0;
      u_wr_dma.refuse = 1'b0;
    end else if (refuse_header && stop_seen.payload_whole && !stopped) begin
      @(negedge clk);
      u_wr_dma.refuse = 1'b1;
    end
  end
  repeat (20) @(posedge clk);
  stop_watch = 1'b0;
  u_wr_dma.refuse = 1'b0;
  result = stop_seen;
  // Nothing issued after done, and both clients idle
  if (u_wr_dma.bursts_total - stop_rec_base != result.rec_bursts_at_done ||
      u_soft_dma.bursts_total - stop_soft_base != result.soft_bursts_at_done || rec_wr.busy ||
      soft_wr.busy)
    result.rec_left_at_done = -1;
  if (place != StopNever && result.stop_at < 0) result.done_at = -1;
  while (rec_wr.abandoned || soft_wr.abandoned) @(posedge clk);
endtask

// Stored record against the model: whole, or with its old header
function automatic int record_wrong(input job_s job);
  int len;
  int errors;
  len = SbHeaderBytes + ncb_of(job.k, job.code);
  get_record(job.pid, len);
  errors = 0;
  for (int n = 0; n < len; n++) if (seen[n] != record[n]) errors++;
  return errors;
endfunction

function automatic bit header_kept(input job_s job);
  get_record(job.pid, SbHeaderBytes);
  for (int n = 0; n < SbHeaderBytes; n++) if (seen[n] != 8'hEE) return 1'b0;
  return 1'b1;
endfunction

// Checks that every stop shares: done once every burst of both writers is answered, no AXI
// ID retired, a header exactly when the payload was whole at the stop, and then the model's
// record
function automatic void check_stop(input string name, input job_s job,
                                   input stop_result_s result, input status_e want_status,
                                   input phase_e want_phase);
  bit want_header;
  int wrong;
  want_header = job.record && result.whole_at_stop;
  wrong = result.header_taken ? record_wrong(job) : 0;
  $display("%s: stop at %0d, done %0d later, %0d bursts out at the stop, %0d record and %0d soft bursts, payload whole %0d, header %0d",
           name, result.stop_at, result.done_at - result.stop_at, result.outstanding_at_stop,
           result.rec_bursts_at_done, result.soft_bursts_at_done, result.whole_at_stop,
           result.header_taken);
  check(result.stop_at >= 0 && result.done_at > result.stop_at && result.released, $sformatf(
        "%s: stop at %0d, done at %0d, released %0d", name, result.stop_at, result.done_at,
        result.released));
  check(result.rec_left_at_done == 0 && result.soft_left_at_done == 0, $sformatf(
        "%s: %0d record and %0d soft-output bursts without a response at done (-1: issued after done or client busy)",
        name, result.rec_left_at_done, result.soft_left_at_done));
  check(result.aborts == 0 && result.retired == 0, $sformatf(
        "%s: %0d client aborts, %0d cycles with a retired ID", name, result.aborts,
        result.retired));
  check(result.header_taken == want_header && (result.header_taken ? wrong == 0 :
        header_kept(job)), $sformatf(
        "%s: header written %0d, payload whole at the stop %0d, %0d wrong record bytes", name,
        result.header_taken, result.whole_at_stop, wrong));
  check(result.status == want_status && result.phase == want_phase, $sformatf(
        "%s: status %0d phase %0d, want %0d phase %0d", name, result.status, result.phase,
        want_status, want_phase));
endfunction

function automatic job_s stop_job(input int k, input int e, input int pid, input bit code,
                                  input bit record, input bit export_soft);
  job_s job;
  job = make_job(k, e, 0, pid, 1'b0);
  job.code = code;
  job.record = record;
  job.export_soft = export_soft;
  return job;
endfunction

task automatic stop_tests();
  load_result_s load_result;
  stop_result_s result;
  job_s job;
  string name;
  int hold;
  int span;
  int step;
  int sweep_address = 0;
  int sweep_walk = 0;
  int sweep_payload = 0;
  int sweep_header = 0;
  int sweep_soft = 0;

  hold = 300;

  // Before the record address is known: no request, no read-out
  job = stop_job(256, 600, 150, 1'b0, 1'b1, 1'b1);
  load_and_check(job, 1'b0, "stop before the address", load_result);
  make_export(job, 1'b0);
  prepare_soft(job);
  stop_run(job, 1'b0, StopAtCycle, 1, hold, 1'b0, result);
  check_stop("stop before the address", job, result, StatusOk, PhaseNone);
  check(!result.offered && !result.ro_offered && !result.issued && result.rec_bursts_at_done == 0
          && result.soft_bursts_at_done == 0, $sformatf(
        "stop before the address: request offered %0d, read-out offered %0d, issued %0d",
        result.offered, result.ro_offered, result.issued));

  // Record request refused by the client: withdrawn, nothing issued, no read-out
  u_wr_dma.refuse = 1'b1;
  stop_run(job, 1'b0, StopRefused, 30, hold, 1'b0, result);
  u_wr_dma.refuse = 1'b0;
  check_stop("stop of a refused request", job, result, StatusOk, PhaseNone);
  check(result.offered && !result.ro_offered && !result.issued && result.rec_bursts_at_done == 0,
        $sformatf("stop of a refused request: offered %0d, read-out offered %0d, issued %0d",
                  result.offered, result.ro_offered, result.issued));

  // Mid-walk with the record writes held from the start, record alone and shared
  job = stop_job(2112, 5000, 151, 1'b0, 1'b1, 1'b0);
  load_and_check(job, 1'b1, "stop mid-walk", load_result);
  u_wr_dma.hold_responses = 1'b1;
  stop_run(job, 1'b1, StopMidWalk, 5, hold, 1'b0, result);
  check_stop("record write-back stopped mid-walk", job, result, StatusOk, PhaseNone);
  check(result.outstanding_at_stop > 0 && result.done_at - result.stop_at > hold, $sformatf(
        "record write-back stopped mid-walk: %0d bursts held at the stop, done %0d cycles later",
        result.outstanding_at_stop, result.done_at - result.stop_at));

  job = stop_job(1088, 2000, 152, 1'b0, 1'b1, 1'b1);
  load_and_check(job, 1'b0, "stop of a shared read-out mid-walk", load_result);
  make_export(job, 1'b0);
  prepare_soft(job);
  u_wr_dma.hold_responses = 1'b1;
  u_soft_dma.hold_responses = 1'b1;
  stop_run(job, 1'b0, StopMidWalk, 3, hold, 1'b0, result);
  check_stop("shared read-out stopped mid-walk", job, result, StatusOk, PhaseNone);
  check(result.outstanding_at_stop > 0 && result.done_at - result.stop_at > hold, $sformatf(
        "shared read-out stopped mid-walk: %0d bursts held at the stop, done %0d cycles later",
        result.outstanding_at_stop, result.done_at - result.stop_at));

  // After the last payload beat, before its responses: the payload is finished and takes
  // its header, for both codes
  for (int code = 0; code < 2; code++) begin
    name = $sformatf("code %0d stopped after the last payload beat", code);
    job = stop_job(256, 600, 153 + code, 1'(code), 1'b1, 1'b1);
    load_and_check(job, 1'b1, name, load_result);
    make_export(job, 1'b1);
    prepare_soft(job);
    u_wr_dma.hold_responses = 1'b1;
    u_soft_dma.hold_responses = 1'b1;
    stop_run(job, 1'b1, StopAfterPayload, 2, hold, 1'b0, result);
    check_stop(name, job, result, StatusOk, PhaseNone);
    check(result.whole_at_stop && result.outstanding_at_stop > 0 &&
          result.done_at - result.stop_at > hold, $sformatf(
          "%s: payload whole %0d, %0d bursts held at the stop, done %0d cycles later", name,
          result.whole_at_stop, result.outstanding_at_stop, result.done_at - result.stop_at));
  end

  // During the header: offered and refused, then taken with its response held
  job = stop_job(256, 600, 155, 1'b0, 1'b1, 1'b1);
  load_and_check(job, 1'b0, "stop during the header", load_result);
  make_export(job, 1'b0);
  prepare_soft(job);
  stop_run(job, 1'b0, StopHeaderOffered, 10, hold, 1'b1, result);
  check_stop("stop while the header request is refused", job, result, StatusOk, PhaseNone);
  check(result.header_offered && result.whole_at_stop, $sformatf(
        "stop while the header request is refused: offered %0d, payload whole %0d",
        result.header_offered, result.whole_at_stop));
  stop_run(job, 1'b0, StopHeaderTaken, 0, hold, 1'b0, result);
  check_stop("stop with the header taken", job, result, StatusOk, PhaseNone);
  check(result.done_at - result.stop_at > hold, $sformatf(
        "stop with the header taken: done %0d cycles after the stop", result.done_at -
        result.stop_at));

  // Export alone, mid-walk with the soft output held, then with an error response on one
  // of the held bursts, which the read-out reports as its own (phase 10)
  job = stop_job(1088, 2000, 156, 1'b0, 1'b0, 1'b1);
  load_and_check(job, 1'b0, "export-only stop", load_result);
  make_export(job, 1'b0);
  prepare_soft(job);
  u_soft_dma.hold_responses = 1'b1;
  stop_run(job, 1'b0, StopMidSoft, 3, hold, 1'b0, result);
  check_stop("export-only read-out stopped mid-walk", job, result, StatusOk, PhaseNone);
  check(result.outstanding_at_stop > 0 && result.done_at - result.stop_at > hold &&
        !result.offered && !result.issued, $sformatf(
        "export-only read-out stopped mid-walk: %0d bursts held, done %0d cycles later, record request %0d",
        result.outstanding_at_stop, result.done_at - result.stop_at, result.offered));
  prepare_soft(job);
  u_soft_dma.hold_responses = 1'b1;
  u_soft_dma.error_request = u_soft_dma.requests;
  u_soft_dma.error_burst = 1;
  stop_run(job, 1'b0, StopMidSoft, 3, hold, 1'b0, result);
  u_soft_dma.error_request = -1;
  u_soft_dma.error_burst = 0;
  check_stop("export-only read-out stopped, then an error on a held burst", job, result,
             StatusDmaWriteError, PhaseSoftOutput);
  check(result.so_error_at > result.stop_at, $sformatf(
        "export-only read-out stopped, then an error on a held burst: error at %0d, stop at %0d",
        result.so_error_at, result.stop_at));

  // Only the soft output still waits: walk and record part over, soft responses held
  job = stop_job(256, 600, 157, 1'b0, 1'b1, 1'b1);
  load_and_check(job, 1'b0, "stop with the soft output held", load_result);
  make_export(job, 1'b0);
  prepare_soft(job);
  u_soft_dma.hold_responses = 1'b1;
  stop_run(job, 1'b0, StopSoftOnly, 0, hold, 1'b0, result);
  check_stop("shared read-out stopped with only its soft output held", job, result, StatusOk,
             PhaseNone);
  check(result.header_taken && result.outstanding_at_stop > 0 &&
        result.done_at - result.stop_at > hold, $sformatf(
        "shared read-out stopped with only its soft output held: %0d bursts held, done %0d cycles later",
        result.outstanding_at_stop, result.done_at - result.stop_at));
  job.record = 1'b0;
  prepare_soft(job);
  u_soft_dma.hold_responses = 1'b1;
  stop_run(job, 1'b0, StopSoftOnly, 0, hold, 1'b0, result);
  check_stop("export-only read-out stopped with its soft output held", job, result, StatusOk,
             PhaseNone);
  check(result.outstanding_at_stop > 0 && result.done_at - result.stop_at > hold, $sformatf(
        "export-only read-out stopped with its soft output held: %0d bursts held, done %0d cycles later",
        result.outstanding_at_stop, result.done_at - result.stop_at));

  // Stops over the whole of a short shared read-out, in every cycle of its start and then in
  // steps that give some 300 more. The soft output is held from the start, so that every
  // cycle up to its end can take the stop, and both writers are held for a while after it.
  job = stop_job(256, 600, 158, 1'b0, 1'b1, 1'b1);
  load_and_check(job, 1'b1, "stop sweep", load_result);
  make_export(job, 1'b1);
  prepare_soft(job);
  stop_run(job, 1'b1, StopNever, 0, 0, 1'b0, result);
  span = result.done_at - result.start_at + 100;
  step = (span + 299) / 300;
  $display("stop sweep: the read-out alone takes %0d cycles, stops up to %0d in steps of %0d",
           span - 100, span, step);
  for (int at = 1; at <= span; at += (at < 40) ? 1 : step) begin
    prepare_soft(job);
    u_soft_dma.hold_responses = 1'b1;
    stop_run(job, 1'b1, StopAtCycle, at, 60, 1'b0, result);
    check_stop($sformatf("shared read-out stopped %0d cycles after its start", at), job, result,
               StatusOk, PhaseNone);
    if (!result.offered_at_stop) sweep_address++;
    else if (!result.whole_at_stop) sweep_walk++;
    else if (!result.header_at_stop) sweep_payload++;
    else if (result.rec_busy_at_stop) sweep_header++;
    else sweep_soft++;
  end
  $display("stop sweep: %0d before the record request, %0d before the last payload beat, %0d before the header, %0d during the header, %0d with only the soft output left",
           sweep_address, sweep_walk, sweep_payload, sweep_header, sweep_soft);
  check(sweep_address > 0 && sweep_walk > 0 && sweep_payload > 0 && sweep_header > 0 &&
        sweep_soft > 0, "stop sweep reaches every place of a shared read-out");

  // Error response on the last soft-output burst, answered after the last payload beat:
  // the payload takes its header and the read-out ends in phase 10
  job = stop_job(256, 600, 160, 1'b0, 1'b1, 1'b1);
  load_and_check(job, 1'b0, "late soft-output error", load_result);
  make_export(job, 1'b0);
  prepare_soft(job);
  u_soft_dma.latency = 400;
  u_soft_dma.error_request = u_soft_dma.requests;
  u_soft_dma.error_burst = 4;
  stop_run(job, 1'b0, StopNever, 0, 0, 1'b0, result);
  u_soft_dma.latency = 40;
  u_soft_dma.error_request = -1;
  u_soft_dma.error_burst = 0;
  result.stop_at = result.so_error_at;
  result.whole_at_stop = result.payload_whole && result.payload_whole_at < result.so_error_at;
  check_stop("error on the last soft-output burst after the payload", job, result,
             StatusDmaWriteError, PhaseSoftOutput);
  check(result.so_error_at > result.payload_whole_at && result.payload_whole_at >= 0, $sformatf(
        "error on the last soft-output burst after the payload: payload whole at %0d, error at %0d",
        result.payload_whole_at, result.so_error_at));

  // Error response on the last record payload burst, answered after the last payload beat:
  // an error of the record write never leads to a header
  u_wr_dma.latency = 300;
  u_wr_dma.error_request = u_wr_dma.requests;
  u_wr_dma.error_burst = 6;
  prepare_soft(job);
  stop_run(job, 1'b0, StopNever, 0, 0, 1'b0, result);
  u_wr_dma.latency = 40;
  u_wr_dma.error_request = -1;
  u_wr_dma.error_burst = 0;
  result.stop_at = result.rec_error_at;
  result.whole_at_stop = 1'b0;
  check_stop("error on the last record payload burst", job, result, StatusDmaWriteError,
             PhaseRecordWrite);
  check(result.rec_error_at > result.payload_whole_at && result.payload_whole_at >= 0, $sformatf(
        "error on the last record payload burst: payload whole at %0d, error at %0d",
        result.payload_whole_at, result.rec_error_at));

  // Error on the last beat of the burst's re-read of a combining export. The walk needs
  // every byte of the burst, so the error comes before the last payload beat here and the
  // header is left out. The order seen is printed.
  job = stop_job(256, 600, 161, 1'b0, 1'b1, 1'b1);
  job.combine = 1'b1;
  load_and_check(job, 1'b1, "burst read error on the last beat", load_result);
  make_export(job, 1'b1);
  prepare_soft(job);
  u_llr_dma.error_beat = (job.e + BeatBytes - 1) / BeatBytes - 1;
  stop_run(job, 1'b1, StopNever, 0, 0, 1'b0, result);
  u_llr_dma.error_beat = -1;
  result.stop_at = result.rb_error_at;
  result.whole_at_stop = result.payload_whole && result.payload_whole_at < result.rb_error_at;
  $display("burst read error on the last beat: error at %0d, payload whole at %0d",
           result.rb_error_at, result.payload_whole_at);
  check_stop("burst read error on the last beat", job, result, StatusDmaReadError,
             PhaseLlrRead);
endtask
