// Aborts of a read-out after its walk, included in tb_sb

// The specification bounds what a stopped read-out adds to the jobs behind it by its window
// and the few cycles of its ending (interface specification, AXI IDs and held responses). We
// hold the ending to this many cycles from the abort pulse to done.
localparam int AbortEndBound = 8;

// Soft output and record of one aborted read-out
typedef struct {
  int released_at;
  int aborted_at;
  int done_after;
  bit walk_over;
  bit record_over;
  bit soft_retired;
  bit record_retired;
  bit issued;
  bit pending_at_done;
  bit soft_busy_at_done;
} abort_result_s;

// Starts the read-out with the soft output's responses held, waits until the walk has ended
// and the soft-output client holds the whole output, then gives the abort after the given
// cycles and times done
task automatic abort_after_walk(input job_s job, input bit buf_sel, input int delay,
                                output abort_result_s result);
  int start_cycle;
  int rec_requests;
  result = '{released_at: -1, aborted_at: -1, done_after: -1, default: 1'b0};
  rec_requests = u_wr_dma.requests;
  u_soft_dma.hold_responses = 1'b1;
  start_wb(job, buf_sel);
  start_cycle = cycle;

  // Walk over and, with a record, its header answered
  while (!wb.done && cycle - start_cycle < 20_000) begin
    @(posedge clk);
    if (wb.released) result.released_at = cycle - start_cycle;
    if (result.released_at >= 0 && soft_wr.busy && u_soft_dma.left == 0 &&
        (!job.record || (u_wr_dma.requests == rec_requests + 2 && !rec_wr.busy)))
      break;
  end
  result.walk_over = result.released_at >= 0 && u_soft_dma.left == 0 && sb.so_pending;
  result.record_over = job.record && u_wr_dma.requests == rec_requests + 2 && !rec_wr.busy;

  repeat (delay) @(posedge clk);
  wb.abort <= 1'b1;
  result.aborted_at = cycle - start_cycle;
  @(posedge clk);
  wb.abort <= 1'b0;
  for (int n = 1; n <= 200 && result.done_after < 0; n++) begin
    @(posedge clk);
    if (wb.done) begin
      result.done_after = n;
      result.issued = wb.issued;
      result.pending_at_done = sb.so_pending;
      result.soft_busy_at_done = soft_wr.busy;
    end
  end
  result.soft_retired = soft_wr.abandoned;
  result.record_retired = rec_wr.abandoned;

  // A read-out still waiting for memory ends once the responses go
  u_soft_dma.hold_responses = 1'b0;
  while (!wb.done && result.done_after < 0 && cycle - start_cycle < 40_000) @(posedge clk);
  repeat (4) @(posedge clk);
  while (soft_wr.abandoned || rec_wr.abandoned) @(posedge clk);
endtask

function automatic void check_abort_end(input string name, input abort_result_s result);
  $display("%s: released at %0d, aborted at %0d, done %0d cycles after the abort", name,
           result.released_at, result.aborted_at, result.done_after);
  check(result.walk_over, $sformatf(
        "%s: walk over and the whole soft output with the client before the abort", name));
  check(result.done_after >= 1 && result.done_after <= AbortEndBound, $sformatf(
        "%s: done %0d cycles after the abort, bound %0d", name, result.done_after,
        AbortEndBound));
  check(result.soft_retired && !result.soft_busy_at_done && !result.pending_at_done, $sformatf(
        "%s: soft-output ID retired %0d, client busy at done %0d, pending at done %0d", name,
        result.soft_retired, result.soft_busy_at_done, result.pending_at_done));
endfunction

task automatic abort_after_walk_tests();
  load_result_s load_result;
  abort_result_s result;
  job_s job;
  int cycles;
  int delays[$] = '{0, 1, 20, 150};
  int errors;
  int len;

  // Export alone at K=256, E=600: five bursts, all with the client when the walk ends
  foreach (delays[n]) begin
    string name;
    name = $sformatf("export-only read-out aborted %0d cycles after its walk", delays[n]);
    job = make_job(256, 600, 0, 140, 1'b0);
    load_and_check(job, 1'b0, name, load_result);
    make_export(job, 1'b0);
    job.record = 1'b0;
    job.export_soft = 1'b1;
    prepare_soft(job);
    abort_after_walk(job, 1'b0, delays[n], result);
    check_abort_end(name, result);
    check(!result.issued && !result.record_retired, $sformatf(
          "%s: issued %0d, record ID retired %0d", name, result.issued, result.record_retired));
    export_and_check(job, 1'b0, {name, ", next read-out"}, cycles);
  end

  // Export with the write-back: the record part ends whole before the abort and stays so,
  // and its ID is not retired, so the scheduler holds no process for it
  job = make_job(256, 600, 0, 141, 1'b0);
  load_and_check(job, 1'b1, "shared read-out aborted after its record part", load_result);
  make_export(job, 1'b1);
  job.export_soft = 1'b1;
  job.record = 1'b1;
  prepare_soft(job);
  len = SbHeaderBytes + ncb_of(job.k, job.code);
  wk_dpi_record_build_code(int'(job.code), job.pid, job.ndi, job.k, job.seq, cb, record);
  abort_after_walk(job, 1'b1, 20, result);
  check_abort_end("shared read-out aborted after its record part", result);
  get_record(job.pid, len);
  errors = 0;
  for (int n = 0; n < len; n++) if (seen[n] != record[n]) errors++;
  check(result.record_over && result.issued && !result.record_retired && errors == 0, $sformatf(
        "shared read-out aborted after its record part: over %0d, issued %0d, %s, %0d wrong bytes",
        result.record_over, result.issued,
        result.record_retired ? "record ID retired" : "record ID not retired", errors));
  job.combine = 1'b1;
  job.rv = 2;
  load_and_check(job, 1'b0, "next job after a shared read-out aborted after its record part",
                 load_result);
  check(!load_result.discarded, "record of a read-out aborted after its record part accepted");
endtask
