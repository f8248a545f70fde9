// Firmware model, scoreboard and tests of the top-level testbench
package wk_top_env_pkg;
  import wk_pkg::*;
  import wk_top_pkg::*;

  // Internal state probe, set by its bind in the RTL build and null at gate level
  virtual wk_top_probe_if top_probe;

  // AXI4-Lite master with read32 and write32
  class wk_top_lite;
    virtual wk_top_if vif;

    // Largest random delay before a channel starts, 0 for exact timing
    int delay_max = 3;

    // Edge of the last address handshake of each direction
    longint unsigned ar_cycle;
    longint unsigned aw_cycle;

    semaphore read_lock;
    semaphore write_lock;

    function new(virtual wk_top_if vif);
      this.vif   = vif;
      read_lock  = new(1);
      write_lock = new(1);
    endfunction

    function void idle();
      vif.awvalid = 1'b0;
      vif.wvalid  = 1'b0;
      vif.bready  = 1'b0;
      vif.arvalid = 1'b0;
      vif.rready  = 1'b0;
      vif.awaddr  = '0;
      vif.awprot  = '0;
      vif.wdata   = '0;
      vif.wstrb   = '0;
      vif.araddr  = '0;
      vif.arprot  = '0;
    endfunction

    function int pick_delay();
      return delay_max > 0 ? $urandom_range(delay_max) : 0;
    endfunction

    // Drives after the current edge, so the first handshake can come at the next one
    task read32(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      read_lock.get();
      repeat (pick_delay()) @(posedge vif.clk);
      vif.arvalid <= 1'b1;
      vif.araddr  <= addr;
      vif.arprot  <= 3'($urandom_range(7));
      do @(posedge vif.clk); while (!vif.arready);
      ar_cycle = vif.edges;
      vif.arvalid <= 1'b0;
      vif.rready  <= 1'b1;
      do @(posedge vif.clk); while (!vif.rvalid);
      data = vif.rdata;
      resp = vif.rresp;
      vif.rready <= 1'b0;
      read_lock.put();
    endtask

    task write32(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp,
                 input logic [3:0] strb = 4'hF);
      int aw_delay = pick_delay();
      int w_delay = pick_delay();
      bit aw_done = 1'b0;
      bit w_done = 1'b0;
      write_lock.get();
      // AW and W run side by side, each after its own delay
      while (!(aw_done && w_done)) begin
        if (!aw_done && aw_delay == 0) begin
          vif.awvalid <= 1'b1;
          vif.awaddr  <= addr;
          vif.awprot  <= 3'($urandom_range(7));
        end
        if (!w_done && w_delay == 0) begin
          vif.wvalid <= 1'b1;
          vif.wdata  <= data;
          vif.wstrb  <= strb;
        end
        @(posedge vif.clk);
        if (!aw_done && aw_delay == 0 && vif.awvalid && vif.awready) begin
          aw_done  = 1'b1;
          aw_cycle = vif.edges;
          vif.awvalid <= 1'b0;
        end
        if (!w_done && w_delay == 0 && vif.wvalid && vif.wready) begin
          w_done = 1'b1;
          vif.wvalid <= 1'b0;
        end
        if (aw_delay > 0) aw_delay--;
        if (w_delay > 0) w_delay--;
      end
      vif.bready <= 1'b1;
      do @(posedge vif.clk); while (!vif.bvalid);
      resp = vif.bresp;
      vif.bready <= 1'b0;
      write_lock.put();
    endtask
  endclass

  class wk_top_env;
    virtual wk_top_if vif;
    wk_top_lite lite;
    int num_siso;

    localparam int RecordWords = CplBytes / 4;
    localparam addr_t RingRegion = 48'h0000_8000_0000;

    function new(virtual wk_top_if vif, int num_siso);
      this.vif = vif;
      this.num_siso = num_siso;
      lite = new(vif);
    endfunction

    // Results
    int passed;
    int failed;
    string test_name;

    function void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        $display("[%0d] ERROR %s", cycle, what);
      end
    endfunction

    function void note(string what);
      $display("[%0d] %s", cycle, what);
    endfunction

    // Interleaver table as the firmware has set it
    int tbl_p[TableEntries];
    int tbl_q[TableEntries][4];
    bit tbl_ok[TableEntries];
    int db_tbl_p[TableEntries];
    int db_tbl_q[TableEntries][4];
    bit db_tbl_ok[TableEntries];

    function void tbl_reset();
      for (int i = 0; i < TableEntries; i++) begin
        int p, q0, q1, q2, q3;
        int rc = wk_top_tbl_default(i, p, q0, q1, q2, q3);
        tbl_p[i] = p;
        tbl_q[i] = '{q0, q1, q2, q3};
        tbl_ok[i] = rc >= 0;
        rc = wk_top_db_tbl_default(i, p, q0, q1, q2, q3);
        db_tbl_p[i] = p;
        db_tbl_q[i] = '{q0, q1, q2, q3};
        db_tbl_ok[i] = rc >= 0;
      end
    endfunction

    // Entry of a job of either code, from the bank that its CODE bit selects
    function void table_entry(bit code, int index, output int p, output int q[4]);
      p = code ? db_tbl_p[index] : tbl_p[index];
      q = code ? db_tbl_q[index] : tbl_q[index];
    endfunction

    function bit table_ok(bit code, int index);
      return code ? db_tbl_ok[index] : tbl_ok[index];
    endfunction

    // Circular buffer length of a code
    function int ncb(int k, bit code = 1'b0);
      return code ? 3 * k : 3 * k + 12;
    endfunction

    // Double-binary blocks whose K is a multiple of 448 have no circulation state
    function bit db_refused(int k);
      return k % DbNoCirculationK == 0;
    endfunction

    // Prefix of the double-binary lines of the log, empty for the binary code
    function string code_label(bit code);
      string label = "";
      if (code) label = "double-binary ";
      return label;
    endfunction

    // Share of double-binary jobs in the random generators, 0 for binary traffic alone
    int db_pct = 0;

    function bit pick_code(int k);
      if (db_pct == 0) return 1'b0;
      return $urandom_range(99) < db_pct && !db_refused(k);
    endfunction

    // Burst LLR units per nat. The correction table of log-MAP mode assumes 4 (interface
    // specification, Descriptor), and the max-log jobs keep the scale they have always had.
    localparam real LlrScaleMaxLog = 2.0;
    localparam real LlrScaleLogMap = 4.0;

    // Share of log-MAP decode jobs, 0 for max-log traffic alone. The random draw is taken only
    // between 1 and 99, so the max-log runs keep their seeds.
    int lm_pct = 0;

    function bit pick_log_map();
      if (lm_pct <= 0) return 1'b0;
      if (lm_pct >= 100) return 1'b1;
      return $urandom_range(99) < lm_pct;
    endfunction

    // Mode of a new decode job: 0 max-log, 1 log-MAP, -1 drawn from lm_pct
    function bit job_mode(int mode);
      return mode < 0 ? pick_log_map() : mode != 0;
    endfunction

    // Share of decode jobs with EXPORT, 0 for none. As with lm_pct, no random draw is taken at
    // 0, so the runs without exports keep their seeds.
    int se_pct = 0;

    function bit pick_export();
      if (se_pct <= 0) return 1'b0;
      if (se_pct >= 100) return 1'b1;
      return $urandom_range(99) < se_pct;
    endfunction

    // Register access
    task reg_write(input int addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
      logic [1:0] resp;
      lite.write32(16'(addr), data, resp, strb);
      if (resp != AxiRespOkay) check(0, $sformatf("write of 0x%03h got response %0d", addr, resp));
    endtask

    task reg_read(input int addr, output logic [31:0] data);
      logic [1:0] resp;
      lite.read32(16'(addr), data, resp);
      if (resp != AxiRespOkay) check(0, $sformatf("read of 0x%03h got response %0d", addr, resp));
    endtask

    function int qreg(int q, logic [7:0] offset);
      return int'(QueuePageBase) + q * int'(QueuePageStride) + int'(offset);
    endfunction

    // Queue state of the firmware
    addr_t dq_base[NumQueues];
    addr_t cq_base[NumQueues];
    int dq_size[NumQueues];
    int cq_size[NumQueues];
    int dq_tail[NumQueues];
    int cq_cons[NumQueues];
    bit queue_polled[NumQueues];
    wk_top_job pending[NumQueues][$];
    wk_top_job finished[$];
    int nwin;

    bit service_on;
    bit service_busy;
    int poll_gap = 16;

    task queue_setup(input int q, input int size, input int prio = 32'h100,
                     input int coal_count = 1, input int coal_timer = 0,
                     input int int_mask = 32'hF);
      dq_base[q] = RingRegion + addr_t'(q) * 48'h0010_0000 + (q[0] ? 48'h0001_0000_0000 : 48'h0);
      cq_base[q] = dq_base[q] + 48'h0008_0000;
      dq_size[q] = size;
      cq_size[q] = size;
      dq_tail[q] = 0;
      cq_cons[q] = 0;
      allow(cq_base[q], size * CplBytes);
      note($sformatf(
           "queue %0d: rings of %0d entries at %012h and %012h", q, size, dq_base[q], cq_base[q]));
      reg_write(qreg(q, QrCtrl), 0);
      reg_write(qreg(q, QrDqBaseLo), dq_base[q][31:0]);
      reg_write(qreg(q, QrDqBaseHi), 32'(dq_base[q][47:32]));
      reg_write(qreg(q, QrDqSize), size);
      reg_write(qreg(q, QrCqBaseLo), cq_base[q][31:0]);
      reg_write(qreg(q, QrCqBaseHi), 32'(cq_base[q][47:32]));
      reg_write(qreg(q, QrCqSize), size);
      reg_write(qreg(q, QrPrio), prio);
      reg_write(qreg(q, QrCoalCount), coal_count);
      reg_write(qreg(q, QrCoalTimer), coal_timer);
      reg_write(qreg(q, QrIntMask), int_mask);
      reg_write(qreg(q, QrCtrl), 1);
      queue_polled[q] = 1'b1;
    endtask

    // Queue reset timed to a cycle of the design. The address goes out first, and the caller
    // then hands over the data at a falling edge, so the write lands at the next rising edge.
    // Other writes must wait meanwhile, because the block pairs any data with this address.
    virtual wk_top_probe_if probe;

    task qreset_arm(input int q);
      lite.write_lock.get();
      @(negedge vif.clk);
      vif.awvalid = 1'b1;
      vif.awaddr  = 16'(qreg(q, QrCtrl));
      vif.awprot  = '0;
      while (!vif.awready) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.awvalid = 1'b0;
    endtask

    // Called at a falling edge; the B response is taken in the background
    task qreset_fire();
      check(vif.wready === 1'b1, "register port ready for the timed reset data");
      vif.wvalid = 1'b1;
      vif.wdata  = 32'h2;
      vif.wstrb  = 4'hF;
      fork
        begin
          @(negedge vif.clk);
          vif.wvalid = 1'b0;
          vif.bready = 1'b1;
          while (vif.bvalid !== 1'b1) @(negedge vif.clk);
          @(negedge vif.clk);
          vif.bready = 1'b0;
          lite.write_lock.put();
        end
      join_none
    endtask

    task block_enable();
      logic [31:0] caps;
      reg_read(RegCaps, caps);
      nwin = int'(caps[7:0]);
      reg_write(RegCtrl, 1);
    endtask

    // Posts one descriptor, waiting for room in the ring
    task post(input wk_top_job job);
      int q = job.queue;
      logic [31:0] head;
      longint unsigned start = cycle;
      reg_read(qreg(q, QrDqHead), head);
      while ((dq_tail[q] + 1) % dq_size[q] == int'(head[11:0])) begin
        repeat (32) @(posedge vif.clk);
        reg_read(qreg(q, QrDqHead), head);
        if (cycle - start > 200_000) begin
          check(0, $sformatf("descriptor ring of queue %0d stays full", q));
          return;
        end
      end
      job.index = dq_tail[q];
      job.posted_cycle = cycle;
      job.cpl_addr = record_addr(q, job.index);
      job.cpl_known = 1'b1;
      cpl_waiting.push_back(job);
      if (job.harq) harq_posted.push_back(job);
      for (int w = 0; w < DescBytes / 4; w++) begin
        mem_write_word(dq_base[q] + addr_t'(job.index * DescBytes + 4 * w), job.word(w));
      end
      pending[q].push_back(job);
      posted[q]++;
      dq_tail[q] = (dq_tail[q] + 1) % dq_size[q];
      reg_write(qreg(q, QrDqTail), dq_tail[q]);
    endtask

    function addr_t record_addr(int q, int index);
      return cq_base[q] + addr_t'(index * CplBytes);
    endfunction

    // Compares one completion record and the output bytes with the job
    function void check_record(int q, int index);
      logic [31:0] seen[RecordWords];
      logic [31:0] want[RecordWords];
      logic [31:0] mask0;
      wk_top_job job;
      string where;
      int bad_bytes = 0;
      for (int w = 0; w < RecordWords; w++)
      seen[w] = mem_read_word(record_addr(q, index) + addr_t'(4 * w));
      if (pending[q].size() == 0) begin
        check(0, $sformatf("record q%0d[%0d] %08h with no job pending", q, index, seen[0]));
        return;
      end
      job = pending[q].pop_front();
      job.done = 1'b1;
      job.done_cycle = cycle;
      for (int w = 0; w < RecordWords; w++) job.record[w*32+:32] = seen[w];
      note($sformatf("record %s: %08h %08h %06h", job.name(), seen[0], seen[1], seen[2]));
      finished.push_back(job);
      want = '{default: 32'h0};
      want[0] = {job.half_iters, job.detail, job.flags, job.status};
      want[1] = {4'd0, 12'(job.index), job.expect_tag ? job.tag : 16'h0};
      want[2] = {8'd0, job.crc_rem};
      mask0 = {8'hFF, 8'hFF, job.flag_mask, 8'hFF};
      where = job.name();
      check((seen[0] & mask0) === (want[0] & mask0), $sformatf(
            "%s: word 0 %08h, expected %08h (status, flags, detail, half-iterations)",
            where,
            seen[0],
            want[0]
            ));
      for (int w = 1; w < RecordWords; w++) begin
        check(seen[w] === want[w], $sformatf(
              "%s: word %0d %08h, expected %08h", where, w, seen[w], want[w]));
      end
      if (job.check_output) begin
        for (int i = 0; i < job.out_bytes; i++) begin
          addr_t addr = job.out_addr + addr_t'(i);
          if (!mem_byte_written(addr) || mem_read_byte(addr) !== job.expect_out[i]) begin
            if (bad_bytes < 4) begin
              note($sformatf(
                   "%s: output byte %0d is %02h (written %0b), expected %02h",
                   where,
                   i,
                   mem_read_byte(
                       addr
                   ),
                   mem_byte_written(
                       addr
                   ),
                   job.expect_out[i]
                   ));
            end
            bad_bytes++;
          end
        end
        check(bad_bytes == 0, $sformatf(
              "%s: %0d of %0d output bytes wrong", where, bad_bytes, job.out_bytes));
      end
      if (job.rec_check) check_harq_record(job);
      if (job.export_soft) check_soft(job);
    endfunction

    // Records written into a ring never overtake the firmware
    int consumed[NumQueues];
    int posted[NumQueues];
    bit queue_was_reset;

    function void check_ring(int q);
      int written = records_written_since(q, 0);
      if (written - consumed[q] > cq_size[q] - 1)
        check(0, $sformatf(
              "queue %0d: %0d records written, %0d consumed, ring of %0d overflows",
              q,
              written,
              consumed[q],
              cq_size[q]
              ));
    endfunction

    // Descriptors read at the port for a queue, counted in bytes
    function int descriptor_reads(int q);
      longint unsigned bytes = 0;
      foreach (ar_events[i]) begin
        if (ar_events[i].addr >= dq_base[q] &&
            ar_events[i].addr < dq_base[q] + addr_t'(dq_size[q] * DescBytes))
          bytes += longint'((ar_events[i].len + 1) * BeatBytes);
      end
      return int'(bytes / DescBytes);
    endfunction

    // Queue of each descriptor fetch after a cycle, in the order of the reads
    function void fetch_order(longint unsigned since, ref int order[$]);
      order.delete();
      foreach (ar_events[i]) begin
        if (ar_events[i].cycle < since) continue;
        for (int q = 0; q < NumQueues; q++) begin
          if (dq_size[q] != 0 && ar_events[i].addr >= dq_base[q] &&
              ar_events[i].addr < dq_base[q] + addr_t'(dq_size[q] * DescBytes) &&
              (ar_events[i].addr - dq_base[q]) % DescBytes == 0)
            order.push_back(q);
        end
      end
    endfunction

    // Firmware state of a queue after its reset
    function void queue_cleared(int q);
      for (int i = cpl_waiting.size() - 1; i >= 0; i--) begin
        if (cpl_waiting[i].queue == q) begin
          cpl_waiting[i].dropped = cycle;
          cpl_waiting.delete(i);
        end
      end
      pending[q].delete();
      dq_tail[q] = 0;
      cq_cons[q] = 0;
      consumed[q] = records_written_since(q, 0);
      queue_was_reset = 1'b1;
    endfunction

    // Reads new records of every polled queue and hands back the slots
    task poll_once();
      for (int q = 0; q < NumQueues; q++) begin
        logic [31:0] prod;
        if (!service_on || !queue_polled[q] || pending[q].size() == 0) continue;
        reg_read(qreg(q, QrCqProd), prod);
        check_ring(q);
        if (int'(prod[11:0]) != cq_cons[q]) begin
          while (cq_cons[q] != int'(prod[11:0])) begin
            check_record(q, cq_cons[q]);
            cq_cons[q] = (cq_cons[q] + 1) % cq_size[q];
            consumed[q]++;
          end
          reg_write(qreg(q, QrCqCons), cq_cons[q]);
        end
      end
    endtask

    task service_loop();
      forever begin
        @(posedge vif.clk);
        if (service_on && vif.rst_n) begin
          service_busy = 1'b1;
          poll_once();
          service_busy = 1'b0;
          repeat (poll_gap) @(posedge vif.clk);
        end
      end
    endtask

    function int jobs_pending();
      int count = 0;
      for (int q = 0; q < NumQueues; q++) if (queue_polled[q]) count += pending[q].size();
      return count;
    endfunction

    // Waits until every polled queue has all its records
    task wait_done(input longint unsigned limit);
      longint unsigned start = cycle;
      while (jobs_pending() != 0 && cycle - start < limit) @(posedge vif.clk);
      if (jobs_pending() != 0) begin
        check(0, $sformatf("%0d jobs without a record after %0d cycles", jobs_pending(), limit));
        for (int q = 0; q < NumQueues; q++) begin
          foreach (pending[q][i]) note($sformatf("  waiting: %s", pending[q][i].name()));
        end
      end
    endtask

    task service_stop();
      service_on = 1'b0;
      while (service_busy) @(posedge vif.clk);
    endtask

    // Cycle of the B response that wrote a record, 0 when none was seen
    function longint unsigned record_cycle(int q, int index);
      addr_t line = record_addr(q, index) >> 5;
      longint unsigned found = 0;
      foreach (b_events[i]) begin
        if ((b_events[i].addr >> 5) == line && b_events[i].resp == AxiRespOkay)
          found = b_events[i].cycle;
      end
      return found;
    endfunction

    function int records_written_since(int q, longint unsigned since);
      int count = 0;
      foreach (b_events[i]) begin
        if (b_events[i].cycle >= since && b_events[i].addr >= cq_base[q] &&
            b_events[i].addr < cq_base[q] + addr_t'(cq_size[q] * CplBytes))
          count++;
      end
      return count;
    endfunction

    // Job generation
    function int e_for_rate(int k, int rate, bit code = 1'b0);
      case (rate)
        0: return ncb(k, code);
        1: return 2 * k;
        2: return (3 * k + 1) / 2;
        3: return (4 * k + 2) / 3;
        default: return (6 * k + 4) / 5;
      endcase
    endfunction

    function real snr_for(int k, int e, real margin);
      return 10.0 * $log10(real'(k) / real'(e)) + margin;
    endfunction

    function wk_top_job new_job(int q, int k, int e, int rv, int max_iter, bit early_term,
                                int misalign = 0);
      wk_top_job job = new();
      job.queue = q;
      job.k = k;
      job.e = e;
      job.rv = rv;
      job.max_iter = max_iter;
      job.early_term = early_term;
      job.tag = 16'($urandom());
      job.pid = 8'($urandom());
      job.seq = 16'($urandom());
      job.out_bytes = (k - 24) / 8;
      job.in_addr = alloc(e, misalign);
      job.out_addr = alloc(job.out_bytes, (misalign * 7) % 32);
      return job;
    endfunction

    // A decode job with its burst in memory and its expected record and output
    function wk_top_job decode_job(int q, int k, int e, int rv, int max_iter, bit early_term,
                                   channel_e channel, real snr, int misalign = 0, bit code = 1'b0,
                                   int mode = -1);
      wk_top_job job = new_job(q, k, e, rv, max_iter, early_term, misalign);
      int index = k / KStep - 1;
      int rc;
      job.code = code;
      job.log_map = job_mode(mode);
      if (job.log_map) wk_top_llr_scale(LlrScaleLogMap);
      if (code) begin
        int p;
        int qe[4];
        table_entry(1'b1, index, p, qe);
        rc = wk_top_gen_code(
            1,
            k,
            rv,
            e,
            p,
            qe[0],
            qe[1],
            qe[2],
            qe[3],
            int'(channel),
            snr,
            int'($urandom()),
            max_iter,
            int'(early_term),
            nwin
        );
      end else begin
        rc = wk_top_gen(
            k,
            rv,
            e,
            tbl_p[index],
            tbl_q[index][0],
            tbl_q[index][1],
            tbl_q[index][2],
            tbl_q[index][3],
            int'(channel),
            snr,
            int'($urandom()),
            max_iter,
            int'(early_term),
            nwin
        );
      end
      wk_top_llr_scale(LlrScaleMaxLog);
      check(rc == e, $sformatf("model refused %s", job.name()));
      for (int i = 0; i < e; i++) mem_write_byte(job.in_addr + addr_t'(i), 8'(wk_top_llr(i)));
      job.expect_out = new[job.out_bytes];
      for (int i = 0; i < job.out_bytes; i++) job.expect_out[i] = 8'(wk_top_decoded(i));
      job.half_iters = 8'(wk_top_res(ResHalfIters));
      job.crc_rem = 24'(wk_top_res(ResCrcRem));
      job.status = wk_top_res(ResCrcPass) != 0 ? StatusOk : StatusCrcFail;
      job.flags = '0;
      job.flags[FlagCrcPass] = wk_top_res(ResCrcPass) != 0;
      job.flags[FlagIlConflict] = wk_top_res(ResConflict) != 0;
      job.detail = FieldNone;
      job.check_output = 1'b1;
      // A log-MAP job takes its expected results from the model's decode of the same buffer
      if (job.log_map) begin
        wk_top_cb_copy(hq_cb);
        expect_mode_decode(job);
      end
      allow(job.out_addr, job.out_bytes);
      se_attach(job, 1'b0);
      return job;
    endfunction

    // Turns a decode job into one that stops on a fault
    function void expect_fault(wk_top_job job, logic [7:0] status, logic [7:0] detail, bit decoded);
      job.status = status;
      job.detail = detail;
      job.check_output = 1'b0;
      job.flags = '0;
      if (decoded) begin
        job.flag_mask = ~(8'(1 << FlagCrcPass) | 8'(1 << FlagIlConflict));
      end else begin
        job.half_iters = '0;
        job.crc_rem = '0;
      end
    endfunction

    function wk_top_job random_decode(int q, int k);
      bit code = pick_code(k);
      int rate = $urandom_range(4);
      int e = e_for_rate(k, rate, code);
      int rv = $urandom_range(3);
      int roll = $urandom_range(19);
      channel_e channel = roll < 16 ? ChanAwgn : roll == 16 ? ChanRandom :
          roll == 17 ? ChanSaturated : roll == 18 ? ChanZero : ChanAwgn;
      real snr = snr_for(k, e, 1.5 + real'($urandom_range(30)) / 10.0);
      return decode_job(
          q,
          k,
          e,
          rv,
          $urandom_range(
              1, 6
          ),
          $urandom_range(
              1
          ),
          channel,
          snr,
          $urandom_range(
              63
          ),
          code
      );
    endfunction

    // Memory bus and register port settings
    task bus_setup(input int latency, input int backpressure, input int gaps, input int lite_delay);
      read_latency = latency;
      write_latency = latency / 4 + 1;
      backpressure_pct = backpressure;
      response_gap_pct = gaps;
      lite.delay_max = lite_delay;
    endtask

    task final_checks();
      int stray;
      longint unsigned seen;
      repeat (200) @(posedge vif.clk);
      if (vif.rst_n && jobs_pending() == 0) begin
        wait_released();
        wait_bits(RegStatus, 32'h1, 32'h1, 20_000, "block IDLE at the end", seen);
        read_check(RegWrDrain, 32'hF, 32'h0, "WR_DRAIN at the end");
      end
      if (!queue_was_reset) begin
        for (int q = 0; q < NumQueues; q++) begin
          check(descriptor_reads(q) == posted[q], $sformatf(
                "queue %0d: %0d descriptor reads for %0d descriptors posted",
                q,
                descriptor_reads(
                    q
                ),
                posted[q]
                ));
        end
      end
      stray = stray_writes();
      check(stray == 0, $sformatf("%0d bytes written outside every output buffer and ring", stray));
      stray = soft_strays();
      check(stray == 0, $sformatf("%0d soft-output bursts outside their buffers", stray));
      check(check_errors == 0, $sformatf("%0d checker failures", check_errors));
    endtask


    // Soft-output export

    byte se_soft[NcbMax];
    byte unsigned se_payload[KMax/8];
    bit se_armed;
    int se_armed_misalign;

    // Stored LLRs of the record that the next combining export job reads, in circular-buffer
    // order, when the job builder has kept them
    byte se_stored[NcbMax];
    bit se_stored_kept;

    function void se_keep_stored(int k, bit code);
      for (int i = 0; i < ncb(k, code); i++) se_stored[i] = byte'(hq_record[SbHeaderBytes+i]);
      se_stored_kept = 1'b1;
    endfunction

    // Makes the next decode job built by decode_job or harq_job an export job, with its soft
    // output misaligned by the given bytes (drawn when negative)
    function void se_arm(int misalign = -1);
      se_armed = 1'b1;
      se_armed_misalign = misalign;
    endfunction

    // Called by the job builders while the model still holds the job's buffers: hq_cb and
    // hq_llr for a HARQ job, the generator's own for the others
    function void se_attach(wk_top_job job, bit from_harq);
      int misalign = -1;
      bit kept = se_stored_kept && from_harq;
      se_stored_kept = 1'b0;
      if (job.opcode != OpDecode) return;
      if (se_armed) begin
        se_armed = 1'b0;
        misalign = se_armed_misalign;
      end else if (!pick_export()) begin
        return;
      end
      if (!from_harq) begin
        wk_top_cb_copy(hq_cb);
        for (int i = 0; i < job.e; i++) hq_llr[i] = byte'(wk_top_llr(i));
      end else if (kept || !job.rec_written) begin
        // Without a write-back hq_record still holds the record that the job reads
        if (!kept) se_keep_stored(job.k, job.code);
        se_stored_kept = 1'b1;
      end
      make_export(job, misalign);
      se_stored_kept = 1'b0;
    endfunction

    function int sat31(int value);
      return value > 31 ? 31 : value < -31 ? -31 : value;
    endfunction

    // Bytes of a combining job whose stored LLR and burst LLR (saturated on entry) sum past the
    // combined limit. The sum saturated must be the LLR that the decoder reads.
    function void se_mark_saturated(wk_top_job job);
      int bad = 0;
      job.soft_saturated.delete();
      if (!job.combine || job.flags[FlagSbDiscarded] || !se_stored_kept) return;
      for (int j = 0; j < job.e; j++) begin
        int p = soft_position(job, j);
        int sum = int'(se_stored[p]) + sat31(int'(hq_llr[j]));
        if (sat31(sum) != int'(hq_cb[p])) bad++;
        if (sum > 31 || sum < -31) job.soft_saturated.push_back(j);
      end
      check(bad == 0, $sformatf(
            "%s: %0d combined LLRs of the model differ from the stored LLR plus the burst LLR",
            job.name(),
            bad
            ));
    endfunction

    // Circular-buffer position of soft-output byte j
    function int soft_position(wk_top_job job, int j);
      int length = ncb(job.k, job.code);
      return (job.rv * length / 4 + j) % length;
    endfunction

    // Turns a decode job into an export job whose expected soft output the model computes from
    // the buffer its decoder reads (hq_cb) and its raw burst (hq_llr)
    function void make_export(wk_top_job job, int misalign = -1);
      int index = job.k / KStep - 1;
      int p;
      int q[4];
      int half_iters;
      int crc_pass;
      int crc_rem;
      int conflict;
      int rc;
      int bad = 0;
      if (misalign < 0) misalign = $urandom_range(63);
      job.export_soft = 1'b1;
      job.soft_addr = alloc(job.e, misalign);
      job.soft_check = 1'b1;
      allow(job.soft_addr, job.e);
      soft_region(job.soft_addr, job.e);

      // Watched at the port from here on
      job.soft_watched = 1'b1;
      soft_jobs.push_back(job);
      se_mark_saturated(job);
      table_entry(job.code, index, p, q);
      rc = wk_top_se_expect(
          int'(job.code),
          int'(job.log_map),
          job.k,
          nwin,
          p,
          q[0],
          q[1],
          q[2],
          q[3],
          job.max_iter,
          int'(job.early_term),
          job.rv,
          job.e,
          hq_cb,
          hq_llr,
          se_payload,
          se_soft,
          half_iters,
          crc_pass,
          crc_rem,
          conflict
      );
      check(rc >= 0, $sformatf("model refused the export decode of %s", job.name()));
      job.expect_soft = new[job.e];
      foreach (job.expect_soft[j]) begin
        job.expect_soft[j] = 8'(se_soft[j]);
        if (se_soft[j] < -31 || se_soft[j] > 31 ||
            (!job.code && soft_position(job, j) >= 3 * job.k && se_soft[j] != 0))
          bad++;
      end
      check(bad == 0, $sformatf(
            "%s: %0d soft-output bytes of the model outside [-31, 31] or nonzero at the tail",
            job.name(),
            bad
            ));
      bad = 0;

      // The export changes nothing else of the decode
      foreach (job.expect_out[i]) if (job.expect_out[i] != se_payload[i]) bad++;
      check(bad == 0 && 8'(half_iters) == job.half_iters && 24'(crc_rem) == job.crc_rem &&
                (crc_pass != 0) == job.flags[FlagCrcPass], $sformatf(
            "%s: the model's export decode differs from its decode (%0d payload bytes, %0d half-iterations)",
            job.name(),
            bad,
            half_iters
            ));
    endfunction

    // Moves the soft-output buffer of a job, for jobs at the ends of the address space. An
    // earlier job may have used the same bytes, so they start unwritten.
    function void soft_move(wk_top_job job, addr_t addr);
      job.soft_addr = addr;
      allow(addr, job.e);
      soft_region(addr, job.e);
      mem_forget(addr, job.e);
    endfunction

    function logic [7:0] soft_read(wk_top_job job, int j);
      return mem_read_byte(job.soft_addr + addr_t'(j));
    endfunction

    // Write-log entries of a job's soft output, in AW order: every logged burst since the job
    // was posted whose strobes reach into its buffer
    function void soft_bursts(wk_top_job job, ref int list[$]);
      longint lo = longint'(job.soft_addr);
      longint hi = lo + longint'(job.e);
      list.delete();
      foreach (wr_log[i]) begin
        if (wr_log[i].aw_cycle < job.posted_cycle || wr_log[i].first < 0) continue;
        if (wr_log[i].last >= lo && wr_log[i].first < hi) list.push_back(i);
      end
    endfunction

    // Last B response of a job's soft output, 0 when none
    function longint unsigned soft_last_response(wk_top_job job);
      int list[$];
      longint unsigned last = 0;
      soft_bursts(job, list);
      foreach (list[n]) if (wr_log[list[n]].b_cycle > last) last = wr_log[list[n]].b_cycle;
      return last;
    endfunction

    // AW handshake of the write that carried a job's completion record, 0 when none
    function longint unsigned record_aw_cycle(wk_top_job job);
      addr_t line = record_addr(job.queue, job.index) >> 5;
      longint unsigned written = record_cycle(job.queue, job.index);
      longint unsigned found = 0;
      if (written == 0) written = cycle;
      foreach (aw_events[i]) begin
        if ((aw_events[i].addr >> 5) == line && aw_events[i].cycle <= written)
          found = aw_events[i].cycle;
      end
      return found;
    endfunction

    // Scoreboard of a finished export job: the bytes against the model after a decode, the
    // writes inside the buffer, in two pieces and before the completion record
    function void check_soft(wk_top_job job);
      longint lo = longint'(job.soft_addr);
      longint hi = lo + longint'(job.e);
      int length = ncb(job.k, job.code);
      int k0 = job.rv * length / 4;
      int split = length - k0;
      bit wraps = k0 + job.e > length;
      bit decoded = job.status == StatusOk || job.status == StatusCrcFail;
      bit unwrapped_seen = 1'b0;
      longint next_byte[2] = '{-1, -1};
      longint covered = 0;
      longint unsigned completion = record_aw_cycle(job);
      longint unsigned last_response = 0;
      int open_bursts = 0;
      int list[$];
      string where = job.name();
      soft_bursts(job, list);

      // The port checks took this record for this job
      check(job.record_aw != 0 && job.record_accepted == completion, $sformatf(
            "%s: record address taken at %0d, the port checks matched the job to one at %0d",
            where,
            completion,
            job.record_accepted
            ));

      foreach (list[n]) begin
        wr_burst_t burst = wr_log[list[n]];
        longint first = burst.first - lo;
        longint last = burst.last - lo;
        int piece = wraps && first >= split;
        if (!soft_id(burst.id)) begin
          check(0, $sformatf(
                "%s: write on ID %0d at 0x%012h reaches into the soft output", where, burst.id,
                burst.addr));
          continue;
        end
        check(first >= 0 && last < job.e, $sformatf(
              "%s: soft-output burst at 0x%012h writes bytes %0d to %0d of a buffer of %0d",
              where,
              burst.addr,
              first,
              last,
              job.e
              ));
        if (wraps && first < split && last >= split) begin
          check(0, $sformatf(
                "%s: soft-output burst at 0x%012h holds bytes %0d to %0d of both pieces",
                where,
                burst.addr,
                first,
                last
                ));
        end
        if (piece == 0) unwrapped_seen = 1'b1;
        else if (unwrapped_seen) begin
          check(0, $sformatf(
                "%s: wrapped-piece burst of byte %0d issued at %0d after the unwrapped piece began",
                where,
                first,
                burst.aw_cycle
                ));
        end
        if (first <= next_byte[piece]) begin
          check(0, $sformatf(
                "%s: soft-output burst from byte %0d issued after the one up to byte %0d", where,
                first, next_byte[piece]));
        end
        next_byte[piece] = last;
        covered += last - first + 1;
        if (burst.b_cycle == 0) open_bursts++;
        else if (burst.b_cycle > last_response) last_response = burst.b_cycle;
      end

      // A job that never decoded writes no soft output
      if (!decoded && job.half_iters == 0) begin
        check(list.size() == 0, $sformatf(
              "%s: %0d soft-output bursts of a job that did not decode", where, list.size()));
      end

      // Every record but a TIMEOUT waits for the soft output's responses. A TIMEOUT that was not
      // expected is reported by the record check already.
      if (job.status != StatusTimeout && job.record[7:0] != StatusTimeout && list.size() != 0)
      begin
        check(open_bursts == 0 && completion > last_response, $sformatf(
              "%s: completion issued at %0d, last soft-output response at %0d, %0d without one",
              where,
              completion,
              last_response,
              open_bursts
              ));
      end

      if (decoded && job.soft_check) begin
        int bad = 0;
        check(covered == longint'(job.e), $sformatf(
              "%s: soft-output bursts write %0d bytes for E=%0d", where, covered, job.e));
        for (int j = 0; j < job.e; j++) begin
          addr_t addr = job.soft_addr + addr_t'(j);
          if (!mem_byte_written(addr) || mem_read_byte(addr) !== job.expect_soft[j]) begin
            if (bad < 4) begin
              note($sformatf(
                   "%s: soft byte %0d (position %0d) at SOFT_ADDR+%0d: model %0d, block %0d%s",
                   where,
                   j,
                   soft_position(
                       job, j
                   ),
                   j,
                   $signed(
                       job.expect_soft[j]
                   ),
                   $signed(
                       mem_read_byte(addr)
                   ),
                   mem_byte_written(
                       addr
                   ) ? "" : " (never written)"
                   ));
            end
            bad++;
          end
        end
        check(bad == 0, $sformatf(
              "%s: %0d of %0d soft-output bytes differ from the model", where, bad, job.e));

        // Bytes whose combined LLR saturated, for the cover point
        if (job.soft_saturated.size() != 0) begin
          int matched = 0;
          foreach (job.soft_saturated[n]) begin
            int j = job.soft_saturated[n];
            bit same = soft_read(job, j) == job.expect_soft[j];
            if (same && mem_byte_written(job.soft_addr + addr_t'(j))) matched++;
          end
          se_saturated_checked += matched;
          note($sformatf(
               "%s: %0d of %0d bytes at saturated combined LLRs match the model",
               where,
               matched,
               job.soft_saturated.size()
               ));
        end
      end
    endfunction

    // Bursts on the soft-output IDs outside every soft-output buffer, and bursts of other IDs
    // that write into one
    function int soft_strays();
      int stray = 0;
      foreach (wr_log[i]) begin
        bit bad;
        if (wr_log[i].first < 0) continue;
        if (soft_id(wr_log[i].id)) begin
          bad = soft_holding(wr_log[i].first, wr_log[i].last) < 0;
        end else begin
          bad = 1'b0;
          foreach (soft_lo[r]) begin
            if (wr_log[i].last >= longint'(soft_lo[r]) && wr_log[i].first < longint'(soft_hi[r]))
              bad = 1'b1;
          end
        end
        if (bad) begin
          if (stray < 4) begin
            $display("[%0d] ERROR write on ID %0d at 0x%012h, bytes 0x%012h to 0x%012h", cycle,
                     wr_log[i].id, wr_log[i].addr, wr_log[i].first, wr_log[i].last);
          end
          stray++;
        end
      end
      return stray;
    endfunction

    // Decode jobs with EXPORT, built as decode_job and harq_job build them
    function wk_top_job export_decode(int q, int k, int e, int rv, int max_iter, bit early_term,
                                      channel_e channel, real snr, int misalign = 0,
                                      bit code = 1'b0, int mode = -1, int soft_misalign = -1);
      se_arm(soft_misalign);
      return decode_job(q, k, e, rv, max_iter, early_term, channel, snr, misalign, code, mode);
    endfunction

    function wk_top_job export_harq(int q, wk_top_packet pkt, int rv, int e, int max_iter,
                                    bit early_term, bit combine, bit harq, real snr,
                                    channel_e channel = ChanAwgn, int seed = -1,
                                    int misalign = 0, int mode = -1, real scale = 0.0,
                                    int soft_misalign = -1);
      se_arm(soft_misalign);
      if (combine) begin
        record_in(pkt);
        se_keep_stored(pkt.k, pkt.code);
      end
      return harq_job(q, pkt, rv, e, max_iter, early_term, combine, harq, snr, channel, seed,
                      misalign, mode, scale);
    endfunction

    // Rising edges with rst_n low at the start of a run, and whether the test accesses a
    // register in the first cycle after them, both set by power_up
    int reset_edges = 5;
    bit release_access;

    `include "wk_top_tests.svh"

    // Runs one test under a cycle watchdog and prints the closing line
    task run(string name, longint unsigned limit);
      test_name = name;
      probe = top_probe;
      lite.idle();
      vif.rst_n <= 1'b0;
      tbl_reset();
      bus_setup(20, 0, 0, 2);
      power_up(name);
      note($sformatf("test %s", test_name));
      repeat (reset_edges) @(posedge vif.clk);
      vif.rst_n <= 1'b1;
      if (release_access) begin
        fork
          release_access_start();
        join_none
      end
      @(posedge vif.clk);
      fork
        service_loop();
      join_none
      fork
        begin
          run_test(test_name);
          final_checks();
        end
        begin
          while (cycle < limit) @(posedge vif.clk);
          check(0, $sformatf("cycle limit %0d reached, the test hangs", limit));
        end
      join_any
      $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    endtask

  endclass

endpackage
