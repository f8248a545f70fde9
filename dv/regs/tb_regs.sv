// Directed unit test of the register block: register map, rings, arbitration,
// completion order, interrupts, queue reset and table commit
module tb_regs;
  import wk_pkg::*;

  parameter int NumSiso = 8;

  localparam int CycleLimit = 400000;
  // CAPS of release 1.3 as the interface specification gives it for each build
  localparam logic [31:0] CapsExpected = (NumSiso == 8) ? 32'h1380_3408 : 32'h1380_3402;
  localparam int CommitCycles = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  wk_axil_if axil ();
  wk_fetch_if fetch ();
  wk_cpl_if cpl ();
  wk_qctl_if qctl ();
  wk_tbl_if tbl ();
  wk_dma_wr_if cpl_wr ();
  logic [AbandonWidth-1:0] wr_abandoned;
  logic [NumQueues-1:0] irq;

  wk_regs_queues #(
      .NumSiso(NumSiso)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .axil        (axil.slave),
      .fetch       (fetch.regs),
      .cpl         (cpl.regs),
      .qctl        (qctl.regs),
      .tbl         (tbl.regs),
      .cpl_wr      (cpl_wr.client),
      .wr_abandoned(wr_abandoned),
      .irq         (irq)
  );

  // Bookkeeping
  int errors = 0;
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("FAIL watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "cycle watchdog expired");
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("  error at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check_eq(input logic [63:0] actual, input logic [63:0] expected,
                          input string what);
    check(actual === expected, $sformatf("%s: got 0x%0h, expected 0x%0h", what, actual, expected));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // AXI4-Lite master
  initial begin
    axil.awvalid = 1'b0;
    axil.awaddr  = '0;
    axil.awprot  = '0;
    axil.wvalid  = 1'b0;
    axil.wdata   = '0;
    axil.wstrb   = '0;
    axil.bready  = 1'b1;
    axil.arvalid = 1'b0;
    axil.araddr  = '0;
    axil.arprot  = '0;
    axil.rready  = 1'b1;
  end

  task automatic axil_write_resp(input logic [15:0] addr, input logic [31:0] data,
                                 input logic [3:0] strb, output logic [1:0] resp);
    axil.awvalid <= 1'b1;
    axil.awaddr  <= addr;
    axil.wvalid  <= 1'b1;
    axil.wdata   <= data;
    axil.wstrb   <= strb;
    fork
      begin
        do @(posedge clk); while (!axil.awready);
        axil.awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!axil.wready);
        axil.wvalid <= 1'b0;
      end
    join
    do @(posedge clk); while (!(axil.bvalid && axil.bready));
    resp = axil.bresp;
  endtask

  task automatic axil_read_resp(input logic [15:0] addr, output logic [31:0] data,
                                output logic [1:0] resp);
    axil.arvalid <= 1'b1;
    axil.araddr  <= addr;
    do @(posedge clk); while (!axil.arready);
    axil.arvalid <= 1'b0;
    do @(posedge clk); while (!(axil.rvalid && axil.rready));
    data = axil.rdata;
    resp = axil.rresp;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axil_write_resp(addr, data, 4'hF, resp);
    check_eq(resp, AxiRespOkay, $sformatf("write response at 0x%0h", addr));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read_resp(addr, data, resp);
    check_eq(resp, AxiRespOkay, $sformatf("read response at 0x%0h", addr));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    rd(addr, data);
    check_eq(data, expected, $sformatf("register 0x%03h", addr));
  endtask

  function automatic logic [15:0] qreg(input int q, input logic [7:0] offset);
    return QueuePageBase + 16'(q) * QueuePageStride + 16'(offset);
  endfunction

  // Scheduler model: takes fetches, holds jobs, returns records on request
  typedef struct {
    int qid;
    int index;
    logic [AddrWidth-1:0] addr;
  } job_t;

  job_t jobs[$];
  job_t fetch_log[$];
  int fetch_ready_percent = 100;
  int after_reset_fetch_percent = 100;
  logic [NumQueues-1:0] reset_seen;

  // Scheduler side of the fetch: ready stays high until an offer is taken, and each
  // taken descriptor reports its bytes in, in order, some cycles later
  int done_wait[$];
  int done_qid[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch.ready <= 1'b0;
      fetch.done <= 1'b0;
      fetch.done_qid <= '0;
      done_wait.delete();
      done_qid.delete();
    end else begin
      if (fetch.valid && fetch.ready) begin
        job_t job;
        job.qid   = int'(fetch.qid);
        job.index = int'(fetch.index);
        job.addr  = fetch.addr;
        jobs.push_back(job);
        fetch_log.push_back(job);
        done_wait.push_back($urandom_range(30, 2));
        done_qid.push_back(job.qid);
        fetch.ready <= 1'b0;
      end else if (!fetch.ready) begin
        fetch.ready <= ($urandom_range(99) < fetch_ready_percent);
      end
      fetch.done <= 1'b0;
      foreach (done_wait[i]) done_wait[i]--;
      if (done_wait.size() != 0 && done_wait[0] <= 0) begin
        fetch.done <= 1'b1;
        fetch.done_qid <= QueueWidth'(done_qid[0]);
        void'(done_wait.pop_front());
        void'(done_qid.pop_front());
      end
    end
  end

  function automatic cpl_t make_record(input int qid, input int index);
    cpl_t record;
    record = '0;
    record.status = 8'(index % 7);
    record.flags = 8'(index & 15);
    record.detail = 8'(qid + 1);
    record.half_iters = 8'(index + 3);
    record.tag = 16'hA000 | 16'(index);
    record.crc_rem = 24'h5A0000 | 24'(qid << 12) | 24'(index);
    return record;
  endfunction

  // Records to hand over, in the order given
  job_t cpl_queue[$];

  initial begin
    cpl.valid = 1'b0;
    cpl.qid = '0;
    cpl.index = '0;
    cpl.record = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl.valid <= 1'b0;
    end else if (!cpl.valid || cpl.ready) begin
      if (cpl_queue.size() != 0) begin
        job_t job;
        cpl_t record;
        job = cpl_queue.pop_front();
        record = make_record(job.qid, job.index);
        // Junk in the reserved words must not reach memory
        record.reserved = {5{32'hDEAD_BEEF}};
        record.w1_rsvd = 4'hF;
        cpl.valid <= 1'b1;
        cpl.qid <= QueueWidth'(job.qid);
        cpl.index <= RingIndexWidth'(job.index);
        cpl.record <= record;
      end else begin
        cpl.valid <= 1'b0;
      end
    end
  end

  task automatic complete(input int qid, input int index);
    int found = -1;
    foreach (jobs[i]) begin
      if (jobs[i].qid == qid && jobs[i].index == index) found = i;
    end
    check(found >= 0, $sformatf("job %0d/%0d was fetched", qid, index));
    if (found >= 0) begin
      cpl_queue.push_back(jobs[found]);
      jobs.delete(found);
    end
  endtask

  task automatic complete_all(input int qid);
    job_t keep[$];
    foreach (jobs[i]) begin
      if (jobs[i].qid == qid) cpl_queue.push_back(jobs[i]);
      else keep.push_back(jobs[i]);
    end
    jobs = keep;
  endtask

  // Queue reset flush in the scheduler model
  int reset_delay = 12;
  always @(posedge clk) begin
    if (!rst_n) begin
      qctl.qreset_done <= '0;
      reset_seen <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (!qctl.qreset_req[q]) begin
          qctl.qreset_done[q] <= 1'b0;
        end else if (!qctl.qreset_done[q]) begin
          job_t keep[$];
          reset_seen[q] <= 1'b1;
          foreach (jobs[i]) if (jobs[i].qid != q) keep.push_back(jobs[i]);
          jobs = keep;
          if ($urandom_range(reset_delay) == 0) qctl.qreset_done[q] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    qctl.idle <= (jobs.size() == 0) && (cpl_queue.size() == 0);
  end

  // Completion DMA model: one request at a time, done after a latency. A write
  // to an address in held_addr gets no response while it stays there. An abort
  // with the write outstanding retires its ID until that response comes, and
  // with both IDs retired no request is taken.
  logic [255:0] mem[logic [AddrWidth-1:0]];
  logic [AddrWidth-1:0] write_log[$];
  bit error_addr[logic [AddrWidth-1:0]];
  bit held_addr[logic [AddrWidth-1:0]];
  int dma_ready_percent = 100;
  int dma_latency = 6;

  logic dma_active;
  logic dma_have_data;
  logic [AddrWidth-1:0] dma_addr;
  int dma_wait;
  logic dma_id;
  logic [1:0] id_retired;
  logic [AddrWidth-1:0] retired_addr[2];
  logic dma_held;
  logic dma_response;
  int aborts = 0;
  int dat_roll;

  assign cpl_wr.req_ready = rst_n && !dma_active && (id_retired != 2'b11);
  assign cpl_wr.busy = dma_active;
  assign cpl_wr.axi_pending = dma_active && dma_have_data;
  assign dma_held = held_addr.exists(dma_addr);
  assign dma_response = dma_active && dma_have_data && (dma_wait == 0) && !dma_held;
  assign cpl_wr.axi_beat = dma_response;

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_active <= 1'b0;
      dma_have_data <= 1'b0;
      dma_id <= 1'b0;
      id_retired <= '0;
      cpl_wr.dat_ready <= 1'b0;
      cpl_wr.done <= 1'b0;
      cpl_wr.done_error <= 1'b0;
    end else begin
      cpl_wr.done <= 1'b0;
      cpl_wr.done_error <= 1'b0;
      dat_roll = $urandom_range(99);
      cpl_wr.dat_ready <= dma_active && !dma_have_data && !cpl_wr.abort
          && (dat_roll < dma_ready_percent);
      for (int id = 0; id < 2; id++) begin
        if (id_retired[id] && !held_addr.exists(retired_addr[id])) id_retired[id] <= 1'b0;
      end
      if (cpl_wr.req_valid && cpl_wr.req_ready) begin
        dma_active <= 1'b1;
        dma_have_data <= 1'b0;
        dma_addr <= cpl_wr.req_addr;
        dma_id <= id_retired[0];
        check_eq(cpl_wr.req_len, 32, "completion request length");
        dma_wait <= dma_latency;
      end else if (dma_active && cpl_wr.abort) begin
        aborts++;
        dma_active <= 1'b0;
        if (dma_have_data) begin
          id_retired[dma_id]   <= 1'b1;
          retired_addr[dma_id] <= dma_addr;
        end
      end else if (dma_active) begin
        if (cpl_wr.dat_valid && cpl_wr.dat_ready) begin
          dma_have_data <= 1'b1;
          check(cpl_wr.dat_last && cpl_wr.dat_count == 32, "completion beat is full and last");
          if (!error_addr.exists(dma_addr)) mem[dma_addr] = cpl_wr.dat_data;
          write_log.push_back(dma_addr);
        end else if (dma_have_data) begin
          if (dma_response) begin
            cpl_wr.done <= 1'b1;
            cpl_wr.done_error <= error_addr.exists(dma_addr);
            if (error_addr.exists(dma_addr)) error_addr.delete(dma_addr);
            dma_active <= 1'b0;
          end else if (dma_wait != 0) begin
            dma_wait <= dma_wait - 1;
          end
        end
      end
    end
  end

  // Interleaver table model, both banks (0 binary, 1 double-binary): validation takes
  // CommitCycles, and a commit writes the entry of the bank it names
  il_entry_t table_entry[2][TableEntries];
  logic table_ok[2][TableEntries];
  logic table_cf[2][TableEntries];
  int commit_pulses = 0;
  int busy_left;
  logic [TableIndexWidth-1:0] commit_at;
  logic commit_at_bank;
  il_entry_t commit_value;

  function automatic logic entry_ok(input il_entry_t entry);
    return entry.p[0];
  endfunction

  function automatic logic entry_cf(input il_entry_t entry);
    return !entry.q[0][0];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl.commit_busy <= 1'b0;
      busy_left <= 0;
    end else begin
      if (tbl.commit_valid) begin
        commit_pulses++;
        check(!tbl.commit_busy, "commit issued while busy");
        tbl.commit_busy <= 1'b1;
        busy_left <= CommitCycles;
        commit_at <= tbl.commit_index;
        commit_at_bank <= tbl.commit_bank;
        commit_value <= tbl.commit_entry;
      end else if (tbl.commit_busy) begin
        if (busy_left == 1) begin
          tbl.commit_busy <= 1'b0;
          table_entry[commit_at_bank][commit_at] <= commit_value;
          table_ok[commit_at_bank][commit_at] <= entry_ok(commit_value);
          table_cf[commit_at_bank][commit_at] <= entry_cf(commit_value);
        end
        busy_left <= busy_left - 1;
      end
    end
    begin
      tbl.rb_entry <= table_entry[tbl.rb_bank][tbl.rb_index];
      tbl.rb_ok <= table_ok[tbl.rb_bank][tbl.rb_index];
      tbl.rb_cf <= table_cf[tbl.rb_bank][tbl.rb_index];
    end
  end

  initial begin
    for (int i = 0; i < TableEntries; i++) begin
      table_entry[0][i] = '0;
      table_entry[0][i].p = IlWidth'(i * 3 + 1);
      table_ok[0][i] = 1'b1;
      table_cf[0][i] = 1'b1;
      // The double-binary bank resets to other values, so a read of the wrong bank shows
      table_entry[1][i] = '0;
      table_entry[1][i].p = IlWidth'(i * 5 + 3);
      table_entry[1][i].q[2] = IlWidth'(i + 100);
      table_ok[1][i] = 1'b1;
      table_cf[1][i] = 1'b1;
    end
  end

  // Reset with model state cleared
  task automatic do_reset();
    rst_n <= 1'b0;
    jobs.delete();
    fetch_log.delete();
    cpl_queue.delete();
    write_log.delete();
    mem.delete();
    error_addr.delete();
    held_addr.delete();
    fetch_ready_percent = after_reset_fetch_percent;
    after_reset_fetch_percent = 100;
    dma_ready_percent = 100;
    dma_latency = 6;
    wr_abandoned <= '0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(1);
  endtask

  // Ring set-up
  function automatic logic [AddrWidth-1:0] dq_base(input int q);
    return 48'h1234_0000_0000 + 48'(q) * 48'h10_0000;
  endfunction

  function automatic logic [AddrWidth-1:0] cq_base(input int q);
    return 48'h0800_4000_0000 + 48'(q) * 48'h1_0000;
  endfunction

  task automatic setup_queue(input int q, input int dq_size, input int cq_size);
    wr(qreg(q, QrDqBaseLo), dq_base(q) [31:0]);
    wr(qreg(q, QrDqBaseHi), 32'(dq_base(q) [47:32]));
    wr(qreg(q, QrDqSize), dq_size);
    wr(qreg(q, QrCqBaseLo), cq_base(q) [31:0]);
    wr(qreg(q, QrCqBaseHi), 32'(cq_base(q) [47:32]));
    wr(qreg(q, QrCqSize), cq_size);
  endtask

  task automatic wait_fetches(input int count, input int limit);
    int waited = 0;
    while (fetch_log.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic wait_writes(input int count, input int limit);
    int waited = 0;
    while (write_log.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic check_written(input int q, input int slot, input int index);
    logic [AddrWidth-1:0] addr;
    cpl_t expected;
    addr = cq_base(q) + 48'(slot) * 48'd32;
    expected = make_record(q, index);
    expected.index = RingIndexWidth'(index);
    check(mem.exists(addr), $sformatf("record of queue %0d at slot %0d written", q, slot));
    if (mem.exists(addr)) begin
      check_eq(mem[addr][63:0], expected[63:0], $sformatf("record q%0d slot %0d words 0-1", q, slot
               ));
      check_eq(mem[addr][255:64], expected[255:64], $sformatf(
               "record q%0d slot %0d words 2-7", q, slot));
    end
  endtask

  task automatic finish_test(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  `include "tb_regs_tests.svh"
  `include "tb_regs_header.svh"

  initial begin
    wr_abandoned = '0;
    do_reset();
    run_tests();
    $display("%0d decoders: %0d passed, %0d failed", NumSiso, passed, failed);
    if (failed != 0) $fatal(1, "unit test failed");
    $finish;
  end
endmodule
