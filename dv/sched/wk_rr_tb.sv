// Rate recovery unit test against the reference model's de-rate-matching, and of its
// read-out with the record stream and the soft output
module wk_rr_tb;
  import wk_pkg::*;

  parameter int NumSiso = 8;
  parameter int Seed = 1;

  localparam int MaxSegLen = KMax / NumSiso;
  localparam int CycleLimit = 2_000_000;

  import wk_model_dpi_pkg::*;

  // Expected circular buffer of the current load
  byte burst[NcbMax];
  byte stored[NcbMax];
  byte cb[NcbMax];
  int cb_k;
  int cb_code;

  function automatic int expected_llr(input int stream, input int index);
    return wk_dpi_stream_llr_code(cb_code, cb_k, cb, stream, index);
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;

  always #1 clk = !clk;

  wk_load_if load ();
  wk_dma_rd_if llr_rd ();
  wk_llr_wr_if #(.NumSiso(NumSiso)) llr_wr ();
  wk_llr_rb_if #(.NumSiso(NumSiso)) llr_rb ();
  wk_sb_if sb ();
  wk_dma_wr_if soft_wr ();

  wk_rate_recovery #(
      .NumSiso(NumSiso)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .load  (load.unit),
      .llr_rd(llr_rd.client),
      .llr_wr(llr_wr.unit),
      .llr_rb  (llr_rb.unit),
      .sb      (sb.rr),
      .dma_soft(soft_wr.client)
  );


  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("FAIL: cycle watchdog at %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  // Memory and DMA read model
  byte mem[longint];
  int gap_percent = 20;
  int latency = 30;
  int error_beat = -1;
  bit stall = 1'b0;
  longint dma_addr;
  int dma_left;
  int dma_beat;
  int dma_wait;
  bit dma_active = 1'b0;
  int requests = 0;

  assign llr_rd.req_ready = rst_n && !dma_active;
  assign llr_rd.busy = dma_active;
  assign llr_rd.axi_pending = dma_active && dma_left > 0;

  always @(posedge clk) begin
    llr_rd.axi_beat <= 1'b0;
    if (!rst_n) begin
      dma_active <= 1'b0;
      llr_rd.dat_valid <= 1'b0;
    end else if (llr_rd.abort) begin
      dma_active <= 1'b0;
      llr_rd.dat_valid <= 1'b0;
    end else begin
      if (llr_rd.req_valid && llr_rd.req_ready) begin
        dma_active <= 1'b1;
        dma_addr   <= longint'(llr_rd.req_addr);
        dma_left   <= int'(llr_rd.req_len);
        dma_beat   <= 0;
        dma_wait   <= latency;
        requests   <= requests + 1;
      end
      if (llr_rd.dat_valid && llr_rd.dat_ready) begin
        llr_rd.dat_valid <= 1'b0;
        if (llr_rd.dat_last) dma_active <= 1'b0;
      end
      if (dma_active && dma_left > 0 && (!llr_rd.dat_valid || llr_rd.dat_ready) &&
          !(llr_rd.dat_valid && llr_rd.dat_ready && llr_rd.dat_last)) begin
        if (dma_wait > 0) begin
          dma_wait <= dma_wait - 1;
        end else if (!stall && $urandom_range(99) >= gap_percent) begin
          int count;
          count = (dma_left < BeatBytes) ? dma_left : BeatBytes;
          llr_rd.dat_valid <= 1'b1;
          llr_rd.axi_beat  <= 1'b1;
          llr_rd.dat_data  <= '0;
          if (dma_beat == error_beat) begin
            llr_rd.dat_error <= 1'b1;
            llr_rd.dat_last <= 1'b1;
            llr_rd.dat_count <= '0;
            dma_left <= 0;
          end else begin
            llr_rd.dat_error <= 1'b0;
            llr_rd.dat_last  <= (dma_left <= BeatBytes);
            llr_rd.dat_count <= BeatCountWidth'(count);
            for (int i = 0; i < count; i++) begin
              llr_rd.dat_data[8*i+:8] <= mem[dma_addr+i];
            end
            dma_addr <= dma_addr + count;
            dma_left <= dma_left - count;
          end
          dma_beat <= dma_beat + 1;
        end
      end
    end
  end

  // Record read model: a good header right after the start, then the stored bytes in beats
  // after rec_latency cycles, then a good CRC verdict. A short latency offers the first
  // beat before the walk has started.
  bit combine_next = 1'b0;
  int rec_latency = 30;
  int rec_ncb;
  int rec_sent;
  int rec_wait;
  int rec_taken;
  int rec_early_holds;
  bit rec_active = 1'b0;
  bit rec_header = 1'b0;

  assign sb.rd_busy = rec_active;
  assign sb.rd_pending = rec_active && rec_taken < rec_ncb;
  assign sb.rd_beat = sb.rd_valid && sb.rd_ready;
  assign sb.rd_refused = 1'b0;
  assign sb.rd_error = 1'b0;

  always @(posedge clk) begin
    sb.hdr_valid <= 1'b0;
    sb.rd_done   <= 1'b0;
    if (!rst_n || sb.rd_abort) begin
      rec_active  <= 1'b0;
      rec_header  <= 1'b0;
      sb.rd_valid <= 1'b0;
    end else if (sb.rd_start) begin
      rec_active <= 1'b1;
      rec_header <= 1'b1;
      rec_sent <= 0;
      rec_taken <= 0;
      rec_early_holds <= 0;
      rec_wait <= rec_latency;
      sb.rd_valid <= 1'b0;
    end else if (rec_active) begin
      if (rec_header) begin
        sb.hdr_valid <= 1'b1;
        sb.hdr_ok <= 1'b1;
        rec_header <= 1'b0;
      end
      if (sb.rd_valid && !sb.rd_ready && rec_taken == 0) begin
        rec_early_holds <= rec_early_holds + 1;
      end
      if (sb.rd_valid && sb.rd_ready) begin
        sb.rd_valid <= 1'b0;
        rec_taken   <= rec_taken + int'(sb.rd_count);
      end
      if (rec_wait > 0) begin
        rec_wait <= rec_wait - 1;
      end else if (rec_sent < rec_ncb && (!sb.rd_valid || sb.rd_ready)) begin
        if ($urandom_range(99) >= gap_percent) begin
          int count;
          count = (rec_ncb - rec_sent < BeatBytes) ? rec_ncb - rec_sent : BeatBytes;
          sb.rd_valid <= 1'b1;
          sb.rd_count <= BeatCountWidth'(count);
          sb.rd_data  <= '0;
          for (int i = 0; i < count; i++) sb.rd_data[8*i+:8] <= stored[rec_sent+i];
          rec_sent <= rec_sent + count;
        end
      end
      if (rec_taken == rec_ncb && !sb.rd_valid) begin
        sb.rd_done   <= 1'b1;
        sb.rd_crc_ok <= 1'b1;
        rec_active   <= 1'b0;
      end
    end
  end

  // LLR buffer model
  int word_count[3][MaxSegLen];
  logic [LlrWidth-1:0] word_data[3][MaxSegLen][NumSiso];
  int tail_count[NumTail];
  logic [LlrWidth-1:0] tail_data[NumTail];
  bit expect_buf;
  int writes_after_done = 0;
  bit load_done_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && llr_wr.valid) begin
      int offset;
      offset = 2 * int'(llr_wr.pair) + int'(llr_wr.odd);
      if (llr_wr.buf_sel != expect_buf || llr_wr.stream > 2 || offset >= MaxSegLen) begin
        $display("FAIL: bad write buf %0d stream %0d offset %0d", llr_wr.buf_sel, llr_wr.stream,
                 offset);
        failed++;
      end else begin
        word_count[llr_wr.stream][offset]++;
        for (int d = 0; d < NumSiso; d++) word_data[llr_wr.stream][offset][d] = llr_wr.data[d];
      end
      if (load_done_seen) writes_after_done++;
    end
    if (rst_n && llr_wr.tail_valid) begin
      tail_count[llr_wr.tail_index]++;
      tail_data[llr_wr.tail_index] = llr_wr.tail_data;
      if (load_done_seen) writes_after_done++;
    end
  end

  task automatic clear_model();
    foreach (word_count[s, o]) word_count[s][o] = 0;
    foreach (tail_count[m]) tail_count[m] = 0;
    writes_after_done = 0;
    load_done_seen = 1'b0;
  endtask

  // Start one load and wait for done, returning the cycles and the status
  bit code_next = 1'b0;

  task automatic run_load(input int k, input int e, input int rv, input longint addr,
                          input bit buf_sel, input int abort_after, output int cycles,
                          output status_e status);
    int start_cycle;
    load.job <= '0;
    load.job.code <= code_e'(code_next);
    load.job.k <= KWidth'(k);
    load.job.e <= EWidth'(e);
    load.job.rv <= 2'(rv);
    load.job.in_addr <= AddrWidth'(addr);
    load.job.combine <= combine_next;
    load.buf_sel <= buf_sel;
    load.start_valid <= 1'b1;
    expect_buf = buf_sel;
    @(posedge clk);
    while (!load.start_ready) @(posedge clk);
    load.start_valid <= 1'b0;
    start_cycle = cycle;
    while (!load.done) begin
      @(posedge clk);
      if (abort_after >= 0 && cycle - start_cycle == abort_after) begin
        load.abort <= 1'b1;
      end else begin
        load.abort <= 1'b0;
      end
    end
    load.abort <= 1'b0;
    status = load.done_status;
    cycles = cycle - start_cycle;
    load_done_seen = 1'b1;
    repeat (8) @(posedge clk);
  endtask

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  longint last_addr;

  // One complete load checked against the model
  task automatic load_and_check(input int k, input int e, input int rv, input bit buf_sel,
                                output int cycles);
    longint addr;
    status_e status;
    int seg_len;
    int errors;
    seg_len = k / NumSiso;
    addr = (longint'($urandom) << 12) + longint'($urandom_range(4095));
    last_addr = addr;
    for (int n = 0; n < e; n++) begin
      burst[n] = byte'($urandom);
      mem[addr+n] = burst[n];
    end
    rec_ncb = code_next ? 3 * k : 3 * k + NumTail;
    if (combine_next) begin
      for (int p = 0; p < rec_ncb; p++) stored[p] = byte'($urandom);
    end
    wk_dpi_derate_code(int'(code_next), k, rv, e, burst, stored, int'(combine_next), cb);
    cb_k = k;
    cb_code = int'(code_next);
    clear_model();
    run_load(k, e, rv, addr, buf_sel, -1, cycles, status);
    errors = 0;
    for (int s = 0; s < 3; s++) begin
      for (int o = 0; o < seg_len; o++) begin
        if (word_count[s][o] != 1) begin
          if (errors < 5)
            $display("  stream %0d offset %0d written %0d times", s, o, word_count[s][o]);
          errors++;
        end else begin
          for (int d = 0; d < NumSiso; d++) begin
            int want;
            want = expected_llr(s, d * seg_len + o);
            if (int'($signed(word_data[s][o][d])) != want) begin
              if (errors < 5) begin
                $display("  stream %0d offset %0d lane %0d got %0d want %0d", s, o, d,
                         $signed(word_data[s][o][d]), want);
              end
              errors++;
            end
          end
        end
      end
    end
    // A double-binary load has no tail and writes no tail LLR
    for (int m = 0; m < NumTail; m++) begin
      if (code_next) begin
        if (tail_count[m] != 0) errors++;
      end else if (tail_count[m] != 1 || int'($signed(tail_data[m])) != expected_llr(3, m)) begin
        errors++;
      end
    end
    check(status == StatusOk && errors == 0 && writes_after_done == 0, $sformatf(
          "load code %0d K=%0d E=%0d rv=%0d combine %0d: status %0d, %0d errors, %0d late writes",
          code_next,
          k,
          e,
          rv,
          combine_next,
          status,
          errors,
          writes_after_done
          ));
    if (combine_next) begin
      check(rec_taken == rec_ncb && !rec_active, $sformatf(
            "combining load K=%0d took %0d of %0d record bytes", k, rec_taken, rec_ncb));
    end
  endtask

  `include "wk_rr_tb_readout.svh"

  initial begin
    int cycles;
    status_e status;
    int sizes[$] = '{256, 320, 384, 448, 512, 1024, 1088, 2112, 4160, 6144, 8000, 8192};
    int db_sizes[$] = '{256, 320, 384, 576, 1024, 1088, 2112, 4160, 6080, 8000, 8192};
    void'($urandom(Seed));
    load.start_valid = 1'b0;
    load.abort = 1'b0;
    load.job = '0;
    load.buf_sel = 1'b0;
    llr_rd.dat_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Every size with a random rv and E, plus the extreme E at rv 3 (wrapped piece)
    foreach (sizes[n]) begin
      int k;
      int e_min;
      int e_max;
      k = sizes[n];
      e_min = (6 * k + 4) / 5;
      e_max = 3 * k + 12;
      load_and_check(k, $urandom_range(e_max, e_min), $urandom_range(3), 1'($urandom), cycles);
      load_and_check(k, e_max, 3, 1'b1, cycles);
      load_and_check(k, e_min, 0, 1'b0, cycles);
    end

    // Load time of a full K=6144 burst against Ncb/8 with a stream that never pauses
    gap_percent = 0;
    load_and_check(6144, 3 * 6144 + 12, 0, 1'b0, cycles);
    $display("K=6144 E=Ncb load: %0d cycles for %0d positions", cycles, 3 * 6144 + 12);
    // The word interface carries NumSiso LLRs a cycle, so the reduced build loads slower
    check(cycles < (3 * 6144 + 12) / ((NumSiso < 8) ? NumSiso : 8) + 400,
          "K=6144 load within Ncb/min(8, NumSiso) + 400 cycles");
    load_and_check(512, 3 * 512 + 12, 0, 1'b0, cycles);
    $display("K=512 E=Ncb load: %0d cycles", cycles);
    gap_percent = 20;

    // Read error on a late beat
    error_beat  = 5;
    clear_model();
    run_load(1024, 3000, 2, 64'h1000, 1'b0, -1, cycles, status);
    check(status == StatusDmaReadError, "read error gives StatusDmaReadError");
    error_beat = -1;

    // Abort in mid-walk, then a clean load must still pass
    clear_model();
    run_load(6144, 3 * 6144 + 12, 1, 64'h2000, 1'b1, 300, cycles, status);
    check(!llr_rd.busy && cycles < 400, "abort ends the load and drains the stream");
    load_and_check(2048, 5000, 1, 1'b1, cycles);

    // Abort while the memory is stalled, with waiting high before it
    stall = 1'b1;
    clear_model();
    fork
      run_load(4096, 12000, 0, 64'h3000, 1'b0, 200, cycles, status);
      begin
        repeat (150) @(posedge clk);
        check(load.waiting, "waiting is high while the stream is stalled");
      end
    join
    stall = 1'b0;
    check(!llr_rd.busy, "abort during a stall drains the stream");
    load_and_check(256, 400, 3, 1'b0, cycles);

    // Combining loads, the record offered late as from memory and then at once. The early
    // record must wait at the stream until the walk runs, not be taken and lost.
    combine_next = 1'b1;
    load_and_check(1024, 3000, 1, 1'b0, cycles);
    load_and_check(6144, 9000, 2, 1'b1, cycles);
    rec_latency = 0;
    load_and_check(512, 1000, 0, 1'b0, cycles);
    check(rec_early_holds > 0, $sformatf(
          "early record beat held %0d cycles before the walk", rec_early_holds));
    load_and_check(4160, 3 * 4160 + 12, 3, 1'b1, cycles);
    check(rec_early_holds > 0, "early record beat held before the walk at K=4160");
    rec_latency  = 30;
    combine_next = 1'b0;

    // Double-binary loads: Ncb = 3K without the tail, k0 = 3*rv*K/4, E from ceil(6K/5) to
    // 3K at every rv, bursts that wrap, combining, and binary loads between them
    code_next = 1'b1;
    foreach (db_sizes[n]) begin
      int k;
      int e_min;
      int e_max;
      k = db_sizes[n];
      e_min = (6 * k + 4) / 5;
      e_max = 3 * k;
      load_and_check(k, e_max, 3, 1'b1, cycles);
      load_and_check(k, e_min, 0, 1'b0, cycles);
      load_and_check(k, e_min, 3, 1'b0, cycles);
      load_and_check(k, $urandom_range(e_max, e_min), 1, 1'($urandom), cycles);
      load_and_check(k, $urandom_range(e_max, e_min), 2, 1'($urandom), cycles);
      // The binary code after a double-binary load at the same K, and back
      code_next = 1'b0;
      load_and_check(k, 3 * k + 12, n % 4, 1'($urandom), cycles);
      code_next = 1'b1;
    end
    gap_percent = 0;
    load_and_check(6080, 3 * 6080, 0, 1'b0, cycles);
    $display("K=6080 double-binary E=Ncb load: %0d cycles for %0d positions", cycles, 3 * 6080);
    check(cycles < (3 * 6080) / ((NumSiso < 8) ? NumSiso : 8) + 400,
          "double-binary K=6080 load within Ncb/min(8, NumSiso) + 400 cycles");
    gap_percent = 20;
    combine_next = 1'b1;
    load_and_check(1024, 3000, 1, 1'b0, cycles);
    load_and_check(576, 1728, 3, 1'b1, cycles);
    rec_latency = 0;
    load_and_check(8192, 3 * 8192, 2, 1'b0, cycles);
    rec_latency = 30;
    load_and_check(320, 384, 3, 1'b1, cycles);
    combine_next = 1'b0;
    // Abort in mid-walk of a double-binary load, then a clean one
    clear_model();
    run_load(4160, 3 * 4160, 2, 64'h4000, 1'b0, 250, cycles, status);
    check(!llr_rd.busy && cycles < 400, "abort ends a double-binary load");
    load_and_check(2112, 3 * 2112, 3, 1'b1, cycles);
    code_next = 1'b0;
    load_and_check(256, 780, 3, 1'b0, cycles);

    readout_tests();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish(0);
  end
endmodule
