// Soft-output export tests of tb_sb, included in the module. The expected bytes follow the
// formula of the interface specification (Soft-output export), from the bench's own burst,
// the model's combined buffer and the export area that the bench fills.

byte xcb[NcbMax];
byte soft_want[NcbMax];
longint last_soft_addr;

function automatic int sat31(input int value);
  return (value > 31) ? 31 : (value < -31) ? -31 : value;
endfunction

// Export area of a buffer: a code extrinsic at every position but the tail
task automatic make_export(input job_s job, input bit buf_sel, input int fixed = 99);
  int seg_len;
  seg_len = job.k / NumSiso;
  for (int p = 0; p < NcbMax; p++) begin
    xcb[p] = (fixed != 99) ? byte'(fixed) : byte'($urandom_range(62) - 31);
  end
  for (int s = 0; s < 3; s++)
  for (int o = 0; o < seg_len; o++)
  for (int d = 0; d < NumSiso; d++) begin
    xmem[buf_sel][s][o][d] = LlrWidth'(wk_dpi_stream_llr_code(int'(job.code), job.k, xcb, s,
                                                               d * seg_len + o));
  end
endtask

function automatic void expect_soft(input job_s job);
  int ncb;
  int k0;
  ncb = ncb_of(job.k, job.code);
  k0  = job.rv * (ncb / 4);
  for (int j = 0; j < job.e; j++) begin
    int p;
    p = (k0 + j) % ncb;
    if (!job.code && p >= 3 * job.k) soft_want[j] = 0;
    else if (job.combine)
      soft_want[j] = byte'(sat31(int'(xcb[p]) + int'(cb[p]) - sat31(int'(burst[j]))));
    else soft_want[j] = xcb[p];
  end
endfunction

function automatic longint pick_soft_addr();
  return 64'h0000_8000_0000 + (longint'($urandom_range(1023)) << 16) +
      longint'($urandom_range(4095));
endfunction

