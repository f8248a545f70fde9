// Scheduler unit test with models of the register block, descriptor DMA, table, loader
// and decoder. Expected records follow the interface specification.
module wk_sched_tb;
  import wk_pkg::*;

  parameter int Seed = 1;

  localparam int CycleLimit = 400_000;
  localparam longint DescBase = 64'h10_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;

  always #1 clk = !clk;

  wk_fetch_if fetch ();
  wk_dma_rd_if desc_rd ();
  wk_tbl_if tbl ();
  wk_qctl_if qctl ();
  wk_cpl_if cpl ();
  wk_load_if load ();
  wk_dec_if dec ();
  wk_wb_if wb ();
  wk_enc_if enc ();

  wk_sched dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .fetch  (fetch.sched),
      .desc_rd(desc_rd.client),
      .tbl    (tbl.sched),
      .qctl   (qctl.sched),
      .cpl    (cpl.sched),
      .load   (load.sched),
      .dec    (dec.sched),
      .wb     (wb.sched),
      .enc    (enc.sched)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("FAIL: cycle watchdog at %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s (cycle %0d)", what, cycle);
    end
  endfunction

  // Job behaviour of the models, keyed by TAG
  typedef struct {
    int load_cycles;
    bit load_error;
    bit load_stall;
    int dec_cycles;
    int out_cycles;
    bit out_stall;
    status_e status;
    logic [7:0] flags;
    int half_iters;
    int crc_rem;
    bit discarded;
    bit crc_fail;
    int wb_cycles;
    bit wb_error;
    bit wb_stall;
    bit wb_refused;
    phase_e wb_phase;
    bit wb_pending;
    int wb_blips;
    int soft_tail;
    int stop_drain;
    int enc_cycles;
    bit enc_stall;
    phase_e enc_phase;
  } plan_t;

  plan_t plan[int];

  // Expected records, keyed by queue and index
  typedef struct {
    status_e status;
    logic [7:0] flags;
    logic [7:0] detail;
    logic [15:0] tag;
    int half_iters;
    int crc_rem;
  } expect_t;

  expect_t expected[int];
  int completions[int];
  int dropped_queue = -1;
  bit flushed[int];
  int max_fault_latency = 0;
  int stall_start[int];
  int addr_key[longint];

  // Descriptor memory and the posting order
  desc_t desc_mem[longint];
  bit desc_error[longint];
  bit desc_stall[longint];
  bit desc_refused[longint];
  typedef struct {
    int qid;
    int index;
    longint addr;
  } post_t;
  post_t posts[$];
  int next_index[NumQueues];

  function automatic int key(input int qid, input int index);
    return qid * 4096 + index;
  endfunction

  function automatic desc_t make_decode(input int tag, input int k, input int e, input int rv);
    desc_t d;
    d = '0;
    d.opcode = OpDecode;
    d.k = KWidth'(k);
    d.e = EWidth'(e);
    d.rv = 4'(rv);
    d.tag = 16'(tag);
    d.max_iter = 5'd8;
    d.early_term = 1'b1;
    d.pid = 8'(tag);
    d.in_addr_lo = 32'h0001_0000 + 32'(tag * 32768);
    d.out_addr_lo = 32'h4000_0000 + 32'(tag * 4096);
    return d;
  endfunction

  // Field check of the interface specification, first failing code or 0
  function automatic int field_code(input desc_t d, input logic [31:0] stride);
    longint in_len;
    longint out_len;
    longint in_addr;
    longint out_addr;
    longint soft_addr;
    bit decode;
    int k;
    int e;
    int ncb;
    decode = (d.opcode == OpDecode);
    k = int'(d.k);
    e = int'(d.e);
    ncb = d.code ? 3 * k : 3 * k + 12;
    if (d.opcode != OpDecode && d.opcode != OpEncode) return 1;
    if (k < 256 || k > 8192 || k % 64 != 0) return 2;
    if (e < (6 * k + 4) / 5 || e > ncb) return 3;
    if (d.rv > 3) return 4;
    if (decode && (d.max_iter == 0 || d.max_iter > 16)) return 5;
    if ((d.combine || d.harq) && (!decode || stride < 32768)) return 6;
    if (d.w0_rsvd_lo != 0 || d.w0_rsvd_mid != 0 || d.w0_rsvd_hi != 0 || d.w1_rsvd != 0 ||
        d.w2_rsvd != 0 || d.w3_rsvd != 0 || d.in_addr_rsvd != 0 || d.out_addr_rsvd != 0 ||
        d.soft_addr_rsvd != 0 || d.reserved != 0)
      return 7;
    // Words 8 and 9 are SOFT_ADDR only in a decode with EXPORT
    if (!(decode && d.export_soft) && (d.soft_addr_lo != 0 || d.soft_addr_hi != 0)) return 7;
    in_len = decode ? e : (k - 24) / 8;
    out_len = decode ? (k - 24) / 8 : (e + 7) / 8;
    in_addr = {d.in_addr_hi, d.in_addr_lo};
    out_addr = {d.out_addr_hi, d.out_addr_lo};
    soft_addr = {d.soft_addr_hi, d.soft_addr_lo};
    if (in_addr + in_len - 1 > 64'hFFFF_FFFF_FFFF || out_addr + out_len - 1 > 64'hFFFF_FFFF_FFFF)
      return 8;
    if (decode && d.export_soft && soft_addr + e - 1 > 64'hFFFF_FFFF_FFFF) return 8;
    if (d.code && k % 448 == 0) return 9;
    if (!decode && d.log_map) return 10;
    if (!decode && d.export_soft) return 11;
    return 0;
  endfunction

  // Entries with OK clear, per bank: 0 binary, 1 double-binary
  bit table_bad[2][TableEntries];
  // Code and mode of each posted job, by TAG, for the checks at the unit starts
  bit tag_code[int];
  bit tag_log_map[int];
  bit tag_export[int];
  longint tag_soft_addr[int];
  int record_cycle[int];

  // Post one descriptor and derive its expected record
  task automatic post(input int qid, input desc_t d, input plan_t p);
    longint addr;
    int index;
    int code;
    expect_t x;
    index = next_index[qid];
    next_index[qid] = (index + 1) % 1024;
    addr = DescBase + longint'(qid) * 64'h1_0000 + longint'(index) * 64;
    desc_mem[addr] = d;
    plan[int'(d.tag)] = p;
    code = field_code(d, qctl.cfg.sb_stride);
    tag_code[int'(d.tag)] = d.code;
    tag_log_map[int'(d.tag)] = d.log_map;
    tag_export[int'(d.tag)] = d.export_soft;
    tag_soft_addr[int'(d.tag)] = {d.soft_addr_hi, d.soft_addr_lo};
    x.tag = d.tag;
    x.flags = '0;
    x.detail = '0;
    x.half_iters = 0;
    x.crc_rem = 0;
    addr_key[addr] = key(qid, index);
    if (desc_error[addr]) begin
      x.status = StatusDmaReadError;
      x.detail = PhaseDescriptor;
      x.tag = '0;
    end else if (desc_stall[addr]) begin
      x.status = StatusTimeout;
      x.detail = PhaseDescriptor;
      x.tag = '0;
    end else if (code != 0) begin
      x.status = StatusDescInvalid;
      x.detail = 8'(code);
    end else if (table_bad[d.code][int'(d.k)/64-1]) begin
      x.status = StatusTableInvalid;
    end else if (d.opcode == OpEncode) begin
      if (p.enc_stall) begin
        x.status = StatusTimeout;
        x.detail = p.enc_phase;
        x.flags  = (p.enc_phase == PhaseEncodedWrite) ? 8'(1 << FlagWritesPending) : 8'd0;
      end else begin
        x.status = p.status;
        x.detail = (p.status == StatusOk) ? 8'd0 : 8'(PhasePayloadRead);
      end
    end else begin
      x.flags = p.discarded ? 8'(1 << FlagSbDiscarded) : 8'd0;
      if (p.load_error) begin
        x.status = StatusDmaReadError;
        x.detail = PhaseLlrRead;
      end else if (p.load_stall) begin
        x.status = StatusTimeout;
        x.detail = PhaseLlrRead;
      end else if (p.out_stall) begin
        x.status = StatusTimeout;
        x.detail = PhaseOutputWrite;
        // The decode finished, so its CRC outcome from the release is kept
        x.flags |= 8'((1 << FlagWritesPending) | (p.crc_fail ? 0 : (1 << FlagCrcPass)));
        x.half_iters = p.half_iters;
        x.crc_rem = p.crc_rem;
      end else begin
        x.status = p.status;
        x.flags |= p.flags;
        x.half_iters = p.half_iters;
        x.crc_rem = p.crc_rem;
        if (p.status == StatusDmaWriteError) x.detail = PhaseOutputWrite;
        // A failed HARQ decode writes its record back and an export job its soft output, in
        // one read-out that can fail or stall. An error of the decoded output keeps phase 5.
        if (((d.harq && p.crc_fail) || d.export_soft) && p.wb_stall) begin
          x.status = StatusTimeout;
          x.detail = p.wb_phase;
          if (p.wb_phase == PhaseSoftOutput ||
              (p.wb_pending && d.export_soft && p.wb_phase inside {PhaseLlrRead, PhaseRecordWrite}))
            x.flags |= 8'(1 << FlagWritesPending);
        end else if (((d.harq && p.crc_fail) || d.export_soft) && p.wb_error &&
                     p.status != StatusDmaWriteError) begin
          x.status = (p.wb_phase == PhaseLlrRead) ? StatusDmaReadError : StatusDmaWriteError;
          x.detail = p.wb_phase;
        end
      end
    end
    expected[key(qid, index)] = x;
    posts.push_back('{qid, index, addr});
  endtask

  // Register block model: offers posted descriptors and collects records
  initial begin
    fetch.valid = 1'b0;
    forever begin
      @(posedge clk);
      if (fetch.valid && fetch.ready) begin
        fetch.valid <= 1'b0;
      end else if (!fetch.valid && posts.size() != 0 && rst_n &&
                   !qctl.qreset_req[posts[0].qid]) begin
        post_t p;
        p = posts.pop_front();
        fetch.valid <= 1'b1;
        fetch.qid   <= QueueWidth'(p.qid);
        fetch.index <= RingIndexWidth'(p.index);
        fetch.addr  <= AddrWidth'(p.addr);
      end
    end
  end

  bit cpl_stall = 1'b0;
  always @(posedge clk) cpl.ready <= rst_n && !cpl_stall && ($urandom_range(3) != 0);

  always @(posedge clk) begin
    if (rst_n && cpl.valid && cpl.ready) begin
      int id;
      id = key(int'(cpl.qid), int'(cpl.index));
      completions[id] = completions.exists(id) ? completions[id] + 1 : 1;
      record_cycle[int'(cpl.record.tag)] = cycle;
      if (int'(cpl.qid) == dropped_queue || flushed.exists(id)) begin
        check(1'b0, $sformatf("record of reset queue %0d index %0d", cpl.qid, cpl.index));
      end else if (!expected.exists(id)) begin
        check(1'b0, $sformatf("unexpected record q%0d index %0d", cpl.qid, cpl.index));
      end else begin
        expect_t x;
        x = expected[id];
        check(
            cpl.record.status == x.status && cpl.record.detail == x.detail &&
              cpl.record.flags == x.flags && cpl.record.tag == x.tag &&
              int'(cpl.record.half_iters) == x.half_iters &&
              int'(cpl.record.crc_rem) == x.crc_rem &&
              cpl.record.index == cpl.index && completions[id] == 1,
            $sformatf(
            "record q%0d index %0d: status %0d/%0d detail %0d/%0d flags %h/%h tag %0d/%0d",
            cpl.qid,
            cpl.index,
            cpl.record.status,
            x.status,
            cpl.record.detail,
            x.detail,
            cpl.record.flags,
            x.flags,
            cpl.record.tag,
            x.tag
            ));
        // A stall is the fault: its window plus the record hand-over must stay short
        if (stall_start.exists(id)) begin
          int latency;
          latency = cycle - stall_start[id];
          if (latency > max_fault_latency) max_fault_latency = latency;
          check(latency <= int'(qctl.cfg.wdog_limit) + 50, $sformatf(
                "timeout record %0d cycles after the stall began", latency));
        end
      end
    end
  end

  // Descriptor DMA model
  longint rd_addr;
  int rd_beat;
  int rd_wait;
  bit rd_active = 1'b0;
  logic rd_refuse;

  // A refused descriptor models a client with both AXI IDs retired: idle, and taking nothing
  always_comb rd_refuse = desc_rd.req_valid && desc_refused[longint'(desc_rd.req_addr)];
  assign desc_rd.req_ready = rst_n && !rd_active && !rd_refuse;
  assign desc_rd.busy = rd_active;

  always @(posedge clk) begin
    if (rst_n && rd_refuse && !stall_start.exists(addr_key[longint'(desc_rd.req_addr)]))
      stall_start[addr_key[longint'(desc_rd.req_addr)]] = cycle;
  end

  assign desc_rd.axi_pending = rd_active && rd_beat < 2;

  always @(posedge clk) begin
    desc_rd.axi_beat <= 1'b0;
    if (!rst_n || desc_rd.abort) begin
      rd_active <= 1'b0;
      desc_rd.dat_valid <= 1'b0;
    end else begin
      if (desc_rd.req_valid && desc_rd.req_ready) begin
        rd_active <= 1'b1;
        rd_addr   <= longint'(desc_rd.req_addr);
        rd_beat   <= 0;
        rd_wait   <= $urandom_range(40, 10);
        check(desc_rd.req_len == 64, "descriptor read of 64 bytes");
      end
      if (desc_rd.dat_valid && desc_rd.dat_ready) begin
        desc_rd.dat_valid <= 1'b0;
        if (desc_rd.dat_last) rd_active <= 1'b0;
      end
      if (rd_active && rd_beat < 2 && !(desc_rd.dat_valid && !desc_rd.dat_ready)) begin
        if (rd_wait > 0) begin
          rd_wait <= rd_wait - 1;
        end else if (desc_stall[rd_addr]) begin
          if (!stall_start.exists(addr_key[rd_addr])) stall_start[addr_key[rd_addr]] = cycle;
        end else begin
          logic [2*AxiDataWidth-1:0] raw;
          raw = desc_mem[rd_addr];
          desc_rd.dat_valid <= 1'b1;
          desc_rd.axi_beat  <= 1'b1;
          if (desc_error[rd_addr]) begin
            desc_rd.dat_error <= 1'b1;
            desc_rd.dat_last <= 1'b1;
            desc_rd.dat_count <= '0;
            rd_beat <= 2;
          end else begin
            desc_rd.dat_error <= 1'b0;
            desc_rd.dat_last <= (rd_beat == 1);
            desc_rd.dat_count <= BeatCountWidth'(BeatBytes);
            desc_rd.dat_data <= raw[rd_beat*AxiDataWidth+:AxiDataWidth];
            rd_beat <= rd_beat + 1;
          end
        end
      end
    end
  end

  // Table model
  always @(posedge clk) begin
    tbl.lk_done <= rst_n && tbl.lk_valid;
    if (tbl.lk_valid) begin
      tbl.lk_ok <= !table_bad[tbl.lk_bank][tbl.lk_index];
      tbl.lk_cf <= 1'b1;
      tbl.lk_entry <= '0;
    end
  end

  // Loader model
  bit [1:0] buf_loaded_by_tag_valid;
  int load_left;
  bit load_active = 1'b0;
  bit load_aborting = 1'b0;
  plan_t load_plan;
  int buffer_tag[2] = '{-1, -1};
  int loads_started[int];
  int load_order[$];

  assign load.start_ready = rst_n && !load_active;
  assign load.busy = load_active;
  assign load.done_phase = PhaseLlrRead;
  assign load.waiting_phase = PhaseLlrRead;

  always @(posedge clk) begin
    load.done <= 1'b0;
    load.waiting <= 1'b0;
    if (!rst_n) begin
      load_active <= 1'b0;
    end else if (load.start_valid && load.start_ready) begin
      int tag;
      tag = int'(load.job.tag);
      check(buffer_tag[load.buf_sel] < 0, $sformatf("load of tag %0d into an owned buffer", tag));
      buffer_tag[load.buf_sel] = tag;
      loads_started[tag] = cycle;
      load_order.push_back(tag);
      check(load.job.code == code_e'(tag_code[tag]), $sformatf("code of the load of tag %0d", tag));
      check(load.job.export_soft == tag_export[tag] && load.job.soft_addr == tag_soft_addr[tag],
            $sformatf("export fields of the load of tag %0d", tag));
      load_active <= 1'b1;
      load_aborting <= 1'b0;
      load_plan <= plan[tag];
      load_left <= plan[tag].load_cycles;
    end else if (load_active) begin
      if (load.abort) begin
        load_aborting <= 1'b1;
        load_left <= 3;
      end else if (load_plan.load_stall && !load_aborting) begin
        load.waiting <= 1'b1;
        if (!stall_start.exists(key(int'(load.job.qid), int'(load.job.index))))
          stall_start[key(int'(load.job.qid), int'(load.job.index))] = cycle + 1;
      end else if (load_left > 0) begin
        load_left <= load_left - 1;
      end else begin
        load.done <= 1'b1;
        load.done_status <= load_plan.load_error ? StatusDmaReadError : StatusOk;
        load.done_discarded <= load_plan.discarded;
        load_active <= 1'b0;
        if (load_aborting || load_plan.load_error) begin
          foreach (buffer_tag[b]) if (buffer_tag[b] == int'(load.job.tag)) buffer_tag[b] = -1;
        end
      end
    end
  end

  // Decoder model: one job decoding and one draining its output
  bit dec_active = 1'b0;
  int dec_left;
  job_t dec_job;
  bit dec_buf;
  bit out_active = 1'b0;
  int out_left;
  job_t out_job;
  int abort_left = -1;
  logic [CtxWidth-1:0] abort_ctx;
  int dec_order[$];

  assign dec.start_ready = rst_n && !dec_active;
  assign dec.busy = dec_active || out_active;
  assign dec.waiting_ctx = out_job.ctx;

  always @(posedge clk) begin
    dec.released <= 1'b0;
    dec.abort_done <= 1'b0;
    dec.waiting <= 1'b0;
    if (!rst_n) begin
      dec_active <= 1'b0;
      out_active <= 1'b0;
      dec.result_valid <= 1'b0;
    end else begin
      if (dec.start_valid && dec.start_ready) begin
        int tag;
        tag = int'(dec.job.tag);
        check(buffer_tag[dec.buf_sel] == tag, $sformatf(
              "decode of tag %0d from buffer %0d", tag, dec.buf_sel));
        dec_order.push_back(tag);
        check(dec.job.code == code_e'(tag_code[tag]), $sformatf("code of the decode of tag %0d", tag
              ));
        check(dec.job.log_map == tag_log_map[tag], $sformatf("mode of the decode of tag %0d", tag));
        check(dec.job.export_soft == tag_export[tag] && dec.job.soft_addr == tag_soft_addr[tag],
              $sformatf("export fields of the decode of tag %0d", tag));
        dec_active <= 1'b1;
        dec_job <= dec.job;
        dec_buf <= dec.buf_sel;
        dec_left <= plan[tag].dec_cycles;
      end
      if (dec.abort_valid) begin
        abort_left <= 4;
        abort_ctx  <= dec.abort_ctx;
      end else if (abort_left > 0) begin
        abort_left <= abort_left - 1;
      end else if (abort_left == 0) begin
        abort_left <= -1;
        dec.abort_done <= 1'b1;
        if (dec_active && dec_job.ctx == abort_ctx) begin
          dec_active <= 1'b0;
          buffer_tag[dec_buf] = -1;
        end
        if (out_active && out_job.ctx == abort_ctx) begin
          out_active <= 1'b0;
          dec.result_valid <= 1'b0;
        end
      end
      if (dec_active && !(abort_left >= 0 && abort_ctx == dec_job.ctx)) begin
        if (dec_left > 0) begin
          dec_left <= dec_left - 1;
        end else if (!out_active) begin
          dec.released <= 1'b1;
          dec.released_ctx <= dec_job.ctx;
          dec.released_crc_pass <= !plan[int'(dec_job.tag)].crc_fail;
          dec.released_half_iters <= HalfIterWidth'(plan[int'(dec_job.tag)].half_iters);
          dec.released_crc_rem <= 24'(plan[int'(dec_job.tag)].crc_rem);
          // A failed HARQ decode or an export leaves its buffer to the read-out
          if ((dec_job.harq && plan[int'(dec_job.tag)].crc_fail) || dec_job.export_soft) begin
            buffer_tag[dec_buf] = WbOwned + int'(dec_job.tag);
          end else begin
            buffer_tag[dec_buf] = -1;
          end
          dec_active <= 1'b0;
          out_active <= 1'b1;
          out_job <= dec_job;
          out_left <= plan[int'(dec_job.tag)].out_cycles;
        end
      end
      if (out_active && !dec.result_valid && !(abort_left >= 0 && abort_ctx == out_job.ctx)) begin
        plan_t p;
        p = plan[int'(out_job.tag)];
        if (p.out_stall) begin
          dec.waiting <= 1'b1;
          if (!stall_start.exists(key(int'(out_job.qid), int'(out_job.index))))
            stall_start[key(int'(out_job.qid), int'(out_job.index))] = cycle + 1;
        end else if (out_left > 0) begin
          out_left <= out_left - 1;
        end else begin
          dec.result_valid <= 1'b1;
          dec.result_ctx <= out_job.ctx;
          dec.result_status <= p.status;
          dec.result_flags <= p.flags;
          dec.result_detail <= (p.status == StatusDmaWriteError) ? 8'(PhaseOutputWrite) : '0;
          dec.result_half_iters <= HalfIterWidth'(p.half_iters);
          dec.result_crc_rem <= 24'(p.crc_rem);
          // An output error skips a read-out that has not started, which frees the buffer
          if (p.status == StatusDmaWriteError && !wb_started.exists(int'(out_job.tag))) begin
            foreach (buffer_tag[b])
            if (buffer_tag[b] == WbOwned + int'(out_job.tag)) buffer_tag[b] = -1;
          end
        end
      end
      if (dec.result_valid && dec.result_ready) begin
        dec.result_valid <= 1'b0;
        out_active <= 1'b0;
      end
    end
  end

  function automatic plan_t good(input int dec_cycles);
    plan_t p;
    p.load_cycles = 200;
    p.load_error = 1'b0;
    p.load_stall = 1'b0;
    p.dec_cycles = dec_cycles;
    p.out_cycles = 60;
    p.out_stall = 1'b0;
    p.status = StatusOk;
    p.flags = 8'(1 << FlagCrcPass);
    p.half_iters = 7;
    p.crc_rem = 0;
    p.discarded = 1'b0;
    p.crc_fail = 1'b0;
    p.wb_cycles = 300;
    p.wb_error = 1'b0;
    p.wb_stall = 1'b0;
    p.wb_refused = 1'b0;
    p.wb_phase = PhaseRecordWrite;
    p.wb_pending = 1'b0;
    p.wb_blips = 0;
    p.soft_tail = 0;
    p.stop_drain = 20;
    p.enc_cycles = 400;
    p.enc_stall = 1'b0;
    p.enc_phase = PhaseEncode;
    return p;
  endfunction

  function automatic plan_t crc_failed(input int dec_cycles);
    plan_t p;
    p = good(dec_cycles);
    p.status = StatusCrcFail;
    p.flags = '0;
    p.crc_fail = 1'b1;
    p.half_iters = 16;
    p.crc_rem = 24'h00ABCD;
    return p;
  endfunction

  function automatic desc_t make_encode(input int tag, input int k, input int e, input int rv);
    desc_t d;
    d = make_decode(tag, k, e, rv);
    d.opcode = OpEncode;
    d.max_iter = '0;
    d.early_term = 1'b0;
    return d;
  endfunction

  // Write-back model: read-out, then record writes, one job at a time
  localparam int WbOwned = 100000;
  bit wb_active = 1'b0;
  bit wb_read_out;
  bit wb_aborting;
  bit wb_stopping;
  bit wb_issued;
  int wb_left;
  job_t wb_job;
  bit wb_buf;
  int wb_started[int];
  int wb_done_cycle[int];
  int wb_aborts = 0;
  int wb_stops = 0;
  int wb_stop_cycle[int];
  int wb_retired_seen = 0;
  int wb_retired_left;
  int wb_retired_tag;
  int wb_retired_end[int];
  bit wb_record_of[int];
  int wb_blips_left;
  int wb_blip_gap;
  bit wb_record_sent;
  int wb_record_done_cycle[int];

  assign wb.start_ready = rst_n && !wb_active;
  assign wb.busy = wb_active;
  assign wb.issued = wb_issued;
  assign wb.retired = (wb_retired_left > 0);
  assign wb.waiting_phase = plan.exists(
      int'(wb_job.tag)
  ) ? plan[int'(wb_job.tag)].wb_phase : PhaseRecordWrite;
  assign wb.pending = wb_active && wb_job.export_soft && plan.exists(
      int'(wb_job.tag)
  ) && plan[int'(wb_job.tag)].wb_pending;

  // An aborted write-back leaves record writes on a retired ID for a while after its done,
  // unless the client refused all of them
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_retired_left <= 0;
    end else if (wb_active && wb.abort && wb_issued) begin
      wb_retired_left <= 400;
      wb_retired_tag  <= int'(wb_job.tag);
    end else if (wb_retired_left > 0) begin
      wb_retired_seen++;
      wb_retired_left <= wb_retired_left - 1;
      if (wb_retired_left == 1) wb_retired_end[wb_retired_tag] = cycle;
    end
  end

  always @(posedge clk) begin
    wb.released <= 1'b0;
    wb.record_done <= 1'b0;
    wb.done <= 1'b0;
    wb.waiting <= 1'b0;
    if (!rst_n) begin
      wb_active <= 1'b0;
      wb_issued <= 1'b0;
      wb_record_sent <= 1'b0;
    end else if (wb.start_valid && wb.start_ready) begin
      int tag;
      tag = int'(wb.job.tag);
      check(buffer_tag[wb.buf_sel] == WbOwned + tag, $sformatf(
            "write-back of tag %0d from its own buffer %0d", tag, wb.buf_sel));
      check(wb.record == (wb.job.harq && plan[tag].crc_fail) && (wb.record || wb.job.export_soft),
            $sformatf("read-out of tag %0d is due", tag));
      check(wb.job.export_soft == tag_export[tag] && wb.job.soft_addr == tag_soft_addr[tag],
            $sformatf("export fields of the read-out of tag %0d", tag));
      wb_record_of[tag] = wb.record;
      wb_started[tag]   = cycle;
      wb_active <= 1'b1;
      wb_read_out <= 1'b1;
      wb_aborting <= 1'b0;
      wb_stopping <= 1'b0;
      wb_blips_left <= plan[tag].wb_blips;
      wb_blip_gap <= 0;
      // A read-out without a record ends its record part at the start
      wb.record_done <= !wb.record;
      wb_record_sent <= !wb.record;
      if (!wb.record) wb_record_done_cycle[tag] = cycle;
      // Only a record write taken by the client can leave a retired record ID
      wb_issued <= !plan[tag].wb_refused && wb.record;
      wb_job <= wb.job;
      check(wb.job.code == code_e'(tag_code[tag]), $sformatf(
            "code of the write-back of tag %0d", tag));
      check(wb.job.log_map == tag_log_map[tag], $sformatf("mode of the write-back of tag %0d", tag
            ));
      wb_buf  <= wb.buf_sel;
      wb_left <= plan[tag].wb_cycles;
    end else if (wb_active) begin
      plan_t p;
      p = plan[int'(wb_job.tag)];
      if (wb.abort) begin
        wb_aborting <= 1'b1;
        wb_aborts++;
        wb_left <= 6;
        if (wb_read_out) begin
          wb_read_out <= 1'b0;
          buffer_tag[wb_buf] = -1;
        end
      end else if (wb.stop && !wb_aborting && !wb_stopping) begin
        // A stop ends the walk within a few cycles, then waits stop_drain cycles for the
        // writes already issued. Nothing is retired.
        wb_stopping <= 1'b1;
        wb_stops++;
        wb_stop_cycle[int'(wb_job.tag)] = cycle;
        wb_left <= wb_read_out ? 4 : p.stop_drain;
        wb_blips_left <= 0;
      end else if (p.wb_refused && !wb_aborting && !wb_stopping) begin
        // The client refuses the request, so the read-out never starts
        wb.waiting <= 1'b1;
        if (!stall_start.exists(key(int'(wb_job.qid), int'(wb_job.index))))
          stall_start[key(int'(wb_job.qid), int'(wb_job.index))] = cycle + 1;
      end else if (wb_blips_left > 0 && !wb_aborting) begin
        // Waits shorter than the window, with a beat between them, never expire
        if (wb_blip_gap < int'(qctl.cfg.wdog_limit) - 5) begin
          wb.waiting  <= 1'b1;
          wb_blip_gap <= wb_blip_gap + 1;
        end else begin
          wb_blip_gap   <= 0;
          wb_blips_left <= wb_blips_left - 1;
        end
      end else if (wb_left > 0) begin
        wb_left <= wb_left - 1;
      end else if (wb_read_out) begin
        wb.released <= 1'b1;
        buffer_tag[wb_buf] = -1;
        wb_read_out <= 1'b0;
        wb_left <= wb_stopping ? p.stop_drain : 40;
      end else if (p.soft_tail > 0 && !wb_record_sent && !wb_aborting) begin
        // Record writes answered, done soft_tail cycles later
        wb.record_done <= 1'b1;
        wb_record_sent <= 1'b1;
        wb_record_done_cycle[int'(wb_job.tag)] = cycle;
        wb_left <= p.soft_tail - 1;
      end else if (p.wb_stall && !wb_aborting) begin
        wb.waiting <= 1'b1;
        if (!stall_start.exists(key(int'(wb_job.qid), int'(wb_job.index))))
          stall_start[key(int'(wb_job.qid), int'(wb_job.index))] = cycle + 1;
      end else begin
        if (!wb_record_sent) begin
          wb.record_done <= 1'b1;
          wb_record_done_cycle[int'(wb_job.tag)] = cycle;
        end
        wb.done <= 1'b1;
        wb.done_status <= !(p.wb_error && !wb_aborting) ? StatusOk :
            (p.wb_phase == PhaseLlrRead) ? StatusDmaReadError : StatusDmaWriteError;
        wb.done_phase <= p.wb_phase;
        wb_done_cycle[int'(wb_job.tag)] = cycle;
        wb_active <= 1'b0;
      end
    end
  end

  // Encoder model: two payload buffers, results in start order
  job_t enc_jobs[$];
  int enc_left[$];
  int enc_order[$];
  int enc_started[int];
  int enc_abort_left = -1;
  logic [CtxWidth-1:0] enc_abort_ctx;

  assign enc.start_ready = rst_n && (enc_jobs.size() < 2);

  always_comb begin
    enc.slot_busy = '0;
    enc.slot_ctx = '0;
    enc.slot_waiting = '0;
    enc.slot_phase = '{default: PhaseNone};
    foreach (enc_jobs[n]) begin
      if (n < 2) begin
        enc.slot_busy[n] = 1'b1;
        enc.slot_ctx[n] = enc_jobs[n].ctx;
        enc.slot_phase[n] = plan[int'(enc_jobs[n].tag)].enc_phase;
        enc.slot_waiting[n] = plan[int'(enc_jobs[n].tag)].enc_stall;
      end
    end
  end

  always @(posedge clk) begin
    enc.abort_done <= 1'b0;
    if (!rst_n) begin
      enc_jobs.delete();
      enc_left.delete();
      enc.result_valid <= 1'b0;
      enc_abort_left   <= -1;
    end else begin
      if (enc.result_valid && enc.result_ready) begin
        enc.result_valid <= 1'b0;
        void'(enc_jobs.pop_front());
        void'(enc_left.pop_front());
      end
      if (enc.start_valid && enc.start_ready) begin
        enc_jobs.push_back(enc.job);
        enc_left.push_back(plan[int'(enc.job.tag)].enc_cycles);
        enc_order.push_back(int'(enc.job.tag));
        check(enc.job.code == code_e'(tag_code[int'(enc.job.tag)]), $sformatf(
              "code of the encode of tag %0d", enc.job.tag));
        enc_started[int'(enc.job.tag)] = cycle;
        check(enc.job.opcode == OpEncode, $sformatf("encode start of tag %0d", enc.job.tag));
        check(!enc.job.log_map, $sformatf("encode of tag %0d in max-log mode", enc.job.tag));
      end
      foreach (enc_left[n])
      if (enc_left[n] > 0 && !plan[int'(enc_jobs[n].tag)].enc_stall) enc_left[n]--;
      if (!enc.result_valid && enc_jobs.size() != 0 && enc_left[0] == 0 &&
          !plan[int'(enc_jobs[0].tag)].enc_stall && !(enc_abort_left >= 0)) begin
        plan_t p;
        p = plan[int'(enc_jobs[0].tag)];
        enc.result_valid <= 1'b1;
        enc.result_ctx <= enc_jobs[0].ctx;
        enc.result_status <= p.status;
        enc.result_detail <= (p.status == StatusOk) ? 8'd0 : 8'(PhasePayloadRead);
      end
      if (enc.abort_valid) begin
        enc_abort_left <= 4;
        enc_abort_ctx  <= enc.abort_ctx;
      end else if (enc_abort_left > 0) begin
        enc_abort_left <= enc_abort_left - 1;
      end else if (enc_abort_left == 0) begin
        enc_abort_left <= -1;
        enc.abort_done <= 1'b1;
        foreach (enc_jobs[n]) begin
          if (enc_jobs[n].ctx == enc_abort_ctx && !(n == 0 && enc.result_valid)) begin
            enc_jobs.delete(n);
            enc_left.delete(n);
            break;
          end
        end
      end
    end
  end

  // Most contexts eligible at once for a load, seen over the run
  int max_load_eligible = 0;
  always @(posedge clk) begin
    if (rst_n && $countones(dut.u_select.load_eligible) > max_load_eligible) begin
      max_load_eligible = $countones(dut.u_select.load_eligible);
    end
  end

  // Cycle stamps of decoder aborts and queue resets
  int abort_cycle[NumCtx];
  int abort_done_cycle = -1;
  int qreset_req_cycle[NumQueues];
  int qreset_done_cycle[NumQueues];
  logic [NumQueues-1:0] qreset_req_q = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dec.abort_valid) abort_cycle[dec.abort_ctx] = cycle;
      if (dec.abort_done) abort_done_cycle = cycle;
      for (int q = 0; q < NumQueues; q++) begin
        if (qctl.qreset_req[q] && !qreset_req_q[q]) qreset_req_cycle[q] = cycle;
        if (qctl.qreset_done[q] && qreset_done_cycle[q] < 0) qreset_done_cycle[q] = cycle;
      end
    end
    qreset_req_q <= qctl.qreset_req;
  end

  // Queue reset of a job that is in the decoder, decoding or draining its output. The abort
  // must go out at once and the reset end right after its abort_done, not with the decode.
  task automatic reset_in_decoder(input int qid, input int tag, input bit draining,
                                  input int job_cycles);
    int guard;
    int ctx;
    int id;
    string where;
    where = draining ? "draining" : "decoding";
    guard = 0;
    while (!(draining ? (out_active && int'(out_job.tag) == tag)
                      : (dec_active && int'(dec_job.tag) == tag)) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 20000, $sformatf("tag %0d reaches the decoder %s", tag, where));
    ctx = draining ? int'(out_job.ctx) : int'(dec_job.ctx);
    id = key(int'(draining ? out_job.qid : dec_job.qid),
             int'(draining ? out_job.index : dec_job.index));
    flushed[id] = 1'b1;
    foreach (abort_cycle[c]) abort_cycle[c] = -1;
    abort_done_cycle = -1;
    qreset_req_cycle[qid] = -1;
    qreset_done_cycle[qid] = -1;
    repeat (20) @(posedge clk);
    qctl.qreset_req[qid] <= 1'b1;
    guard = 0;
    while (qreset_done_cycle[qid] < 0 && guard < 2 * job_cycles) begin
      @(posedge clk);
      guard++;
    end
    qctl.qreset_req[qid] <= 1'b0;
    $display(
        "queue %0d reset, tag %0d %s: abort %0d, abort_done %0d, qreset_done %0d cycles later",
        qid, tag, where, abort_cycle[ctx] - qreset_req_cycle[qid],
        abort_done_cycle - qreset_req_cycle[qid], qreset_done_cycle[qid] - qreset_req_cycle[qid]);
    check(
        abort_cycle[ctx] >= qreset_req_cycle[qid] && abort_cycle[ctx] <= qreset_req_cycle[qid] + 8,
        $sformatf("reset of queue %0d aborts context %0d (%s) within 8 cycles", qid, ctx, where));
    check(abort_done_cycle > abort_cycle[ctx] && qreset_done_cycle[qid] > abort_done_cycle,
          $sformatf("reset of queue %0d is done after the abort_done of context %0d", qid, ctx));
    check(
        qreset_done_cycle[qid] >= 0 && qreset_done_cycle[qid] <= qreset_req_cycle[qid] + 100,
        $sformatf(
        "reset of queue %0d is done within 100 cycles, not after the %0d-cycle job", qid, job_cycles
        ));
    @(posedge clk);
  endtask

  task automatic wait_all();
    int guard;
    guard = 0;
    repeat (20) @(posedge clk);
    while ((posts.size() != 0 || fetch.valid || !qctl.idle) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
  endtask

  function automatic void check_all_done(input string what);
    int missing;
    missing = 0;
    foreach (expected[id]) begin
      bit reset_away;
      reset_away = (id / 4096 == dropped_queue) || flushed.exists(id);
      if (!reset_away && (!completions.exists(id) || completions[id] != 1)) begin
        missing++;
      end
    end
    check(missing == 0, $sformatf("%s: every descriptor has one record (%0d missing)", what, missing
          ));
  endfunction

  // K, E pairs at the edges of both E ranges
  int db_e_cases[][2] = '{
      '{256, 307},
      '{256, 308},
      '{256, 768},
      '{256, 769},
      '{256, 780},
      '{256, 781},
      '{1024, 1228},
      '{1024, 1229},
      '{1024, 3072},
      '{1024, 3073},
      '{1024, 3084},
      '{8192, 9830},
      '{8192, 9831},
      '{8192, 24576},
      '{8192, 24577},
      '{8192, 24588},
      '{6080, 7296},
      '{6080, 18240},
      '{6080, 18241}
  };

  function automatic desc_t make_db(input int tag, input int k, input int e, input int rv,
                                    input bit encode);
    desc_t d;
    d = encode ? make_encode(tag, k, e, rv) : make_decode(tag, k, e, rv);
    d.code = 1'b1;
    return d;
  endfunction

  // E bounds of both codes at their edges, K = 896 refused with field code 9, CIRCULATION
  // after every other field code, the reserved bits next to CODE, and the lookup bank
  task automatic db_validation();
    desc_t d;
    plan_t p;
    int tag;
    p   = good(100);
    tag = 2000;
    // E at the edges: ceil(6K/5) to 3K double-binary, to 3K+12 binary
    foreach (db_e_cases[i]) begin
      int k;
      int e;
      k = db_e_cases[i][0];
      e = db_e_cases[i][1];
      post(tag % NumQueues, make_db(tag, k, e, 0, 1'b0), p);
      tag++;
      post(tag % NumQueues, make_decode(tag, k, e, 0), p);
      tag++;
      post(tag % NumQueues, make_db(tag, k, e, 1, 1'b1), p);
      tag++;
    end
    // K = 896: the double-binary job is refused, the binary one is not
    post(0, make_db(2100, 896, 2000, 0, 1'b0), p);
    post(1, make_decode(2101, 896, 2000, 0), p);
    post(2, make_db(2102, 896, 2000, 2, 1'b1), p);
    post(3, make_encode(2103, 896, 2000, 2), p);
    // CIRCULATION comes after every other field code
    d = make_db(2110, 896, 2000, 0, 1'b0);
    d.opcode = 8'd0;
    post(0, d, p);
    post(1, make_db(2111, 8512, 20000, 0, 1'b0), p);
    post(2, make_db(2112, 896, 1075, 0, 1'b0), p);
    post(3, make_db(2113, 896, 2700, 0, 1'b0), p);
    post(0, make_db(2114, 896, 2000, 4, 1'b0), p);
    d = make_db(2115, 896, 2000, 0, 1'b0);
    d.max_iter = 5'd0;
    post(1, d, p);
    d = make_db(2116, 896, 2000, 0, 1'b1);
    d.combine = 1'b1;
    post(2, d, p);
    d = make_db(2117, 896, 2000, 0, 1'b0);
    d.w0_rsvd_lo = 2'b01;
    post(3, d, p);
    d = make_db(2118, 896, 2000, 0, 1'b0);
    d.out_addr_hi = 16'hFFFF;
    d.out_addr_lo = 32'hFFFF_FFA0;
    post(0, d, p);
    // Reserved bits beside CODE and LOG_MAP are still refused, with either code
    d = make_db(2120, 1024, 2000, 0, 1'b0);
    d.w0_rsvd_lo = 2'b01;
    post(1, d, p);
    d = make_db(2121, 1024, 2000, 0, 1'b0);
    d.w0_rsvd_lo = 2'b10;
    post(2, d, p);
    d = make_db(2122, 1024, 2000, 0, 1'b1);
    d.w0_rsvd_mid = 3'b010;
    post(3, d, p);
    d = make_decode(2123, 1024, 2000, 0);
    d.w0_rsvd_lo = 2'b01;
    post(0, d, p);
    // The entry comes from the bank of the code: binary K = 2048 and double-binary K = 1536
    // have OK clear, the other code's entries of the same K do not
    table_bad[1][1536/64-1] = 1'b1;
    post(1, make_db(2130, 1536, 3000, 0, 1'b0), p);
    post(2, make_decode(2131, 1536, 3000, 0), p);
    post(3, make_db(2132, 2048, 3000, 0, 1'b0), p);
    post(0, make_decode(2133, 2048, 3000, 0), p);
    post(1, make_db(2134, 1536, 3000, 3, 1'b1), p);
    post(2, make_encode(2135, 1536, 3000, 3), p);
    wait_all();
    check_all_done("double-binary validation");
    table_bad[1][1536/64-1] = 1'b0;
  endtask

  // Every K of the range with the double-binary code: the multiples of 448 are refused with
  // field code 9, decode and encode alike, and every other K reaches the lookup, which the
  // double-binary bank refuses here while the binary bank accepts the same K
  task automatic db_every_k();
    plan_t p;
    int refused;
    p = good(100);
    refused = 0;
    for (int i = 0; i < TableEntries; i++) table_bad[1][i] = 1'b1;
    for (int k = 256; k <= 8192; k += 64) begin
      post(k % NumQueues, make_db(3000 + k / 64, k, 2 * k, k / 64 % 4, 1'b0), p);
      if (k % 448 == 0) begin
        post((k + 1) % NumQueues, make_db(3200 + k / 64, k, 2 * k, 1, 1'b1), p);
        refused++;
      end
    end
    check(refused == 18, "eighteen K values without a circulation state");
    wait_all();
    check_all_done("double-binary K sweep");
    for (int i = 0; i < TableEntries; i++) table_bad[1][i] = 1'b0;
  endtask

  // Double-binary jobs through load, decode, write-back and encode, beside binary ones
  task automatic db_flow();
    desc_t d;
    plan_t p;
    for (int n = 0; n < 24; n++) begin
      int k;
      do k = 64 * $urandom_range(128, 4); while (k % 448 == 0);
      if (n % 4 == 3) begin
        p = good(0);
        p.enc_cycles = $urandom_range(400, 50);
        d = make_db(3400 + n, k, 3 * k, n % 4, 1'b1);
      end else begin
        p = (n % 3 == 0) ? crc_failed($urandom_range(500, 50)) : good($urandom_range(500, 50));
        d = make_db(3400 + n, k, 3 * k - n, n % 4, 1'b0);
        d.pid = 8'(120 + n % 3);
        d.combine = (n % 2 == 0);
        d.harq = (n % 3 != 2);
        p.discarded = d.combine && (n % 5 == 0);
      end
      d.code = (n % 5 != 4);
      if (!d.code && d.opcode == OpDecode) d.e = EWidth'(3 * k + 12);
      post(n % NumQueues, d, p);
    end
    wait_all();
    check_all_done("double-binary flow");
    check(buffer_tag[0] < 0 && buffer_tag[1] < 0, "both buffers free after the double-binary flow");
  endtask

  // Post a descriptor whose field code is given here, so the order of the codes is stated
  // and not only derived by field_code
  task automatic post_code(input int qid, input desc_t d, input plan_t p, input int code);
    check(field_code(d, qctl.cfg.sb_stride) == code, $sformatf(
          "tag %0d is written for field code %0d", d.tag, code));
    post(qid, d, p);
  endtask

  // Decode jobs of both codes in log-MAP mode pass validation and reach the load, the decoder
  // and the write-back with their mode, beside max-log jobs. Encode jobs with LOG_MAP set are
  // refused with field code 10, after every lower code that also fails.
  task automatic log_map_validation();
    desc_t d;
    plan_t p;
    p = good(100);

    // Decode jobs
    d = make_decode(3500, 1024, 2000, 0);
    d.log_map = 1'b1;
    post_code(0, d, p, 0);
    d = make_db(3501, 1024, 2000, 1, 1'b0);
    d.log_map = 1'b1;
    post_code(1, d, p, 0);
    post_code(2, make_decode(3502, 1024, 2000, 2), p, 0);
    post_code(3, make_db(3503, 1024, 2000, 3, 1'b0), p, 0);
    d = make_db(3504, 6144, 18432, 0, 1'b0);
    d.log_map = 1'b1;
    d.early_term = 1'b0;
    d.pid = 8'd140;
    d.combine = 1'b1;
    d.harq = 1'b1;
    post_code(0, d, crc_failed(300), 0);
    d = make_decode(3505, 6144, 18444, 1);
    d.log_map = 1'b1;
    d.pid = 8'd140;
    d.harq = 1'b1;
    post_code(1, d, good(200), 0);
    d = make_decode(3506, 2048, 4000, 0);
    d.log_map = 1'b1;
    d.max_iter = 5'd16;
    post_code(2, d, p, 0);

    // Decode jobs in log-MAP mode that fail other fields
    d = make_decode(3510, 1024, 2000, 0);
    d.log_map = 1'b1;
    d.w0_rsvd_lo = 1'b1;
    post_code(3, d, p, 7);
    d = make_db(3511, 896, 2000, 0, 1'b0);
    d.log_map = 1'b1;
    post_code(0, d, p, 9);
    d = make_decode(3512, 1024, 2000, 0);
    d.log_map = 1'b1;
    d.max_iter = 5'd17;
    post_code(1, d, p, 5);

    // Encode jobs: code 10 alone, with either code and with the fields that an encode ignores
    d = make_encode(3520, 1024, 2000, 0);
    d.log_map = 1'b1;
    post_code(2, d, p, 10);
    d = make_db(3521, 1024, 2000, 2, 1'b1);
    d.log_map = 1'b1;
    post_code(3, d, p, 10);
    d = make_encode(3522, 2048, 4000, 1);
    d.log_map = 1'b1;
    d.max_iter = 5'd0;
    d.early_term = 1'b1;
    d.ndi = 1'b1;
    post_code(0, d, p, 10);

    // Encode jobs: every lower failing code wins over 10
    d = make_encode(3530, 1024, 2000, 0);
    d.log_map = 1'b1;
    d.opcode = 8'd3;
    post_code(1, d, p, 1);
    d = make_encode(3531, 8256, 2000, 0);
    d.log_map = 1'b1;
    post_code(2, d, p, 2);
    d = make_encode(3532, 1024, 1000, 0);
    d.log_map = 1'b1;
    post_code(3, d, p, 3);
    d = make_encode(3533, 1024, 2000, 5);
    d.log_map = 1'b1;
    post_code(0, d, p, 4);
    d = make_encode(3534, 1024, 2000, 0);
    d.log_map = 1'b1;
    d.combine = 1'b1;
    post_code(1, d, p, 6);
    d = make_encode(3535, 1024, 2000, 0);
    d.log_map = 1'b1;
    d.harq = 1'b1;
    post_code(2, d, p, 6);
    d = make_encode(3536, 1024, 2000, 0);
    d.log_map = 1'b1;
    d.w0_rsvd_lo = 1'b1;
    post_code(3, d, p, 7);
    d = make_encode(3537, 1024, 2000, 0);
    d.log_map = 1'b1;
    d.reserved[5] = 32'h8000_0000;
    post_code(0, d, p, 7);
    d = make_encode(3538, 1024, 2000, 0);
    d.log_map = 1'b1;
    d.out_addr_hi = 16'hFFFF;
    d.out_addr_lo = 32'hFFFF_FFA0;
    post_code(1, d, p, 8);
    d = make_db(3539, 896, 2000, 0, 1'b1);
    d.log_map = 1'b1;
    post_code(2, d, p, 9);

    // The same encode job without LOG_MAP passes
    post_code(3, make_encode(3540, 1024, 2000, 0), p, 0);
    post_code(0, make_db(3541, 1024, 2000, 2, 1'b1), p, 0);
    wait_all();
    check_all_done("log-MAP validation");
    check(buffer_tag[0] < 0 && buffer_tag[1] < 0, "both buffers free after the log-MAP jobs");
  endtask


  function automatic desc_t make_export(input int tag, input int k, input int e, input int rv);
    desc_t d;
    d = make_decode(tag, k, e, rv);
    d.export_soft = 1'b1;
    d.soft_addr_lo = 32'h8000_0000 + 32'(tag * 32768);
    d.soft_addr_hi = 16'h0001;
    return d;
  endfunction

  // Wait until the read-out of a tag runs, then a few cycles more
  task automatic wait_readout(input int tag, input int extra);
    int guard;
    guard = 0;
    while (!(wb_active && int'(wb_job.tag) == tag) && guard < 40000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 40000, $sformatf("read-out of tag %0d starts", tag));
    repeat (extra) @(posedge clk);
  endtask

  // Soft-output export: validation of EXPORT and SOFT_ADDR in the order of the field codes
  task automatic export_validation();
    desc_t  d;
    plan_t  p;
    longint top;
    p = good(100);

    // EXPORT on an encode job, alone, with either code, and with the fields an encode ignores
    d = make_encode(4000, 1024, 2000, 0);
    d.export_soft = 1'b1;
    post_code(0, d, p, 11);
    d = make_db(4001, 1024, 2000, 1, 1'b1);
    d.export_soft = 1'b1;
    post_code(1, d, p, 11);
    d = make_encode(4002, 1024, 2000, 0);
    d.export_soft = 1'b1;
    d.max_iter = 5'd0;
    d.ndi = 1'b1;
    post_code(2, d, p, 11);

    // Every lower failing code wins over 11
    d = make_encode(4010, 1024, 2000, 0);
    d.export_soft = 1'b1;
    d.opcode = 8'd3;
    post_code(3, d, p, 1);
    d = make_encode(4011, 1000, 2000, 0);
    d.export_soft = 1'b1;
    post_code(0, d, p, 2);
    d = make_encode(4012, 1024, 1000, 0);
    d.export_soft = 1'b1;
    post_code(1, d, p, 3);
    d = make_encode(4013, 1024, 2000, 4);
    d.export_soft = 1'b1;
    post_code(2, d, p, 4);
    d = make_encode(4014, 1024, 2000, 0);
    d.export_soft = 1'b1;
    d.harq = 1'b1;
    post_code(3, d, p, 6);
    d = make_encode(4015, 1024, 2000, 0);
    d.export_soft = 1'b1;
    d.soft_addr_lo = 32'h100;
    post_code(0, d, p, 7);
    d = make_encode(4016, 1024, 2000, 0);
    d.export_soft = 1'b1;
    d.out_addr_hi = 16'hFFFF;
    d.out_addr_lo = 32'hFFFF_FFA0;
    post_code(1, d, p, 8);
    d = make_db(4017, 896, 2000, 0, 1'b1);
    d.export_soft = 1'b1;
    post_code(2, d, p, 9);
    d = make_encode(4018, 1024, 2000, 0);
    d.export_soft = 1'b1;
    d.log_map = 1'b1;
    post_code(3, d, p, 10);

    // Words 8 and 9 are reserved unless a decode sets EXPORT, and word 9 bits 31:16 always
    d = make_decode(4020, 1024, 2000, 0);
    d.soft_addr_lo = 32'h1;
    post_code(0, d, p, 7);
    d = make_decode(4021, 1024, 2000, 0);
    d.soft_addr_hi = 16'h8000;
    post_code(1, d, p, 7);
    d = make_export(4022, 1024, 2000, 0);
    d.soft_addr_rsvd = 16'h0001;
    post_code(2, d, p, 7);
    d = make_decode(4023, 1024, 2000, 0);
    d.soft_addr_rsvd = 16'h8000;
    post_code(3, d, p, 7);
    d = make_encode(4024, 1024, 2000, 0);
    d.soft_addr_hi = 16'h0010;
    post_code(0, d, p, 7);
    d = make_export(4025, 1024, 2000, 0);
    d.w0_rsvd_lo = 1'b1;
    post_code(1, d, p, 7);

    // SOFT_ADDR + E - 1 at the top of the address space passes, one byte further fails
    top = 64'h1_0000_0000_0000;
    d = make_export(4030, 1024, 2000, 0);
    {d.soft_addr_hi, d.soft_addr_lo} = 48'(top - 2000);
    post_code(2, d, p, 0);
    d = make_export(4031, 1024, 2000, 0);
    {d.soft_addr_hi, d.soft_addr_lo} = 48'(top - 2000 + 1);
    post_code(3, d, p, 8);
    d = make_export(4032, 8192, 24588, 0);
    {d.soft_addr_hi, d.soft_addr_lo} = 48'(top - 24588);
    post_code(0, d, p, 0);
    d = make_export(4033, 8192, 24588, 0);
    {d.soft_addr_hi, d.soft_addr_lo} = 48'(top - 1);
    post_code(1, d, p, 8);
    d = make_export(4034, 1024, 2000, 0);
    {d.soft_addr_hi, d.soft_addr_lo} = 48'hFFFF_FFFF_FFFF;
    post_code(2, d, p, 8);
    // Without EXPORT the same address is a reserved field, code 7 before code 8
    d = make_decode(4035, 1024, 2000, 0);
    {d.soft_addr_hi, d.soft_addr_lo} = 48'hFFFF_FFFF_FFFF;
    post_code(3, d, p, 7);
    // Code 8 of the soft output wins over code 9, and codes 3 and 7 win over it
    d = make_db(4036, 896, 2000, 0, 1'b0);
    d.export_soft = 1'b1;
    {d.soft_addr_hi, d.soft_addr_lo} = 48'hFFFF_FFFF_FF00;
    post_code(0, d, p, 8);
    d = make_export(4037, 1024, 1000, 0);
    {d.soft_addr_hi, d.soft_addr_lo} = 48'hFFFF_FFFF_FF00;
    post_code(1, d, p, 3);
    d = make_export(4038, 1024, 2000, 0);
    {d.soft_addr_hi, d.soft_addr_lo} = 48'hFFFF_FFFF_FF00;
    d.reserved[0] = 32'h1;
    post_code(2, d, p, 7);
    // A decode with EXPORT and a low SOFT_ADDR, and one with SOFT_ADDR 0, pass
    post_code(3, make_export(4039, 1024, 2000, 0), p, 0);
    d = make_export(4040, 1024, 2000, 0);
    {d.soft_addr_hi, d.soft_addr_lo} = '0;
    post_code(0, d, p, 0);
    wait_all();
    check_all_done("export validation");
    check(buffer_tag[0] < 0 && buffer_tag[1] < 0, "both buffers free after the export validation");
  endtask

  // Soft-output export: buffer ownership, read-out, completion order and the interlock
  task automatic export_flow();
    desc_t d;
    plan_t p;

    // Export alone, export with write-back, and neither
    p = good(300);
    p.wb_cycles = 700;
    d = make_export(4100, 1024, 3000, 0);
    d.pid = 8'd150;
    post(0, d, p);
    p = crc_failed(300);
    p.wb_cycles = 700;
    d = make_export(4101, 1024, 3000, 1);
    d.pid = 8'd151;
    d.harq = 1'b1;
    post(1, d, p);
    d = make_decode(4102, 1024, 3000, 2);
    d.pid = 8'd152;
    d.harq = 1'b1;
    post(2, d, good(300));
    p = crc_failed(300);
    p.wb_cycles = 700;
    d = make_export(4103, 1024, 3000, 3);
    d.pid = 8'd153;
    post(3, d, p);
    wait_all();
    check_all_done("export ownership");
    check(wb_started.exists(4100) && !wb_record_of[4100],
          "export alone reads out without a record");
    check(wb_started.exists(4101) && wb_record_of[4101],
          "export with write-back reads out once with the record");
    check(!wb_started.exists(4102), "a job with neither frees its buffer without a read-out");
    check(wb_started.exists(4103) && !wb_record_of[4103],
          "a failed export without HARQ writes no record");
    foreach (wb_started[tag]) begin
      if (tag >= 4100 && tag <= 4103) begin
        check(record_cycle.exists(tag) && wb_done_cycle.exists(tag
              ) && record_cycle[tag] > wb_done_cycle[tag], $sformatf(
              "record of tag %0d after the end of its read-out", tag));
      end
    end
    check(buffer_tag[0] < 0 && buffer_tag[1] < 0, "both buffers free after the export flow");

    // The interlock: an export without a record leaves the process free during its read-out,
    // an export that writes its record back holds it until the read-out ends
    p = good(300);
    p.wb_cycles = 1500;
    d = make_export(4110, 1024, 3000, 0);
    d.pid = 8'd160;
    d.combine = 1'b1;
    d.harq = 1'b1;
    post(0, d, p);
    d = make_decode(4111, 1024, 3000, 1);
    d.pid = 8'd160;
    d.combine = 1'b1;
    post(1, d, good(300));
    wait_all();
    check_all_done("export interlock");
    $display("export interlock: read-out of 4110 %0d to %0d, load of 4111 %0d", wb_started[4110],
             wb_done_cycle[4110], loads_started[4111]);
    check(loads_started.exists(4111) && wb_started.exists(4110) && wb_done_cycle.exists(4110
          ) && loads_started[4111] < wb_done_cycle[4110],
          "a job of the process loads while an export read-out without a record runs");
    p = crc_failed(300);
    p.wb_cycles = 1500;
    d = make_export(4112, 1024, 3000, 0);
    d.pid = 8'd161;
    d.harq = 1'b1;
    post(2, d, p);
    d = make_decode(4113, 1024, 3000, 1);
    d.pid = 8'd161;
    d.combine = 1'b1;
    post(3, d, good(300));
    wait_all();
    check_all_done("export and write-back interlock");
    check(loads_started.exists(4113) && wb_done_cycle.exists(4112
          ) && loads_started[4113] > wb_done_cycle[4112],
          "a job of the process waits for a read-out that writes the record");

    // Soft-output responses held long after the record's: the next job of the process
    // loads at the end of the record part, and the record still waits for the soft output
    p = crc_failed(300);
    p.wb_cycles = 600;
    p.soft_tail = 3000;
    d = make_export(4114, 1024, 3000, 0);
    d.pid = 8'd162;
    d.harq = 1'b1;
    post(0, d, p);
    d = make_decode(4115, 1024, 3000, 1);
    d.pid = 8'd162;
    d.combine = 1'b1;
    post(1, d, good(300));
    wait_all();
    check_all_done("interlock at the end of the record part");
    $display("record part of 4114 ends %0d, read-out done %0d, load of 4115 %0d",
             wb_record_done_cycle[4114], wb_done_cycle[4114], loads_started[4115]);
    check(wb_record_of[4114] && wb_record_done_cycle.exists(4114) && wb_done_cycle.exists(4114
          ) && wb_done_cycle[4114] > wb_record_done_cycle[4114] + 2900,
          "soft output of 4114 answered long after its record writes");
    check(loads_started.exists(4115
          ) && loads_started[4115] - wb_record_done_cycle[4114] inside {[1 : 19]},
          "a job of the process loads once the record part of the read-out has ended");
    check(record_cycle.exists(4114) && record_cycle[4114] > wb_done_cycle[4114],
          "record of 4114 after the end of its soft output");
  endtask

  // Soft-output export: errors, watchdog phases and their pause rules, and aborts
  // End of the record part a few cycles before the end of a read-out, as the soft-buffer
  // manager reports it after the header's response. The next job of the process was picked
  // on the record part's end, so its load start must not meet a process that is held again
  // when the read-out ends and its context waits one cycle for its record.
  task automatic record_part_end();
    desc_t d;
    plan_t p;
    for (int tail = 1; tail <= 4; tail++) begin
      int first = 4118 + 2 * tail;
      int next = first + 1;
      int record_end;
      p = crc_failed(300);
      p.wb_cycles = 200;
      p.soft_tail = tail;
      d = make_decode(first, 1024, 3000, 0);
      d.pid = 8'(180 + tail);
      d.harq = 1'b1;
      post(0, d, p);
      d = make_decode(next, 1024, 3000, 1);
      d.pid = 8'(180 + tail);
      d.combine = 1'b1;
      post(1, d, good(300));
      wait_all();
      check_all_done($sformatf("record part ending %0d cycles before the read-out", tail));
      check(wb_record_of[first] && wb_record_done_cycle.exists(first) && wb_done_cycle.exists(first
            ) && loads_started.exists(next) && record_cycle.exists(first), $sformatf(
            "record part, read-out, load and record of the pair %0d, %0d", first, next));
      record_end = wb_record_done_cycle[first];
      check(wb_done_cycle[first] == record_end + tail, $sformatf(
            "read-out of %0d ends %0d cycles after its record part", first, tail));
      check(loads_started[next] - record_end inside {[1 : 19]}, $sformatf(
            "%0d loads once the record part of %0d has ended", next, first));
      check(record_cycle[first] > wb_done_cycle[first], $sformatf(
            "record of %0d after the end of its read-out", first));
    end
  endtask

  task automatic export_faults();
    desc_t d;
    plan_t p;
    qctl.cfg.wdog_limit = 16'd100;

    // Error responses in the read-out, and the phase 5 precedence of the decoded output
    p = good(200);
    p.wb_error = 1'b1;
    p.wb_phase = PhaseSoftOutput;
    post(0, make_export(4200, 1024, 3000, 0), p);
    p = good(200);
    p.wb_error = 1'b1;
    p.wb_phase = PhaseLlrRead;
    d = make_export(4201, 1024, 3000, 0);
    d.combine = 1'b1;
    d.pid = 8'd170;
    post(1, d, p);
    p = crc_failed(200);
    p.wb_error = 1'b1;
    p.wb_phase = PhaseRecordWrite;
    d = make_export(4202, 1024, 3000, 0);
    d.harq = 1'b1;
    d.pid = 8'd171;
    post(2, d, p);
    p = good(200);
    p.wb_error = 1'b1;
    p.wb_phase = PhaseSoftOutput;
    p.wb_cycles = 50;
    p.out_cycles = 900;
    p.status = StatusDmaWriteError;
    p.flags = '0;
    post(3, make_export(4203, 1024, 3000, 0), p);
    wait_all();
    check_all_done("read-out errors");

    // Watchdog in each phase of the read-out, with and without the soft output requested
    p = good(200);
    p.wb_stall = 1'b1;
    p.wb_phase = PhaseSoftOutput;
    p.wb_pending = 1'b1;
    post(0, make_export(4210, 1024, 3000, 0), p);
    p = good(200);
    p.wb_stall = 1'b1;
    p.wb_phase = PhaseLlrRead;
    d = make_export(4211, 1024, 3000, 0);
    d.combine = 1'b1;
    d.pid = 8'd172;
    post(1, d, p);
    p = good(200);
    p.wb_stall = 1'b1;
    p.wb_phase = PhaseLlrRead;
    p.wb_pending = 1'b1;
    d = make_export(4212, 1024, 3000, 0);
    d.combine = 1'b1;
    d.pid = 8'd173;
    post(2, d, p);
    p = crc_failed(200);
    p.wb_stall = 1'b1;
    p.wb_phase = PhaseRecordWrite;
    p.wb_pending = 1'b1;
    d = make_export(4213, 1024, 3000, 0);
    d.harq = 1'b1;
    d.pid = 8'd174;
    post(3, d, p);
    p = crc_failed(200);
    p.wb_stall = 1'b1;
    p.wb_phase = PhaseRecordWrite;
    d = make_export(4214, 1024, 3000, 0);
    d.harq = 1'b1;
    d.pid = 8'd175;
    post(0, d, p);
    wait_all();
    check_all_done("read-out watchdog");

    // A read-out that works longer than the window, or waits in stretches shorter than it,
    // never times out
    p = good(200);
    p.wb_cycles = 800;
    p.wb_blips = 6;
    post(1, make_export(4220, 1024, 3000, 0), p);
    p = crc_failed(200);
    p.wb_cycles = 800;
    p.wb_blips = 4;
    d = make_export(4221, 1024, 3000, 0);
    d.harq = 1'b1;
    d.pid = 8'd176;
    post(2, d, p);
    wait_all();
    check_all_done("read-out pauses");

    // A watchdog stop of the export read-out frees the buffer for the next load
    p = good(200);
    p.wb_stall = 1'b1;
    p.wb_phase = PhaseSoftOutput;
    p.wb_pending = 1'b1;
    post(3, make_export(4230, 1024, 3000, 0), p);
    post(0, make_decode(4231, 1024, 3000, 0), good(200));
    wait_all();
    check_all_done("read-out watchdog stop");
    check(wb_aborts > 0 && buffer_tag[0] < 0 && buffer_tag[1] < 0,
          "the stopped read-out frees its buffer");
    qctl.cfg.wdog_limit = 16'd2000;

    // Queue reset in an export read-out: the read-out stops, no record, the buffer is freed
    begin
      int guard;
      int aborts;
      p = good(200);
      p.wb_cycles = 20000;
      d = make_export(4240, 1024, 3000, 0);
      post(1, d, p);
      wait_readout(4240, 50);
      flushed[key(1, next_index[1]==0?1023 : next_index[1]-1)] = 1'b1;
      aborts = wb_aborts;
      qctl.qreset_req[1] <= 1'b1;
      guard = 0;
      while (!qctl.qreset_done[1] && guard < 1000) begin
        @(posedge clk);
        guard++;
      end
      check(qctl.qreset_done[1] && wb_aborts == aborts + 1, $sformatf(
            "queue reset in the export read-out aborts it and ends in %0d cycles", guard));
      qctl.qreset_req[1] <= 1'b0;
      wait_all();
      check(buffer_tag[0] < 0 && buffer_tag[1] < 0, "both buffers free after the export reset");
    end
  endtask

  // A running read-out is stopped by an error of its job's decoded output, and then waits for
  // the writes it issued before its done, which the record follows. A watchdog expiry, a queue
  // reset and a decoder abort still abort it.
  task automatic readout_stops();
    desc_t d;
    plan_t p;
    int stops;
    int aborts;
    int retired;
    string kind[4] = '{"a write-back", "an export", "an export with write-back",
                       "an export that fails after its stop"};
    qctl.cfg.wdog_limit = 16'd2000;

    // Output error 400 cycles into a read-out of 3000, which then waits 800 cycles for its
    // writes. The next job of the write-back's process waits for them too.
    for (int n = 0; n < 4; n++) begin
      int tag;
      string name;
      tag = 4400 + n;
      name = $sformatf("decoded-output error in the read-out of %s", kind[n]);
      stops = wb_stops;
      aborts = wb_aborts;
      retired = wb_retired_seen;
      p = (n == 0 || n == 2) ? crc_failed(200) : good(200);
      p.wb_cycles = 3000;
      p.out_cycles = 400;
      p.status = StatusDmaWriteError;
      p.flags = '0;
      p.stop_drain = 800;
      if (n == 3) begin
        p.wb_error = 1'b1;
        p.wb_phase = PhaseSoftOutput;
      end
      d = (n == 0) ? make_decode(tag, 1024, 3000, 0) : make_export(tag, 1024, 3000, 0);
      d.pid = 8'(190 + n);
      d.harq = (n == 0 || n == 2);
      post(n, d, p);
      if (n == 0) begin
        d = make_decode(4410, 1024, 3000, 1);
        d.pid = 8'd190;
        d.combine = 1'b1;
        post(3, d, good(200));
      end
      wait_all();
      check_all_done(name);
      $display("%s: stop %0d, read-out done %0d, record %0d", name,
               wb_stop_cycle.exists(tag) ? wb_stop_cycle[tag] : -1,
               wb_done_cycle.exists(tag) ? wb_done_cycle[tag] : -1,
               record_cycle.exists(tag) ? record_cycle[tag] : -1);
      check(wb_stops == stops + 1 && wb_aborts == aborts && wb_retired_seen == retired, $sformatf(
            "%s: %0d stops, %0d aborts, %0d cycles with a retired ID", name, wb_stops - stops,
            wb_aborts - aborts, wb_retired_seen - retired));
      check(wb_stop_cycle.exists(tag) && wb_done_cycle.exists(tag) && record_cycle.exists(tag) &&
            wb_done_cycle[tag] >= wb_stop_cycle[tag] + 800 && record_cycle[tag] > wb_done_cycle[tag],
            $sformatf("%s: stop at %0d, read-out done at %0d, record at %0d", name,
                      wb_stop_cycle.exists(tag) ? wb_stop_cycle[tag] : -1,
                      wb_done_cycle.exists(tag) ? wb_done_cycle[tag] : -1,
                      record_cycle.exists(tag) ? record_cycle[tag] : -1));
      if (n == 0) begin
        check(loads_started.exists(4410) && loads_started[4410] > wb_done_cycle[tag], $sformatf(
              "%s: the next job of the process loads at %0d, after the read-out's done", name,
              loads_started.exists(4410) ? loads_started[4410] : -1));
      end
      check(buffer_tag[0] < 0 && buffer_tag[1] < 0, $sformatf("%s: both buffers free", name));
    end

    // Read-out watchdog in phase 6, for a write-back alone and for an export that writes its
    // record back, whose soft output counts as pending once its read-out has begun
    qctl.cfg.wdog_limit = 16'd100;
    stops = wb_stops;
    aborts = wb_aborts;
    p = crc_failed(200);
    p.wb_stall = 1'b1;
    p.wb_phase = PhaseRecordWrite;
    d = make_decode(4420, 1024, 3000, 0);
    d.pid = 8'd194;
    d.harq = 1'b1;
    post(0, d, p);
    p.wb_pending = 1'b1;
    d = make_export(4421, 1024, 3000, 0);
    d.pid = 8'd195;
    d.harq = 1'b1;
    post(1, d, p);
    wait_all();
    check_all_done("read-out watchdog in phase 6");
    check(wb_aborts == aborts + 2 && wb_stops == stops, $sformatf(
          "read-out watchdog in phase 6: %0d aborts, %0d stops", wb_aborts - aborts,
          wb_stops - stops));

    // Decoder abort on an output watchdog while the read-out runs
    stops = wb_stops;
    aborts = wb_aborts;
    p = crc_failed(200);
    p.wb_cycles = 5000;
    p.out_stall = 1'b1;
    d = make_export(4430, 1024, 3000, 0);
    d.pid = 8'd196;
    d.harq = 1'b1;
    post(2, d, p);
    wait_all();
    check_all_done("decoder abort in a read-out");
    check(wb_aborts == aborts + 1 && wb_stops == stops, $sformatf(
          "decoder abort in a read-out: %0d aborts, %0d stops", wb_aborts - aborts,
          wb_stops - stops));
    qctl.cfg.wdog_limit = 16'd2000;

    // Queue reset in a read-out that exports and writes back
    begin
      int guard;
      stops = wb_stops;
      aborts = wb_aborts;
      p = crc_failed(200);
      p.wb_cycles = 20000;
      d = make_export(4440, 1024, 3000, 0);
      d.pid = 8'd197;
      d.harq = 1'b1;
      post(3, d, p);
      wait_readout(4440, 50);
      flushed[key(3, next_index[3] == 0 ? 1023 : next_index[3] - 1)] = 1'b1;
      qctl.qreset_req[3] <= 1'b1;
      guard = 0;
      while (!qctl.qreset_done[3] && guard < 1000) begin
        @(posedge clk);
        guard++;
      end
      check(qctl.qreset_done[3] && wb_aborts == aborts + 1 && wb_stops == stops, $sformatf(
            "queue reset in a read-out: %0d aborts, %0d stops, ends in %0d cycles",
            wb_aborts - aborts, wb_stops - stops, guard));
      qctl.qreset_req[3] <= 1'b0;
      wait_all();
      check(buffer_tag[0] < 0 && buffer_tag[1] < 0, "both buffers free after the read-out reset");
    end
  endtask

  // Global reset in an export read-out: every context and buffer comes back free
  task automatic export_global_reset();
    desc_t d;
    plan_t p;
    int id;
    p = good(200);
    p.wb_cycles = 20000;
    d = make_export(4300, 1024, 3000, 0);
    post(2, d, p);
    id = key(2, next_index[2] == 0 ? 1023 : next_index[2] - 1);
    wait_readout(4300, 50);
    flushed[id] = 1'b1;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    check(!wb.start_valid && !wb.abort, "no read-out offered in reset");
    buffer_tag[0] = -1;
    buffer_tag[1] = -1;
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    check(
        dut.buf_state[0] == 0 && dut.buf_state[1] == 0 && dut.ctx_state == '0 &&
          dut.ctx_wb_busy == '0 && dut.ctx_wb_need == '0 && qctl.idle,
        "global reset in the export read-out frees every buffer and context");
  endtask

  initial begin
    desc_t d;
    plan_t p;
    void'($urandom(Seed));
    qctl.cfg = '0;
    qctl.cfg.enable = 1'b1;
    qctl.cfg.wdog_limit = 16'd2000;
    qctl.cfg.sb_stride = 32'h8000;
    qctl.qreset_req = '0;
    load.abort = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    check(qctl.idle, "idle after reset");

    // Validation: one descriptor per field code, each failing only that field
    table_bad[0][2048/64-1] = 1'b1;
    p = good(100);
    d = make_decode(1, 1024, 2000, 0);
    d.opcode = 8'd3;
    post(0, d, p);
    d = make_decode(2, 1000, 2000, 0);
    post(0, d, p);
    d = make_decode(3, 1024, 1228, 0);
    post(0, d, p);
    d = make_decode(4, 1024, 3085, 0);
    post(0, d, p);
    d = make_decode(5, 1024, 2000, 4);
    post(0, d, p);
    d = make_decode(6, 1024, 2000, 0);
    d.max_iter = 5'd17;
    post(0, d, p);
    d = make_decode(7, 1024, 2000, 0);
    d.max_iter = 5'd0;
    post(0, d, p);
    d = make_decode(8, 1024, 2000, 0);
    d.opcode = OpEncode;
    d.harq = 1'b1;
    post(0, d, p);
    d = make_decode(9, 1024, 2000, 0);
    d.reserved[3] = 32'h10;
    post(0, d, p);
    d = make_decode(10, 1024, 2000, 0);
    d.w2_rsvd[0] = 1'b1;
    post(0, d, p);
    d = make_decode(11, 1024, 2000, 0);
    d.in_addr_hi = 16'hFFFF;
    d.in_addr_lo = 32'hFFFF_F900;
    post(0, d, p);
    d = make_decode(12, 1024, 2000, 0);
    d.in_addr_hi = 16'hFFFF;
    d.in_addr_lo = 32'hFFFF_F830;
    post(0, d, p);
    d = make_decode(13, 1024, 2000, 0);
    d.out_addr_hi = 16'hFFFF;
    d.out_addr_lo = 32'hFFFF_FF80;
    post(0, d, p);
    d = make_decode(14, 8256, 2000, 5);
    d.reserved[0] = 1;
    post(0, d, p);
    d = make_decode(15, 2048, 4000, 1);
    post(0, d, p);
    d = make_decode(16, 1024, 2000, 0);
    d.opcode = OpEncode;
    d.max_iter = 0;
    post(0, d, p);
    d = make_decode(17, 256, 308, 3);
    post(0, d, p);
    d = make_decode(18, 8192, 24588, 0);
    post(0, d, p);
    d = make_decode(19, 1024, 1229, 0);
    post(0, d, p);
    d = make_decode(20, 1024, 3084, 0);
    post(0, d, p);
    desc_error[DescBase+20*64] = 1'b1;
    d = make_decode(21, 1024, 2000, 0);
    post(0, d, p);
    d = make_decode(22, 1024, 2000, 0);
    d.combine = 1'b1;
    d.w3_rsvd = 8'h01;
    post(0, d, p);
    wait_all();
    check_all_done("validation");

    // Decode jobs on every queue with mixed results, short and long decodes
    for (int n = 0; n < 16; n++) begin
      p = good($urandom_range(600, 50));
      if (n % 3 == 1) begin
        p.status = StatusCrcFail;
        p.flags = 8'h02;
        p.half_iters = 32;
        p.crc_rem = 24'h123456 + n;
      end
      d = make_decode(100 + n, 64 * $urandom_range(128, 4), 0, $urandom_range(3));
      d.e = EWidth'(3 * int'(d.k));
      d.combine = (n % 5 == 2);
      d.harq = (n % 5 == 3);
      p.discarded = d.combine && (n % 2 == 0);
      d.pid = 8'(n);
      post(n % NumQueues, d, p);
    end
    wait_all();
    check_all_done("decode flow");

    // Load error, and the watchdog in each phase with a short window
    qctl.cfg.wdog_limit = 16'd100;
    p = good(100);
    p.load_error = 1'b1;
    d = make_decode(200, 1024, 3000, 0);
    post(1, d, p);
    p = good(100);
    p.load_stall = 1'b1;
    d = make_decode(201, 1024, 3000, 0);
    post(2, d, p);
    p = good(100);
    p.out_stall = 1'b1;
    d = make_decode(202, 1024, 3000, 0);
    post(3, d, p);
    desc_stall[DescBase+64'h1_0000*1+64*next_index[1]] = 1'b1;
    d = make_decode(203, 1024, 3000, 0);
    post(1, d, good(100));
    wait_all();
    check_all_done("faults");

    // A descriptor read that the client refuses while idle times out, and the next
    // descriptor of the queue is fetched
    desc_stall[DescBase+64'h1_0000*2+64*next_index[2]] = 1'b1;
    desc_refused[DescBase+64'h1_0000*2+64*next_index[2]] = 1'b1;
    d = make_decode(204, 1024, 3000, 0);
    post(2, d, good(100));
    d = make_decode(205, 1024, 3000, 0);
    post(2, d, good(100));
    wait_all();
    check_all_done("refused descriptor read");

    // A long decode with jobs waiting for the decoder must not time out
    p = good(3000);
    d = make_decode(300, 6144, 18444, 0);
    post(0, d, p);
    for (int n = 0; n < 3; n++) begin
      d = make_decode(301 + n, 6144, 18444, 0);
      post(n + 1, d, good(200));
    end
    wait_all();
    check_all_done("long decode with a short watchdog");

    // HARQ interlock: the second job of a process loads only after the first record
    qctl.cfg.wdog_limit = 16'd2000;
    p = good(800);
    d = make_decode(400, 1024, 3000, 0);
    d.pid = 8'd77;
    d.harq = 1'b1;
    post(0, d, p);
    d = make_decode(401, 1024, 3000, 0);
    d.pid = 8'd77;
    d.combine = 1'b1;
    post(1, d, good(100));
    d = make_decode(402, 1024, 3000, 0);
    d.pid = 8'd78;
    post(2, d, good(100));
    wait_all();
    check(loads_started.exists(401) && loads_started.exists(400
          ) && loads_started[401] > loads_started[400] + 800,
          "interlocked job loads after the older job of its process");
    check(loads_started.exists(402) && loads_started[402] < loads_started[400] + 800,
          "job of another process is not held");
    check_all_done("interlock");

    // Jobs staged behind a busy loader and full buffers load and decode in fetch order
    load_order.delete();
    dec_order.delete();
    max_load_eligible = 0;
    p = good(600);
    p.load_cycles = 400;
    d = make_decode(600, 1024, 3000, 0);
    post(0, d, p);
    for (int n = 1; n < 4; n++) begin
      d = make_decode(600 + n, 1024, 3000, 0);
      post(n, d, good(100));
    end
    wait_all();
    check_all_done("oldest first");
    check(max_load_eligible >= 2, $sformatf(
          "two contexts were eligible for a load at once (%0d)", max_load_eligible));
    check(
        load_order.size() == 4 && load_order[0] == 600 && load_order[1] == 601 &&
            load_order[2] == 602 && load_order[3] == 603,
        $sformatf("loads start in fetch order (%p)", load_order));
    check(
        dec_order.size() == 4 && dec_order[0] == 600 && dec_order[1] == 601 &&
            dec_order[2] == 602 && dec_order[3] == 603,
        $sformatf("decodes start in fetch order (%p)", dec_order));

    // Queue reset that meets a job decoding, then one draining its output
    p = good(20000);
    d = make_decode(700, 1024, 3000, 0);
    post(1, d, p);
    reset_in_decoder(1, 700, 1'b0, 20000);
    wait_all();
    p = good(100);
    p.out_cycles = 20000;
    d = make_decode(701, 1024, 3000, 0);
    post(3, d, p);
    reset_in_decoder(3, 701, 1'b1, 20000);
    wait_all();
    check_all_done("queue reset in the decoder");
    check(buffer_tag[0] < 0 && buffer_tag[1] < 0, "both buffers free after the resets");

    // Queue reset with jobs of queue 2 staged, loading and decoding
    for (int n = 0; n < 4; n++) begin
      d = make_decode(500 + n, 2048, 6000, 0);
      post(2, d, good(1500));
      d = make_decode(510 + n, 1024, 3000, 0);
      post(0, d, good(300));
    end
    repeat (900) @(posedge clk);
    qctl.qreset_req[2] <= 1'b1;
    dropped_queue = 2;
    begin
      int guard;
      guard = 0;
      while (!qctl.qreset_done[2] && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(qctl.qreset_done[2], "queue reset completes");
    end
    qctl.qreset_req[2] <= 1'b0;
    foreach (posts[n]) if (posts[n].qid == 2) posts.delete(n);
    wait_all();
    check_all_done("queue reset");
    check(buffer_tag[0] < 0 && buffer_tag[1] < 0, "both buffers free at the end");
    check(qctl.idle, "idle at the end");
    check(qctl.idle, "idle at the end");
    foreach (expected[id]) if (id / 4096 == dropped_queue) flushed[id] = 1'b1;
    dropped_queue = -1;

    // Write-back of a failed HARQ decode holds its buffer until the read-out ends, and the
    // next job of the process loads only once the last record write has its response
    p = crc_failed(600);
    p.wb_cycles = 900;
    d = make_decode(800, 1024, 3000, 0);
    d.pid = 8'd90;
    d.harq = 1'b1;
    post(0, d, p);
    p = good(300);
    p.discarded = 1'b1;
    d = make_decode(801, 1024, 3000, 1);
    d.pid = 8'd90;
    d.combine = 1'b1;
    d.harq = 1'b1;
    post(1, d, p);
    d = make_decode(802, 1024, 3000, 0);
    d.pid = 8'd91;
    d.harq = 1'b1;
    post(2, d, good(300));
    d = make_decode(803, 1088, 3000, 0);
    d.pid = 8'd90;
    post(3, d, good(300));
    wait_all();
    check_all_done("write-back");
    check(wb_started.exists(800) && wb_done_cycle.exists(800), "write-back of tag 800 ran");
    $display("write-back: loads 800 %0d 801 %0d 802 %0d 803 %0d, write-back %0d to %0d",
             loads_started[800], loads_started[801], loads_started[802], loads_started[803],
             wb_started[800], wb_done_cycle[800]);
    check(loads_started.exists(801) && loads_started[801] > wb_done_cycle[800],
          "a combining job of the process loads after the write-back's last response");
    check(loads_started.exists(802) && loads_started[802] < wb_done_cycle[800],
          "a job of another process loads during the write-back");
    check(loads_started.exists(803) && loads_started[803] < wb_done_cycle[800],
          "a job that uses no record is not held");
    check(!wb_started.exists(801) && !wb_started.exists(802), "no write-back after a pass");

    // A record write error, then a record write stall past a short watchdog; the job of the
    // same process waits for the aborted write-back to drain
    qctl.cfg.wdog_limit = 16'd100;
    p = crc_failed(200);
    p.wb_error = 1'b1;
    d = make_decode(810, 1024, 3000, 0);
    d.pid = 8'd92;
    d.harq = 1'b1;
    post(1, d, p);
    p = crc_failed(200);
    p.wb_stall = 1'b1;
    d = make_decode(811, 1024, 3000, 0);
    d.pid = 8'd93;
    d.harq = 1'b1;
    post(2, d, p);
    d = make_decode(812, 1024, 3000, 0);
    d.pid = 8'd93;
    d.combine = 1'b1;
    post(3, d, good(100));
    d = make_decode(813, 1024, 3000, 0);
    d.pid = 8'd95;
    d.harq = 1'b1;
    post(0, d, crc_failed(200));
    wait_all();
    check_all_done("record write faults");
    check(loads_started.exists(812) && wb_retired_end.exists(811
          ) && loads_started[812] > wb_retired_end[811],
          "the held job loads after the retired record writes of its process are answered");
    check(wb_started.exists(813) && wb_done_cycle.exists(811) && wb_retired_end.exists(811
          ) && wb_started[813] > wb_done_cycle[811] && wb_started[813] < wb_retired_end[811],
          "the write-back of another process starts while the retired record writes wait");

    // A write-back refused while those of another process are held sets no hold, so the
    // next job of its process loads before the held writes are answered
    p = crc_failed(200);
    p.wb_stall = 1'b1;
    d = make_decode(814, 1024, 3000, 0);
    d.pid = 8'd96;
    d.harq = 1'b1;
    post(1, d, p);
    p = crc_failed(200);
    p.wb_stall = 1'b1;
    p.wb_refused = 1'b1;
    d = make_decode(815, 1024, 3000, 0);
    d.pid = 8'd97;
    d.harq = 1'b1;
    post(2, d, p);
    d = make_decode(816, 1024, 3000, 0);
    d.pid = 8'd97;
    d.combine = 1'b1;
    post(3, d, good(100));
    wait_all();
    check_all_done("refused write-back");
    $display("refused write-back: 814 done %0d, held until %0d, 815 done %0d, 816 load %0d",
             wb_done_cycle[814], wb_retired_end[814], wb_done_cycle[815], loads_started[816]);
    check(wb_done_cycle.exists(815) && wb_retired_end.exists(814
          ) && wb_done_cycle[815] < wb_retired_end[814],
          "the refused write-back ends while the record writes of another process are held");
    check(loads_started.exists(816
          ) && loads_started[816] > wb_done_cycle[815] && loads_started[816] < wb_retired_end[814],
          "the next job of a refused write-back's process loads before those writes are answered");

    // Queue reset during a write-back: no record, the abort goes out and the reset waits
    qctl.cfg.wdog_limit = 16'd2000;
    begin
      int guard;
      int aborts;
      p = crc_failed(200);
      p.wb_cycles = 20000;
      d = make_decode(820, 1024, 3000, 0);
      d.pid = 8'd94;
      d.harq = 1'b1;
      post(1, d, p);
      guard = 0;
      while (!(wb_active && int'(wb_job.tag) == 820) && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      check(guard < 20000, "write-back of tag 820 starts");
      flushed[key(1, next_index[1]==0?1023 : next_index[1]-1)] = 1'b1;
      aborts = wb_aborts;
      repeat (50) @(posedge clk);
      qctl.qreset_req[1] <= 1'b1;
      guard = 0;
      while (!qctl.qreset_done[1] && guard < 1000) begin
        @(posedge clk);
        guard++;
      end
      check(qctl.qreset_done[1] && wb_aborts == aborts + 1, $sformatf(
            "queue reset in the write-back aborts it and ends in %0d cycles", guard));
      qctl.qreset_req[1] <= 1'b0;
      wait_all();
      check(buffer_tag[0] < 0 && buffer_tag[1] < 0, "both buffers free after the reset");
    end

    // An output write error stops the write-back that runs beside it, and skips one that
    // waits for the write-back unit
    begin
      int aborts;
      int stops;
      aborts = wb_aborts;
      stops = wb_stops;
      p = crc_failed(200);
      p.wb_cycles = 3000;
      p.status = StatusDmaWriteError;
      d = make_decode(840, 1024, 3000, 0);
      d.pid = 8'd95;
      d.harq = 1'b1;
      post(0, d, p);
      p = crc_failed(200);
      p.wb_cycles = 3000;
      d = make_decode(841, 1024, 3000, 0);
      d.pid = 8'd96;
      d.harq = 1'b1;
      post(1, d, p);
      p = crc_failed(100);
      p.status = StatusDmaWriteError;
      d = make_decode(842, 1024, 3000, 0);
      d.pid = 8'd97;
      d.harq = 1'b1;
      post(2, d, p);
      wait_all();
      check_all_done("output errors beside a write-back");
      check(wb_stops == stops + 1 && wb_aborts == aborts && wb_started.exists(840) &&
            !wb_started.exists(842), $sformatf(
            "output error stops a running write-back and skips a waiting one (%0d stops, %0d aborts)",
            wb_stops - stops, wb_aborts - aborts));
      check(buffer_tag[0] < 0 && buffer_tag[1] < 0, "both buffers free after the output errors");
    end

    // Encode jobs pass a decode that waits for a buffer, and results keep start order
    enc_order.delete();
    load_order.delete();
    p = good(3000);
    d = make_decode(900, 6144, 18444, 0);
    post(0, d, p);
    d = make_decode(901, 6144, 18444, 0);
    post(0, d, good(3000));
    d = make_decode(902, 6144, 18444, 0);
    post(0, d, good(500));
    for (int n = 0; n < 4; n++) begin
      p = good(0);
      p.enc_cycles = 300 + 200 * (n % 2);
      if (n == 3) p.status = StatusDmaReadError;
      d = make_encode(910 + n, 6144, 18444, n);
      post(1 + n % 2, d, p);
    end
    wait_all();
    check_all_done("encode passes decode");
    check(enc_order.size() == 4 && enc_started.exists(913) && loads_started.exists(902
          ) && enc_started[913] < loads_started[902],
          "encode jobs start while a decode waits for an input buffer");

    // Encode watchdog in each phase, and a queue reset of a running encode
    qctl.cfg.wdog_limit = 16'd100;
    p = good(0);
    p.enc_stall = 1'b1;
    p.enc_phase = PhasePayloadRead;
    d = make_encode(920, 1024, 3000, 0);
    post(0, d, p);
    p.enc_phase = PhaseEncodedWrite;
    d = make_encode(921, 1024, 3000, 0);
    post(1, d, p);
    p.enc_phase = PhaseEncode;
    d = make_encode(922, 1024, 3000, 0);
    post(2, d, p);
    d = make_decode(923, 1024, 3000, 0);
    post(3, d, good(200));
    wait_all();
    check_all_done("encode timeouts");
    qctl.cfg.wdog_limit = 16'd2000;
    begin
      int guard;
      p = good(0);
      p.enc_cycles = 20000;
      d = make_encode(930, 1024, 3000, 0);
      post(2, d, p);
      guard = 0;
      while (!(enc_started.exists(
          930
      )) && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      flushed[key(2, next_index[2]==0?1023 : next_index[2]-1)] = 1'b1;
      repeat (30) @(posedge clk);
      qctl.qreset_req[2] <= 1'b1;
      guard = 0;
      while (!qctl.qreset_done[2] && guard < 1000) begin
        @(posedge clk);
        guard++;
      end
      check(qctl.qreset_done[2] && enc_jobs.size() == 0, $sformatf(
            "queue reset of a running encode ends in %0d cycles", guard));
      qctl.qreset_req[2] <= 1'b0;
    end
    wait_all();
    check(qctl.idle, "idle after the encode tests");

    // Random mix on all queues: few processes, so the interlock meets often, with
    // write-backs, encodes and faults in every phase
    qctl.cfg.wdog_limit = 16'd300;
    for (int n = 0; n < 120; n++) begin
      int roll;
      roll = $urandom_range(99);
      if ($urandom_range(99) < 30) begin
        p = good(0);
        p.enc_cycles = $urandom_range(600, 50);
        if (roll < 8) begin
          p.enc_stall = 1'b1;
          p.enc_phase = phase_e'($urandom_range(0, 2) == 0 ? PhasePayloadRead :
                                 $urandom_range(0, 1) == 0 ? PhaseEncode : PhaseEncodedWrite);
        end else if (roll < 16) begin
          p.status = StatusDmaReadError;
        end
        d   = make_encode(1000 + n, 64 * $urandom_range(128, 4), 0, $urandom_range(3));
        d.e = EWidth'(3 * int'(d.k));
      end else begin
        p = (roll < 45) ? crc_failed($urandom_range(800, 50)) : good($urandom_range(800, 50));
        p.load_cycles = $urandom_range(400, 50);
        p.wb_cycles = $urandom_range(600, 50);
        d = make_decode(1000 + n, 64 * $urandom_range(128, 4), 0, $urandom_range(3));
        d.e = EWidth'(3 * int'(d.k));
        d.pid = 8'(100 + $urandom_range(3));
        d.combine = $urandom_range(1);
        d.harq = $urandom_range(1);
        roll = $urandom_range(99);
        if (roll < 5) begin
          p.load_error = 1'b1;
        end else if (roll < 10) begin
          p.out_stall = 1'b1;
        end else begin
          p.discarded = d.combine && $urandom_range(1);
          if (roll < 20) p.wb_error = 1'b1;
          else if (roll < 25) p.wb_stall = 1'b1;
        end
      end
      post($urandom_range(3), d, p);
    end
    wait_all();
    check_all_done("random mix");
    check(buffer_tag[0] < 0 && buffer_tag[1] < 0, "both buffers free after the random mix");
    check(qctl.idle, "idle after the random mix");

    // Double-binary jobs: the CODE bit, its E range and circulation check, the lookup bank
    // and the code handed to the units
    qctl.cfg.wdog_limit = 16'd2000;
    db_validation();
    db_every_k();
    db_flow();

    // Log-MAP mode: the LOG_MAP bit, its field code and the mode handed to the units
    log_map_validation();

    // Soft-output export
    export_validation();
    export_flow();
    record_part_end();
    export_faults();
    readout_stops();

    $display("longest stall-to-record latency %0d cycles with a 100-cycle window",
             max_fault_latency);
    check(max_fault_latency > 100, "every stall case was measured");

    // Last, because it drops the whole block
    export_global_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish(0);
  end
endmodule
