// Soft-buffer path against the reference model: rate recovery and the soft-buffer
// manager with stream models, a model of the LLR buffers and a record memory
module tb_sb;
  import wk_pkg::*;
  import wk_model_dpi_pkg::*;
  import tb_sb_pkg::*;

  parameter int NumSiso = 8;
  parameter int Seed = 1;

  localparam int MaxSegLen = KMax / NumSiso;
  localparam int RecordMax = SbHeaderBytes + NcbMax;
  localparam int CycleLimit = 20_000_000;
  localparam longint SbBase = 64'h0000_4000_0000;
  localparam int SbStride = 32'h0001_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;
  bit   wb_issued;

  always #1 clk = !clk;

  wk_load_if load ();
  wk_wb_if wb ();
  wk_sb_if sb ();
  wk_dma_rd_if llr_rd ();
  wk_dma_rd_if rec_rd ();
  wk_dma_wr_if rec_wr ();
  wk_dma_wr_if soft_wr ();
  wk_llr_wr_if #(.NumSiso(NumSiso)) llr_wr ();
  wk_llr_rb_if #(.NumSiso(NumSiso)) llr_rb ();
  cfg_t cfg;

  wk_rate_recovery #(
      .NumSiso(NumSiso)
  ) u_rr (
      .clk   (clk),
      .rst_n (rst_n),
      .load  (load.unit),
      .llr_rd(llr_rd.client),
      .llr_wr(llr_wr.unit),
      .llr_rb  (llr_rb.unit),
      .sb      (sb.rr),
      .dma_soft(soft_wr.client)
  );

  wk_softbuf u_sb (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .wb    (wb.unit),
      .sb    (sb.sb),
      .rec_rd(rec_rd.client),
      .rec_wr(rec_wr.client)
  );

  tb_sb_rd_dma u_llr_dma (
      .clk  (clk),
      .rst_n(rst_n),
      .port (llr_rd.dma)
  );

  tb_sb_rd_dma u_rec_dma (
      .clk  (clk),
      .rst_n(rst_n),
      .port (rec_rd.dma)
  );

  tb_sb_wr_dma u_wr_dma (
      .clk  (clk),
      .rst_n(rst_n),
      .port (rec_wr.dma)
  );

  tb_sb_wr_dma u_soft_dma (
      .clk  (clk),
      .rst_n(rst_n),
      .port (soft_wr.dma)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("FAIL: cycle watchdog at %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  // LLR buffers: writes from the load, two-cycle read-back for the write-back
  logic [LlrWidth-1:0] lmem[2][3][MaxSegLen][NumSiso];
  logic [LlrWidth-1:0] ltail[2][NumTail];
  logic [LlrWidth-1:0] xmem[2][3][MaxSegLen][NumSiso];
  logic [1:0][NumSiso-1:0][LlrWidth-1:0] rb_pipe_exp;
  int bad_writes = 0;
  logic [1:0] rb_pipe_valid;
  logic [1:0][NumSiso-1:0][LlrWidth-1:0] rb_pipe_data;

  always @(posedge clk) begin
    if (rst_n && llr_wr.valid) begin
      int offset;
      offset = 2 * int'(llr_wr.pair) + int'(llr_wr.odd);
      if (llr_wr.stream > 2 || offset >= MaxSegLen) bad_writes++;
      else
        for (int d = 0; d < NumSiso; d++)
        lmem[llr_wr.buf_sel][llr_wr.stream][offset][d] = llr_wr.data[d];
    end
    if (rst_n && llr_wr.tail_valid && llr_wr.tail_index < NumTail) begin
      ltail[llr_wr.buf_sel][llr_wr.tail_index] = llr_wr.tail_data;
    end
    rb_pipe_valid <= {rb_pipe_valid[0], rst_n && llr_rb.valid};
    if (llr_rb.valid) begin
      int offset;
      offset = 2 * int'(llr_rb.pair) + int'(llr_rb.odd);
      for (int d = 0; d < NumSiso; d++) begin
        rb_pipe_data[0][d] <= lmem[llr_rb.buf_sel][llr_rb.stream][offset][d];
        rb_pipe_exp[0][d]  <= xmem[llr_rb.buf_sel][llr_rb.stream][offset][d];
      end
    end
    rb_pipe_data[1] <= rb_pipe_data[0];
    rb_pipe_exp[1]  <= rb_pipe_exp[0];
  end

  assign llr_rb.data_valid = rb_pipe_valid[1];
  assign llr_rb.data = rb_pipe_data[1];
  assign llr_rb.exp_data = rb_pipe_exp[1];
  always_comb begin
    for (int m = 0; m < NumTail; m++) llr_rb.tail[m] = ltail[llr_rb.buf_sel][m];
  end

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Model buffers
  byte burst[NcbMax];
  byte cb[NcbMax];
  byte unsigned record[RecordMax];
  byte unsigned seen[RecordMax];

  function automatic longint record_addr(input int pid);
    return longint'(wk_dpi_record_addr(SbBase, SbStride, pid));
  endfunction

  function automatic int ncb_of(input int k, input bit code = 1'b0);
    return code ? 3 * k : 3 * k + 12;
  endfunction

  // Buffer compare against cb, returning the number of wrong positions. A double-binary load
  // has no tail, and the scrubbed tail must stay as it was.
  function automatic int buffer_errors(input int k, input bit buf_sel, input bit code);
    int seg_len;
    int errors;
    seg_len = k / NumSiso;
    errors  = 0;
    for (int s = 0; s < 3; s++) begin
      for (int o = 0; o < seg_len; o++) begin
        for (int d = 0; d < NumSiso; d++) begin
          int want;
          want = wk_dpi_stream_llr_code(int'(code), k, cb, s, d * seg_len + o);
          if (int'($signed(lmem[buf_sel][s][o][d])) != want) begin
            if (errors < 4)
              $display(
                  "  stream %0d offset %0d lane %0d got %0d want %0d",
                  s,
                  o,
                  d,
                  $signed(
                      lmem[buf_sel][s][o][d]
                  ),
                  want
              );
            errors++;
          end
        end
      end
    end
    for (int m = 0; m < NumTail; m++) begin
      if (code ? (ltail[buf_sel][m] != 6'h20) :
          (int'($signed(ltail[buf_sel][m])) != wk_dpi_stream_llr(k, cb, 3, m))) begin
        errors++;
      end
    end
    return errors;
  endfunction

  function automatic void put_record(input int pid, input int len);
    longint addr;
    addr = record_addr(pid);
    for (int n = 0; n < len; n++) mem[addr+n] = record[n];
  endfunction

  function automatic void get_record(input int pid, input int len);
    longint addr;
    addr = record_addr(pid);
    for (int n = 0; n < len; n++) seen[n] = mem_read(addr + n);
  endfunction

  // Scrub the buffer so that stale contents cannot pass a compare
  function automatic void scrub(input bit buf_sel);
    for (int s = 0; s < 3; s++)
    for (int o = 0; o < MaxSegLen; o++)
    for (int d = 0; d < NumSiso; d++) lmem[buf_sel][s][o][d] = 6'h20;
    for (int m = 0; m < NumTail; m++) ltail[buf_sel][m] = 6'h20;
  endfunction

  typedef struct {
    int k;
    int e;
    int rv;
    int pid;
    int ndi;
    int seq;
    bit combine;
    bit code;
    bit record;
    bit export_soft;
    longint in_addr;
    longint soft_addr;
  } job_s;

  typedef struct {
    status_e status;
    phase_e phase;
    bit discarded;
    int cycles;
  } load_result_s;

  // One load, with an abort after abort_after cycles when not negative
  task automatic run_load(input job_s job, input bit buf_sel, input longint in_addr,
                          input int abort_after, output load_result_s result);
    int start_cycle;
    load.job <= '0;
    load.job.code <= code_e'(job.code);
    load.job.k <= KWidth'(job.k);
    load.job.e <= EWidth'(job.e);
    load.job.rv <= 2'(job.rv);
    load.job.pid <= PidWidth'(job.pid);
    load.job.ndi <= 1'(job.ndi);
    load.job.seq <= SeqWidth'(job.seq);
    load.job.combine <= job.combine;
    load.job.in_addr <= AddrWidth'(in_addr);
    load.buf_sel <= buf_sel;
    load.start_valid <= 1'b1;
    @(posedge clk);
    while (!load.start_ready) @(posedge clk);
    load.start_valid <= 1'b0;
    start_cycle = cycle;
    while (!load.done) begin
      @(posedge clk);
      load.abort <= (abort_after >= 0 && cycle - start_cycle == abort_after);
    end
    load.abort <= 1'b0;
    result.status = load.done_status;
    result.phase = load.done_phase;
    result.discarded = load.done_discarded;
    result.cycles = cycle - start_cycle;
    repeat (4) @(posedge clk);
  endtask

  // Burst in memory and the model's expected buffer
  longint last_in_addr;

  task automatic make_burst(input job_s job, output longint in_addr);
    in_addr = (longint'($urandom_range(1023)) << 20) + longint'($urandom_range(4095));
    last_in_addr = in_addr;
    for (int n = 0; n < job.e; n++) begin
      burst[n] = byte'($urandom_range(90) - 45);
      mem[in_addr+n] = burst[n];
    end
  endtask

  // A combining load checked against the model; want_refused is what the model says
  task automatic load_and_check(input job_s job, input bit buf_sel, input string name,
                                output load_result_s result);
    longint in_addr;
    int refused;
    int errors;
    make_burst(job, in_addr);
    get_record(job.pid, SbHeaderBytes + ncb_of(job.k, job.code));
    refused = wk_dpi_record_load_code(int'(job.code), job.k, job.rv, job.e, burst,
                                      int'(job.combine), seen, job.pid, job.ndi, job.seq, cb);
    scrub(buf_sel);
    run_load(job, buf_sel, in_addr, -1, result);
    errors = buffer_errors(job.k, buf_sel, job.code);
    check(
        result.status == StatusOk && errors == 0 && result.discarded == (refused != 0)
          && bad_writes == 0,
        $sformatf(
        "%s: code %0d K=%0d E=%0d rv=%0d combine %0d: status %0d, %0d errors, discarded %0d/%0d",
        name,
        job.code,
        job.k,
        job.e,
        job.rv,
        job.combine,
        result.status,
        errors,
        result.discarded,
        refused
        ));
  endtask

  // Write-back of buffer buf_sel, abort after abort_after cycles when not negative
  phase_e wb_phase;
  int wb_done_cycle;

  // Longest run of cycles in which the write-back reports a wait, as the watchdog counts it
  int waiting_run = 0;
  int max_waiting_run = 0;
  always @(posedge clk) begin
    if (wb.busy && wb.waiting) begin
      waiting_run <= waiting_run + 1;
      if (waiting_run + 1 > max_waiting_run) max_waiting_run <= waiting_run + 1;
    end else begin
      waiting_run <= 0;
    end
  end

  // Start handshake of a read-out
  task automatic start_wb(input job_s job, input bit buf_sel);
    wb.job <= '0;
    wb.record <= job.record;
    wb.job.export_soft <= job.export_soft;
    wb.job.combine <= job.combine;
    wb.job.e <= EWidth'(job.e);
    wb.job.rv <= 2'(job.rv);
    wb.job.in_addr <= AddrWidth'(job.in_addr);
    wb.job.soft_addr <= AddrWidth'(job.soft_addr);
    wb.job.code <= code_e'(job.code);
    wb.job.k <= KWidth'(job.k);
    wb.job.pid <= PidWidth'(job.pid);
    wb.job.ndi <= 1'(job.ndi);
    wb.job.seq <= SeqWidth'(job.seq);
    wb.buf_sel <= buf_sel;
    wb.start_valid <= 1'b1;
    @(posedge clk);
    while (!wb.start_ready) @(posedge clk);
    wb.start_valid <= 1'b0;
  endtask

  task automatic run_wb(input job_s job, input bit buf_sel, input int abort_after,
                        output status_e status, output int cycles, output int released_at);
    int start_cycle;
    start_wb(job, buf_sel);
    start_cycle = cycle;
    max_waiting_run <= 0;
    released_at = -1;
    while (!wb.done) begin
      @(posedge clk);
      if (wb.released) released_at = cycle - start_cycle;
      wb.abort <= (abort_after >= 0 && cycle - start_cycle == abort_after);
    end
    wb.abort <= 1'b0;
    status = wb.done_status;
    wb_phase = wb.done_phase;
    wb_done_cycle = u_soft_dma.now;
    wb_issued = wb.issued;
    cycles = cycle - start_cycle;
    repeat (4) @(posedge clk);
  endtask

  // The record in memory must be the model's record of the buffer that was loaded
  task automatic wb_and_check(input job_s job, input bit buf_sel, input string name,
                              output int cycles);
    status_e status;
    int released_at;
    int errors;
    int len;
    len = SbHeaderBytes + ncb_of(job.k, job.code);
    wk_dpi_record_build_code(int'(job.code), job.pid, job.ndi, job.k, job.seq, cb, record);
    run_wb(job, buf_sel, -1, status, cycles, released_at);
    get_record(job.pid, len);
    errors = 0;
    for (int n = 0; n < len; n++) begin
      if (seen[n] != record[n]) begin
        if (errors < 4) $display("  record byte %0d got %02x want %02x", n, seen[n], record[n]);
        errors++;
      end
    end
    if (job.k >= 6144) begin
      $display("K=%0d write-back: read-out ends after %0d cycles, done after %0d", job.k,
               released_at, cycles);
    end
    check(status == StatusOk && errors == 0 && released_at >= 0 && released_at <= cycles, $sformatf(
          "%s: write-back code %0d K=%0d: status %0d, %0d wrong bytes, released at %0d of %0d",
          name,
          job.code,
          job.k,
          status,
          errors,
          released_at,
          cycles
          ));
  endtask

  function automatic job_s make_job(input int k, input int e, input int rv, input int pid,
                                    input bit combine);
    job_s job;
    job.k = k;
    job.e = e;
    job.rv = rv;
    job.pid = pid;
    job.ndi = $urandom_range(1);
    job.seq = $urandom_range(65535);
    job.combine = combine;
    job.code = 1'b0;
    job.record = 1'b1;
    job.export_soft = 1'b0;
    job.in_addr = 0;
    job.soft_addr = 0;
    return job;
  endfunction

  // Double-binary records: Ncb = 3K, FLAGS bit 1 set, the CRC-32 over 3K bytes whose last
  // four take a step of their own, and records of the other code refused with the header
  task automatic db_records();
    load_result_s result;
    load_result_s plain;
    job_s job;
    int cycles;
    int db_sizes[$] = '{256, 576, 1088, 2112, 6080, 8000, 8192};

    // Incremental redundancy over rv 0, 2, 1 and 3, each written back, for several K
    foreach (db_sizes[n]) begin
      int k;
      bit buf_sel;
      k = db_sizes[n];
      job = make_job(k, $urandom_range(3 * k, (6 * k + 4) / 5), 0, $urandom_range(255), 1'b0);
      job.code = 1'b1;
      buf_sel = 1'($urandom);
      load_and_check(job, buf_sel, "double-binary rv 0", result);
      wb_and_check(job, buf_sel, "double-binary rv 0", cycles);
      get_record(job.pid, SbHeaderBytes);
      check(seen[5] == 8'(2 | job.ndi), $sformatf("double-binary record FLAGS %02x", seen[5]));
      for (int r = 0; r < 3; r++) begin
        job.rv = (r == 0) ? 2 : (r == 1) ? 1 : 3;
        job.e = (r == 2) ? 3 * k : $urandom_range(3 * k, (6 * k + 4) / 5);
        job.combine = 1'b1;
        buf_sel = !buf_sel;
        load_and_check(job, buf_sel, $sformatf("double-binary rv %0d combined", job.rv), result);
        check(!result.discarded, $sformatf("double-binary record K=%0d accepted", k));
        wb_and_check(job, buf_sel, $sformatf("double-binary rv %0d", job.rv), cycles);
      end
    end

    // A record of the other code is refused at the header, both ways
    job = make_job(1024, 2000, 1, 90, 1'b0);
    load_and_check(job, 1'b0, "binary pid 90", result);
    wb_and_check(job, 1'b0, "binary pid 90", cycles);
    job.code = 1'b1;
    job.combine = 1'b1;
    load_and_check(job, 1'b1, "double-binary job, binary record", result);
    check(result.discarded, "binary record refused by a double-binary job");
    job.combine = 1'b0;
    load_and_check(job, 1'b1, "double-binary pid 90", result);
    wb_and_check(job, 1'b1, "double-binary pid 90", cycles);
    job.combine = 1'b1;
    load_and_check(job, 1'b0, "double-binary record again", result);
    check(!result.discarded, "double-binary record accepted by its own code");
    job.code = 1'b0;
    load_and_check(job, 1'b0, "binary job, double-binary record", result);
    check(result.discarded, "double-binary record refused by a binary job");
    // A binary record with the CODE flag set and a matching CRC-32 is refused too
    job.code = 1'b0;
    job.combine = 1'b0;
    load_and_check(job, 1'b1, "binary pid 90 again", result);
    wb_and_check(job, 1'b1, "binary pid 90 again", cycles);
    get_record(90, SbHeaderBytes + ncb_of(1024));
    for (int p = 0; p < ncb_of(1024); p++) cb[p] = byte'(seen[SbHeaderBytes+p]);
    wk_dpi_record_build(90, job.ndi, 1024, job.seq, cb, record);
    record[5] = record[5] | 8'h02;
    begin
      int unsigned crc;
      crc = wk_dpi_crc32(record, 28, 0);
      for (int p = 0; p < ncb_of(1024); p++) seen[p] = record[SbHeaderBytes+p];
      crc = wk_dpi_crc32(seen, ncb_of(1024), crc);
      {record[31], record[30], record[29], record[28]} = crc;
    end
    put_record(90, SbHeaderBytes + ncb_of(1024));
    job.combine = 1'b1;
    load_and_check(job, 1'b0, "binary job, CODE flag set", result);
    check(result.discarded, "binary record with the CODE flag refused");

    // Bad CRC-32 in the last four bytes, which only the final four-byte step covers, and in
    // the first payload byte: the walk is repeated with the burst alone
    u_llr_dma.gap_percent = 0;
    u_rec_dma.gap_percent = 0;
    job = make_job(8192, 3 * 8192, 0, 91, 1'b0);
    job.code = 1'b1;
    load_and_check(job, 1'b0, "double-binary K=8192 plain", plain);
    wb_and_check(job, 1'b0, "double-binary K=8192", cycles);
    job.combine = 1'b1;
    load_and_check(job, 1'b1, "double-binary K=8192 combined", result);
    $display("K=8192 double-binary rate 1/3 load: %0d cycles alone, %0d combined", plain.cycles,
             result.cycles);
    check(result.cycles < (3 * 8192) / ((NumSiso < 8) ? NumSiso : 8) + 300,
          "double-binary K=8192 combining load within Ncb/min(8, NumSiso) + 300 cycles");
    mem[record_addr(91)+SbHeaderBytes+3*8192-1] ^= 8'h10;
    load_and_check(job, 1'b0, "double-binary bad CRC at the end", result);
    check(result.discarded, "double-binary record with a bad last byte refused");
    mem[record_addr(91)+SbHeaderBytes+3*8192-1] ^= 8'h10;
    load_and_check(job, 1'b1, "double-binary record restored", result);
    check(!result.discarded, "double-binary record restored is accepted");
    mem[record_addr(91)+SbHeaderBytes] ^= 8'h01;
    load_and_check(job, 1'b0, "double-binary bad CRC at the start", result);
    check(result.discarded, "double-binary record with a bad first byte refused");
    u_llr_dma.gap_percent = 20;
    u_rec_dma.gap_percent = 20;

    // Aborted double-binary write-backs leave a whole or a torn record
    for (int at = 7; at < 1500; at += 311) begin
      status_e status;
      int released_at;
      job = make_job(2112, 5000, 3, 92, 1'b0);
      job.code = 1'b1;
      load_and_check(job, 1'b0, "double-binary pid 92", result);
      run_wb(job, 1'b0, at, status, cycles, released_at);
      check(!rec_wr.busy && wb.retired == rec_wr.abandoned && released_at >= 0, $sformatf(
            "double-binary write-back aborted at %0d", at));
      while (rec_wr.abandoned) @(posedge clk);
      job.combine = 1'b1;
      load_and_check(job, 1'b1, "double-binary record after abort", result);
    end
  endtask

  `include "tb_sb_export.svh"
  `include "tb_sb_abort.svh"

  initial begin
    load_result_s result;
    load_result_s plain;
    job_s job;
    status_e status;
    int cycles;
    int released_at;
    int early_done = 0;
    int sizes[$] = '{256, 320, 448, 1024, 1088, 2112, 6144, 8000, 8192};
    void'($urandom(Seed));
    cfg = '0;
    cfg.sb_base = AddrWidth'(SbBase);
    cfg.sb_stride = SbStride;
    load.start_valid = 1'b0;
    load.abort = 1'b0;
    load.job = '0;
    load.buf_sel = 1'b0;
    wb.start_valid = 1'b0;
    wb.stop = 1'b0;
    wb.abort = 1'b0;
    wb.job = '0;
    wb.buf_sel = 1'b0;
    wb.record = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Incremental redundancy: rv 0 alone, written back, then rv 2, 1 and 3 combined and
    // each written back, for every size
    foreach (sizes[n]) begin
      int k;
      int e;
      bit buf_sel;
      k = sizes[n];
      e = $urandom_range(3 * k + 12, (6 * k + 4) / 5);
      job = make_job(k, e, 0, $urandom_range(255), 1'b0);
      buf_sel = 1'($urandom);
      load_and_check(job, buf_sel, "rv 0", result);
      wb_and_check(job, buf_sel, "rv 0", cycles);
      for (int r = 0; r < 3; r++) begin
        job.rv = (r == 0) ? 2 : (r == 1) ? 1 : 3;
        job.e = $urandom_range(3 * k + 12, (6 * k + 4) / 5);
        job.combine = 1'b1;
        buf_sel = !buf_sel;
        load_and_check(job, buf_sel, $sformatf("rv %0d combined", job.rv), result);
        wb_and_check(job, buf_sel, $sformatf("rv %0d", job.rv), cycles);
      end
    end

    // Refused headers: another process, another SEQ, another NDI, another K
    job = make_job(1024, 2000, 1, 7, 1'b0);
    load_and_check(job, 1'b0, "fresh", result);
    wb_and_check(job, 1'b0, "fresh", cycles);
    job.combine = 1'b1;
    job.seq = job.seq + 1;
    load_and_check(job, 1'b1, "stale SEQ", result);
    check(result.discarded, "stale SEQ refused");
    job.seq = job.seq - 1;
    job.ndi = !job.ndi;
    load_and_check(job, 1'b1, "other NDI", result);
    check(result.discarded, "other NDI refused");
    job.ndi = !job.ndi;
    wk_dpi_record_build(8, job.ndi, job.k, job.seq, cb, record);
    put_record(job.pid, SbHeaderBytes + ncb_of(job.k, job.code));
    load_and_check(job, 1'b0, "other PID", result);
    check(result.discarded, "record of another process refused");

    // Bad CRC-32: the walk is repeated with the burst alone, at K=8192 rate 1/3
    u_llr_dma.gap_percent = 0;
    u_rec_dma.gap_percent = 0;
    job = make_job(8192, 3 * 8192 + 12, 0, 33, 1'b0);
    load_and_check(job, 1'b0, "K=8192 plain", plain);
    wb_and_check(job, 1'b0, "K=8192", cycles);
    job.combine = 1'b1;
    load_and_check(job, 1'b1, "K=8192 combined", result);
    $display("K=8192 rate 1/3 load: %0d cycles alone, %0d combined", plain.cycles, result.cycles);
    mem[record_addr(33)+SbHeaderBytes+100] ^= 8'h01;
    load_and_check(job, 1'b0, "K=8192 bad CRC", result);
    check(result.discarded, "bad CRC-32 refused");
    $display("K=8192 rate 1/3 repeated walk adds %0d cycles to the combined load",
             result.cycles - plain.cycles);

    // Load time with combining at K=6144 rate 1/3
    job = make_job(6144, 3 * 6144 + 12, 0, 34, 1'b0);
    load_and_check(job, 1'b0, "K=6144 plain", plain);
    wb_and_check(job, 1'b0, "K=6144", cycles);
    job.combine = 1'b1;
    load_and_check(job, 1'b1, "K=6144 combined", result);
    $display("K=6144 rate 1/3 load: %0d cycles alone, %0d combined", plain.cycles, result.cycles);
    // The word interface carries NumSiso LLRs a cycle, so the reduced build loads slower
    check(result.cycles < (3 * 6144 + 12) / ((NumSiso < 8) ? NumSiso : 8) + 300,
          "K=6144 rate 1/3 combining load within Ncb/min(8, NumSiso) + 300 cycles");
    u_llr_dma.gap_percent = 20;
    u_rec_dma.gap_percent = 20;

    // Record read error: status and phase
    job = make_job(2048, 5000, 2, 40, 1'b0);
    load_and_check(job, 1'b0, "pid 40", result);
    wb_and_check(job, 1'b0, "pid 40", cycles);
    job.combine = 1'b1;
    for (int beat = 0; beat < 3; beat++) begin
      longint in_addr;
      u_rec_dma.error_beat = (beat == 0) ? 0 : (beat == 1) ? 1 : 40;
      make_burst(job, in_addr);
      run_load(job, 1'b1, in_addr, -1, result);
      check(
          result.status == StatusDmaReadError && result.phase == PhaseRecordRead
            && !rec_rd.busy && !llr_rd.busy,
          $sformatf(
          "record read error on beat %0d: status %0d phase %0d",
          u_rec_dma.error_beat,
          result.status,
          result.phase
          ));
    end
    u_rec_dma.error_beat = -1;
    load_and_check(job, 1'b0, "after record errors", result);

    // Aborts of a combining load in every phase
    foreach (sizes[n]) begin
      longint in_addr;
      job.k = 4160;
      job.e = 9000;
      make_burst(job, in_addr);
      run_load(job, 1'b1, in_addr, (n * 397) % 3000 + 2, result);
      check(!rec_rd.busy && !llr_rd.busy && !sb.rd_busy, $sformatf(
            "abort of a combining load at %0d leaves nothing behind", (n * 397) % 3000 + 2));
    end
    job = make_job(2048, 5000, 2, 40, 1'b1);
    get_record(40, SbHeaderBytes + ncb_of(2048));
    job.ndi = seen[5] & 1;
    job.seq = int'(seen[8]) | (int'(seen[9]) << 8);
    load_and_check(job, 1'b0, "after aborts", result);
    check(!result.discarded, "record still accepted after aborted loads");

    // Record write error on the payload: no header, so the old record stays whole or torn
    job = make_job(1024, 2500, 1, 50, 1'b0);
    load_and_check(job, 1'b1, "pid 50", result);
    u_wr_dma.error_request = u_wr_dma.requests;
    run_wb(job, 1'b1, -1, status, cycles, released_at);
    check(status == StatusDmaWriteError && released_at >= 0, $sformatf(
          "payload write error: status %0d", status));
    get_record(50, SbHeaderBytes);
    check(wk_dpi_record_check(seen, 50, job.ndi, 1024, job.seq) != RecordOk,
          "no header written after a payload error");
    // Error on the header write
    u_wr_dma.error_request = u_wr_dma.requests + 1;
    run_wb(job, 1'b1, -1, status, cycles, released_at);
    check(status == StatusDmaWriteError, "header write error");
    u_wr_dma.error_request = -1;

    // Write-back aborted in every phase: done once the client is idle, with writes left on a
    // retired ID shown on wb.retired
    for (int at = 1; at < 2000; at += 173) begin
      int done_cycle;
      job = make_job(2048, 5000, 0, 60, 1'b0);
      load_and_check(job, 1'b0, "pid 60", result);
      u_wr_dma.hold_responses = 1'b0;
      run_wb(job, 1'b0, at, status, cycles, released_at);
      check(!rec_wr.busy && wb.retired == rec_wr.abandoned && released_at >= 0, $sformatf(
            "write-back aborted at %0d: busy %0d abandoned %0d retired %0d released %0d",
            at,
            rec_wr.busy,
            rec_wr.abandoned,
            wb.retired,
            released_at
            ));
      if (rec_wr.abandoned) early_done++;
      while (rec_wr.abandoned) @(posedge clk);
      job.combine = 1'b1;
      get_record(60, SbHeaderBytes + ncb_of(2048));
      if (wk_dpi_record_check(seen, 60, job.ndi, 2048, job.seq) == RecordOk) begin
        // The header made it out before the abort: the record is whole
        load_and_check(job, 1'b1, "whole record after abort", result);
      end else begin
        load_and_check(job, 1'b1, "torn record after abort", result);
        check(result.discarded, $sformatf("torn record refused (abort at %0d)", at));
      end
    end

    check(early_done > 0, $sformatf(
          "aborted write-backs end before their retired writes answer (%0d times)", early_done));

    // Responses held on the retired ID: the aborted write-back ends, and the write-back of
    // another process runs to its end on the other ID while they are still held
    begin
      job_s other;
      job = make_job(2048, 5000, 0, 62, 1'b0);
      load_and_check(job, 1'b0, "pid 62", result);
      other = make_job(1024, 2000, 0, 63, 1'b0);
      load_and_check(other, 1'b1, "pid 63", result);
      u_wr_dma.hold_retired = 1'b1;
      run_wb(job, 1'b0, 300, status, cycles, released_at);
      check(rec_wr.abandoned && wb.retired && wb_issued && cycles < 400, $sformatf(
            "aborted write-back ends with its responses held, after %0d cycles", cycles));
      wb_and_check(other, 1'b1, "write-back behind a held record write", cycles);
      check(rec_wr.abandoned && wb.retired, "the held responses are still outstanding");

      // The client refuses every request, as with both IDs retired. The stopped write-back
      // then shows that it issued nothing, so the scheduler holds no process for it.
      u_wr_dma.refuse = 1'b1;
      run_wb(other, 1'b1, 120, status, cycles, released_at);
      check(!wb_issued && wb.retired && !rec_wr.busy && released_at >= 0 && cycles < 200,
            $sformatf("refused write-back ends after %0d cycles, issued %0d, released at %0d",
                      cycles, wb_issued, released_at));
      u_wr_dma.refuse = 1'b0;
      u_wr_dma.hold_retired = 1'b0;
      while (rec_wr.abandoned) @(posedge clk);
      check(!wb.retired, "retired view falls with the last late response");
    end

    // Read-out takes the unit ahead of a waiting load
    begin
      longint in_addr;
      job_s   other;
      job = make_job(1024, 2000, 0, 70, 1'b0);
      load_and_check(job, 1'b0, "pid 70", result);
      other = make_job(512, 1000, 0, 71, 1'b0);
      make_burst(other, in_addr);
      fork
        run_wb(job, 1'b0, -1, status, cycles, released_at);
        begin
          @(posedge clk);
          run_load(other, 1'b1, in_addr, -1, result);
        end
      join
      check(status == StatusOk && result.status == StatusOk, "read-out and load back to back");
    end

    // A write-back aborted while a load holds the unit does not wait for the load
    begin
      longint in_addr;
      job_s   other;
      job = make_job(1024, 2000, 0, 72, 1'b0);
      load_and_check(job, 1'b0, "pid 72", result);
      other = make_job(8192, 3 * 8192 + 12, 0, 73, 1'b0);
      make_burst(other, in_addr);
      fork
        run_load(other, 1'b1, in_addr, -1, result);
        begin
          repeat (20) @(posedge clk);
          run_wb(job, 1'b0, 50, status, cycles, released_at);
          check(cycles < 200 && released_at >= 0, $sformatf(
                "write-back aborted before its read-out: done after %0d cycles", cycles));
        end
      join
      check(result.status == StatusOk, "load that held the unit finishes");
    end

    // A record read held at its header: the load waits on the record stream, so the
    // scheduler's watchdog counts in the record-read phase
    begin
      longint in_addr;
      int waited = 0;
      int on_record = 0;
      job = make_job(2048, 5000, 2, 40, 1'b1);
      get_record(40, SbHeaderBytes + ncb_of(2048));
      job.ndi = seen[5] & 1;
      job.seq = int'(seen[8]) | (int'(seen[9]) << 8);
      make_burst(job, in_addr);
      u_rec_dma.stall = 1'b1;
      fork
        run_load(job, 1'b0, in_addr, 400, result);
        repeat (300) begin
          @(posedge clk);
          if (load.waiting) waited++;
          if (load.waiting && load.waiting_phase == PhaseRecordRead) on_record++;
        end
      join
      u_rec_dma.stall = 1'b0;
      check(waited > 100 && on_record + 10 > waited, $sformatf(
            "record read held at its header: waiting %0d cycles, %0d of them on the record",
            waited,
            on_record
            ));
      load_and_check(job, 1'b0, "after a held header", result);
    end

    db_records();
    export_tests();
    abort_after_walk_tests();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish(0);
  end
endmodule