// Soft bytes in memory against the expectation, and the bytes either side untouched
function automatic int soft_errors(input job_s job);
  int errors;
  errors = 0;
  for (int j = 0; j < job.e; j++) begin
    if (mem_read(job.soft_addr + j) != 8'(soft_want[j])) begin
      if (errors < 4)
        $display("  soft byte %0d got %0d want %0d", j, $signed(mem_read(job.soft_addr + j)),
                 soft_want[j]);
      errors++;
    end
  end
  if (mem_read(job.soft_addr - 1) != 8'hA5 || mem_read(job.soft_addr + job.e) != 8'hA5) begin
    $display("  soft output written outside its E bytes");
    errors++;
  end
  return errors;
endfunction

task automatic prepare_soft(inout job_s job);
  job.soft_addr = pick_soft_addr();
  last_soft_addr = job.soft_addr;
  job.in_addr = last_in_addr;
  for (int n = -1; n <= job.e; n++) mem[job.soft_addr+n] = 8'hA5;
  expect_soft(job);
endtask

// A read-out of the buffer that was loaded last, checked for its soft output and record
task automatic export_and_check(input job_s job, input bit buf_sel, input string name,
                                output int cycles);
  status_e status;
  int released_at;
  int errors;
  int rec_errors;
  int rec_requests;
  int len;
  prepare_soft(job);
  len = SbHeaderBytes + ncb_of(job.k, job.code);
  if (job.record) begin
    wk_dpi_record_build_code(int'(job.code), job.pid, job.ndi, job.k, job.seq, cb, record);
  end
  rec_requests = u_wr_dma.requests;
  run_wb(job, buf_sel, -1, status, cycles, released_at);
  errors = soft_errors(job);
  rec_errors = 0;
  if (job.record) begin
    get_record(job.pid, len);
    for (int n = 0; n < len; n++) if (seen[n] != record[n]) rec_errors++;
  end else if (u_wr_dma.requests != rec_requests || wb_issued) begin
    rec_errors++;
  end
  // Beats flow all through a clean read-out, so the window never counts for long
  check(max_waiting_run < 4 * u_soft_dma.latency, $sformatf(
        "%s: longest wait of a clean read-out %0d cycles", name, max_waiting_run));
  check(
      status == StatusOk && wb_phase == PhaseNone && errors == 0 && rec_errors == 0
        && released_at >= 0 && !soft_wr.busy && !wb.pending && u_soft_dma.bytes_after_stop == 0,
      $sformatf(
      {"%s: export code %0d K=%0d E=%0d rv=%0d combine %0d record %0d: status %0d phase %0d, ",
       "%0d soft and %0d record errors, released at %0d of %0d"},
      name,
      job.code,
      job.k,
      job.e,
      job.rv,
      job.combine,
      job.record,
      status,
      wb_phase,
      errors,
      rec_errors,
      released_at,
      cycles
      ));
endtask

// A read-out that meets a fault: status, phase, the time from the error response to done,
// and no byte handed to a client after its stop
task automatic fault_and_check(input job_s job, input bit buf_sel, input string name,
                               input status_e want_status, input phase_e want_phase,
                               input int fault_cycle_of);
  status_e status;
  int released_at;
  int cycles;
  int fault_cycle;
  int ended_after;
  prepare_soft(job);
  run_wb(job, buf_sel, -1, status, cycles, released_at);
  fault_cycle = (fault_cycle_of == 0) ? u_soft_dma.error_cycle :
      (fault_cycle_of == 1) ? u_wr_dma.error_cycle : u_llr_dma.error_cycle;
  ended_after = (fault_cycle >= 0) ? wb_done_cycle - fault_cycle : -1;
  $display("%s: ends %0d cycles after the error response, read-out of %0d cycles", name,
           ended_after, cycles);
  check(
      status == want_status && wb_phase == want_phase && released_at >= 0 && !soft_wr.busy
        && !rec_wr.busy && !wb.pending && u_soft_dma.bytes_after_stop == 0
        && u_wr_dma.bytes_after_stop == 0 && ended_after >= 0 && ended_after < 1000,
      $sformatf(
      "%s: status %0d phase %0d, ended %0d cycles after the fault, %0d/%0d bytes after stop",
      name,
      status,
      wb_phase,
      ended_after,
      u_soft_dma.bytes_after_stop,
      u_wr_dma.bytes_after_stop
      ));
endtask

task automatic export_tests();
  load_result_s result;
  job_s job;
  int cycles;
  int sizes[$] = '{256, 1088, 4160};

  // Export alone, every rv, E at both ends, both codes
  for (int code = 0; code < 2; code++) begin
    foreach (sizes[n]) begin
      for (int rv = 0; rv < 4; rv++) begin
        for (int long_burst = 0; long_burst < 2; long_burst++) begin
          int k;
          bit buf_sel;
          k = sizes[n];
          job = make_job(k, 0, rv, 100 + n, 1'b0);
          job.code = 1'(code);
          job.e = long_burst ? ncb_of(k, job.code) : (6 * k + 4) / 5;
          buf_sel = 1'($urandom);
          load_and_check(job, buf_sel, "export load", result);
          make_export(job, buf_sel);
          job.record = 1'b0;
          job.export_soft = 1'b1;
          export_and_check(job, buf_sel, "export alone", cycles);
        end
      end
    end
  end

  // Export together with the write-back, then a combining job that exports, alone and with
  // its write-back, for both codes
  for (int code = 0; code < 2; code++) begin
    for (int n = 0; n < 3; n++) begin
      int k;
      k = (n == 0) ? 512 : (n == 1) ? 2112 : 8192;
      job = make_job(k, $urandom_range(ncb_of(k, 1'(code)), (6 * k + 4) / 5), 0, 110 + n, 1'b0);
      job.code = 1'(code);
      load_and_check(job, 1'b0, "export with write-back", result);
      make_export(job, 1'b0);
      job.export_soft = 1'b1;
      export_and_check(job, 1'b0, "export with write-back", cycles);
      if (k == 8192) begin
        $display("K=8192 code %0d read-out with record and export: %0d cycles", code, cycles);
      end
      job.rv = 2;
      job.e = ncb_of(k, job.code) - 5;
      job.combine = 1'b1;
      job.record = 1'b1;
      job.export_soft = 1'b0;
      load_and_check(job, 1'b1, "combining export load", result);
      check(!result.discarded, "combining export load accepts its record");
      make_export(job, 1'b1);
      job.export_soft = 1'b1;
      job.record = 1'b0;
      export_and_check(job, 1'b1, "combining export alone", cycles);
      job.record = 1'b1;
      export_and_check(job, 1'b1, "combining export with write-back", cycles);
    end
  end

  // Saturating combined LLR: stored 25, burst 20, X = 9 gives 20 where the bursts overlap
  job = make_job(1024, ncb_of(1024), 0, 120, 1'b0);
  load_and_check(job, 1'b0, "stored 25 load", result);
  begin
    longint in_addr;
    // Record of all 25, written back from a load of a burst of 25
    make_burst(job, in_addr);
    for (int n = 0; n < job.e; n++) begin
      burst[n] = 25;
      mem[in_addr+n] = 25;
    end
    get_record(job.pid, SbHeaderBytes + ncb_of(1024));
    void'(wk_dpi_record_load_code(0, job.k, job.rv, job.e, burst, 0, seen, job.pid, job.ndi,
                                  job.seq, cb));
    scrub(1'b0);
    run_load(job, 1'b0, in_addr, -1, result);
    job.record = 1'b1;
    job.export_soft = 1'b0;
    job.in_addr = in_addr;
    wb_and_check(job, 1'b0, "record of 25", cycles);
    // Burst of 20 combined with it, then exported with X = 9
    job.combine = 1'b1;
    job.rv = 1;
    job.e = 2000;
    make_burst(job, in_addr);
    for (int n = 0; n < job.e; n++) begin
      burst[n] = 20;
      mem[in_addr+n] = 20;
    end
    get_record(job.pid, SbHeaderBytes + ncb_of(1024));
    void'(wk_dpi_record_load_code(0, job.k, job.rv, job.e, burst, 1, seen, job.pid, job.ndi,
                                  job.seq, cb));
    scrub(1'b1);
    run_load(job, 1'b1, in_addr, -1, result);
    check(result.status == StatusOk && !result.discarded && buffer_errors(job.k, 1'b1, 0) == 0,
          "burst of 20 combined with the record of 25");
    make_export(job, 1'b1, 9);
    job.export_soft = 1'b1;
    job.record = 1'b0;
    export_and_check(job, 1'b1, "saturating combined LLR", cycles);
    check(soft_want[0] == 20 && mem_read(last_soft_addr) == 8'd20, $sformatf(
          "stored 25, burst 20, X 9 exports %0d", $signed(mem_read(last_soft_addr))));
  end

  // A refused record: the load decodes from the burst alone, and the export still reads its
  // burst again, which gives back X
  job = make_job(2048, 5000, 3, 121, 1'b1);
  job.seq = job.seq + 1;
  load_and_check(job, 1'b0, "refused record", result);
  check(result.discarded, "record of another packet refused");
  make_export(job, 1'b0);
  job.export_soft = 1'b1;
  job.record = 1'b1;
  export_and_check(job, 1'b0, "export after a refused record", cycles);

  // Faults at K=8192: soft-output error on the first and on a late burst, a record error in a
  // shared read-out, both at once, and the burst read error
  u_llr_dma.gap_percent = 0;
  u_rec_dma.gap_percent = 0;
  job = make_job(8192, ncb_of(8192), 2, 130, 1'b0);
  load_and_check(job, 1'b0, "K=8192 export", result);
  make_export(job, 1'b0);
  job.export_soft = 1'b1;
  job.record = 1'b0;
  u_soft_dma.error_request = u_soft_dma.requests;
  u_soft_dma.error_burst = 0;
  fault_and_check(job, 1'b0, "soft error on the first burst", StatusDmaWriteError,
                  PhaseSoftOutput, 0);
  u_soft_dma.error_request = u_soft_dma.requests + 1;
  u_soft_dma.error_burst = 60;
  fault_and_check(job, 1'b0, "soft error on a late burst", StatusDmaWriteError, PhaseSoftOutput,
                  0);
  job.record = 1'b1;
  u_soft_dma.error_request = u_soft_dma.requests;
  u_soft_dma.error_burst = 20;
  begin
    int rec_requests;
    rec_requests = u_wr_dma.requests;
    fault_and_check(job, 1'b0, "soft error in a shared read-out", StatusDmaWriteError,
                    PhaseSoftOutput, 0);
    check(u_wr_dma.requests == rec_requests + 1,
          "no header request after a soft error in a shared read-out");
  end
  u_soft_dma.error_request = -1;
  u_wr_dma.error_request = u_wr_dma.requests;
  u_wr_dma.error_burst = 30;
  fault_and_check(job, 1'b0, "record error in a shared read-out", StatusDmaWriteError,
                  PhaseRecordWrite, 1);
  u_wr_dma.error_request = u_wr_dma.requests;
  u_wr_dma.error_burst = 0;
  fault_and_check(job, 1'b0, "record error on the first burst", StatusDmaWriteError,
                  PhaseRecordWrite, 1);
  u_wr_dma.error_request = u_wr_dma.requests;
  u_wr_dma.error_burst = 10;
  u_soft_dma.error_request = u_soft_dma.requests;
  u_soft_dma.error_burst = 10;
  fault_and_check(job, 1'b0, "record and soft errors together", StatusDmaWriteError,
                  PhaseRecordWrite, 1);
  u_wr_dma.error_request = -1;
  u_soft_dma.error_request = -1;
  u_wr_dma.error_burst = 0;
  u_soft_dma.error_burst = 0;
  job.combine = 1'b1;
  job.rv = 3;
  job.e = 20000;
  load_and_check(job, 1'b1, "K=8192 combining export", result);
  make_export(job, 1'b1);
  u_llr_dma.error_beat = 100;
  u_llr_dma.error_cycle = -1;
  fault_and_check(job, 1'b1, "burst read error", StatusDmaReadError, PhaseLlrRead, 2);
  u_llr_dma.error_beat = 2;
  u_llr_dma.error_cycle = -1;
  job.record = 1'b0;
  fault_and_check(job, 1'b1, "burst read error on the wrapped piece", StatusDmaReadError,
                  PhaseLlrRead, 2);
  u_llr_dma.error_beat = -1;
  export_and_check(job, 1'b1, "clean read-out after the faults", cycles);
  u_llr_dma.gap_percent = 20;
  u_rec_dma.gap_percent = 20;

  // Aborts in mid-walk of a combining export with its write-back, then a clean read-out
  for (int at = 5; at < 3000; at += 421) begin
    status_e status;
    int released_at;
    job = make_job(4160, 9000, 1, 131, 1'b0);
    load_and_check(job, 1'b0, "abort load", result);
    make_export(job, 1'b0);
    job.combine = 1'b1;
    job.export_soft = 1'b1;
    prepare_soft(job);
    run_wb(job, 1'b0, at, status, cycles, released_at);
    check(!soft_wr.busy && !rec_wr.busy && !llr_rd.busy && !wb.pending && released_at >= 0
            && cycles < at + 200 && u_soft_dma.bytes_after_stop == 0,
          $sformatf("export read-out aborted at %0d ends after %0d cycles", at, cycles));
    while (rec_wr.abandoned || soft_wr.abandoned) @(posedge clk);
    job.combine = 1'b0;
    export_and_check(job, 1'b0, "export after an abort", cycles);
  end

  // Held soft-output responses: the job waits in phase 10 with the soft output pending
  begin
    status_e status;
    int released_at;
    int waited = 0;
    int on_soft = 0;
    int pending_seen = 0;
    job = make_job(2048, 5000, 0, 132, 1'b0);
    load_and_check(job, 1'b1, "held soft output", result);
    make_export(job, 1'b1);
    job.export_soft = 1'b1;
    job.record = 1'b0;
    prepare_soft(job);
    u_soft_dma.hold_responses = 1'b1;
    fork
      run_wb(job, 1'b1, 1500, status, cycles, released_at);
      repeat (1400) begin
        @(posedge clk);
        if (wb.waiting) waited++;
        if (wb.waiting && wb.waiting_phase == PhaseSoftOutput) on_soft++;
        if (wb.pending) pending_seen++;
      end
    join
    u_soft_dma.hold_responses = 1'b0;
    check(waited > 200 && on_soft == waited && pending_seen > 1000 && !soft_wr.busy
            && !wb.pending, $sformatf(
          "held soft output: waiting %0d cycles, %0d in phase 10, pending %0d", waited, on_soft,
          pending_seen));
    while (soft_wr.abandoned) @(posedge clk);
    export_and_check(job, 1'b1, "export after held responses", cycles);
  end

  // Soft-output responses held long after the record's: the record part ends with its
  // header answered while the soft output is still pending, and done waits for the soft
  // output. Four soft bursts never fill the writer, so the walk is not held back.
  begin
    status_e status;
    int released_at;
    int start_at;
    int record_at = -1;
    int done_at;
    bit pending_at_record = 1'b0;
    bit rec_idle_at_record = 1'b0;
    int rec_errors = 0;
    int len;
    job = make_job(256, 400, 0, 134, 1'b0);
    load_and_check(job, 1'b0, "record ahead of the soft output", result);
    make_export(job, 1'b0);
    job.export_soft = 1'b1;
    job.record = 1'b1;
    prepare_soft(job);
    len = SbHeaderBytes + ncb_of(job.k, job.code);
    wk_dpi_record_build_code(int'(job.code), job.pid, job.ndi, job.k, job.seq, cb, record);
    u_soft_dma.hold_responses = 1'b1;
    start_at = cycle;
    fork
      run_wb(job, 1'b0, -1, status, cycles, released_at);
      begin
        while (!wb.record_done && cycle - start_at < 20000) @(posedge clk);
        record_at = cycle;
        pending_at_record = sb.so_pending && !wb.done;
        rec_idle_at_record = !rec_wr.busy && !rec_wr.axi_pending;
        get_record(job.pid, len);
        for (int n = 0; n < len; n++) if (seen[n] != record[n]) rec_errors++;
        repeat (2000) @(posedge clk);
        u_soft_dma.hold_responses = 1'b0;
      end
    join
    done_at = start_at + cycles;
    $display("record ahead of the soft output: record part ends %0d, done %0d cycles later",
             record_at - start_at, done_at - record_at);
    check(status == StatusOk && wb_phase == PhaseNone && pending_at_record && rec_idle_at_record
            && rec_errors == 0 && soft_errors(job) == 0 && done_at - record_at >= 2000
            && !wb.pending, $sformatf(
          {"record ahead of the soft output: status %0d, soft output pending %0d and record ",
           "writes idle %0d at the record's end, %0d record errors, done %0d cycles after it"},
          status, pending_at_record, rec_idle_at_record, rec_errors, done_at - record_at));
  end

  export_abort_after_walk();
endtask

// An abort once the walk is over, while the record write and the soft output both wait on
// held responses. The abort must reach the soft output's request as well as the record's,
// so the read-out ends with both IDs retired instead of waiting for memory.
task automatic export_abort_after_walk();
  load_result_s result;
  job_s job;
  int cycles;
  int start_cycle;
  int released_at = -1;
  int done_after = -1;
  bit pending;
  bit record_busy;
  bit retired;

  job = make_job(256, 600, 0, 134, 1'b0);
  load_and_check(job, 1'b0, "abort after the walk", result);
  make_export(job, 1'b0);
  job.export_soft = 1'b1;
  prepare_soft(job);
  u_soft_dma.hold_responses = 1'b1;
  u_wr_dma.hold_responses = 1'b1;

  // Abort some cycles after the buffer is released
  start_wb(job, 1'b0);
  start_cycle = cycle;
  while (released_at < 0 && !wb.done && cycle - start_cycle < 5000) begin
    @(posedge clk);
    if (wb.released) released_at = cycle - start_cycle;
  end
  repeat (20) @(posedge clk);
  pending = sb.so_pending && !wb.done;
  record_busy = rec_wr.busy;
  wb.abort <= 1'b1;
  @(posedge clk);
  wb.abort <= 1'b0;
  for (int n = 1; n <= 200 && done_after < 0; n++) begin
    @(posedge clk);
    if (wb.done) done_after = n;
  end
  retired = soft_wr.abandoned && rec_wr.abandoned && !soft_wr.busy && !rec_wr.busy;

  // Let the responses go, so that a read-out still waiting for them ends
  u_soft_dma.hold_responses = 1'b0;
  u_wr_dma.hold_responses = 1'b0;
  for (int n = 0; n < 5000 && done_after < 0 && !wb.done; n++) @(posedge clk);
  repeat (4) @(posedge clk);
  $display("abort after the walk: released at %0d, done %0d cycles after the abort",
           released_at, done_after);

  check(released_at >= 0 && pending && record_busy, $sformatf(
        "abort after the walk: released at %0d, soft output pending %0d, record busy %0d",
        released_at, pending, record_busy));
  check(done_after >= 0 && retired, $sformatf(
        "abort after the walk: done %0d cycles after the abort with the responses held, %s",
        done_after, retired ? "both IDs retired" : "not both IDs retired"));
  while (soft_wr.abandoned || rec_wr.abandoned) @(posedge clk);
  export_and_check(job, 1'b0, "export after an abort behind held responses", cycles);
endtask
