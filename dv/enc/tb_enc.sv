// Unit testbench of wk_encoder with the real DMA and a random AXI memory,
// checked byte for byte against the reference model's encoder, rate matching
// and packing for both codes
module tb_enc;
  import wk_pkg::*;
  import wk_model_dpi_pkg::*;

  localparam logic [47:0] Base = 48'h5a_0000_0000;
  localparam int MemBytes = 1 << 22;
  localparam int Regions = 8;
  localparam int RegionBytes = 1 << 15;
  localparam longint InBase = 0;
  localparam longint OutBase = 1 << 20;
  localparam int GuardBytes = 40;
  localparam byte unsigned GuardByte = 8'hA5;
  localparam int MaxOutBytes = (NcbMax + 7) / 8;
  localparam int SlowWritePct = 2;

  class enc_job;
    job_t job;
    int nbytes;
    byte unsigned expected[];
    status_e status;
    phase_e detail;
    bit aborted;
    int serial;
    int circ[2];
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [AbandonWidth-1:0] wr_abandoned;

  always #1 clk = ~clk;

  wk_axi_if axi ();
  wk_dma_rd_if rd_desc ();
  wk_dma_rd_if rd_record ();
  wk_dma_rd_if rd_llr ();
  wk_dma_rd_if rd_payload ();
  wk_dma_wr_if wr_cpl ();
  wk_dma_wr_if wr_output ();
  wk_dma_wr_if wr_record ();
  wk_dma_wr_if wr_soft ();
  wk_dma_wr_if wr_encoded ();
  wk_enc_if enc ();

  // Idle clients
  assign rd_desc.req_valid = 1'b0;
  assign rd_desc.req_addr = '0;
  assign rd_desc.req_len = '0;
  assign rd_desc.dat_ready = 1'b1;
  assign rd_desc.abort = 1'b0;
  assign rd_record.req_valid = 1'b0;
  assign rd_record.req_addr = '0;
  assign rd_record.req_len = '0;
  assign rd_record.dat_ready = 1'b1;
  assign rd_record.abort = 1'b0;
  assign rd_llr.req_valid = 1'b0;
  assign rd_llr.req_addr = '0;
  assign rd_llr.req_len = '0;
  assign rd_llr.dat_ready = 1'b1;
  assign rd_llr.abort = 1'b0;
  assign wr_cpl.req_valid = 1'b0;
  assign wr_cpl.req_addr = '0;
  assign wr_cpl.req_len = '0;
  assign wr_cpl.dat_valid = 1'b0;
  assign wr_cpl.dat_data = '0;
  assign wr_cpl.dat_count = '0;
  assign wr_cpl.dat_last = 1'b0;
  assign wr_cpl.abort = 1'b0;
  assign wr_output.req_valid = 1'b0;
  assign wr_output.req_addr = '0;
  assign wr_output.req_len = '0;
  assign wr_output.dat_valid = 1'b0;
  assign wr_output.dat_data = '0;
  assign wr_output.dat_count = '0;
  assign wr_output.dat_last = 1'b0;
  assign wr_output.abort = 1'b0;
  assign wr_record.req_valid = 1'b0;
  assign wr_record.req_addr = '0;
  assign wr_record.req_len = '0;
  assign wr_record.dat_valid = 1'b0;
  assign wr_record.dat_data = '0;
  assign wr_record.dat_count = '0;
  assign wr_record.dat_last = 1'b0;
  assign wr_record.abort = 1'b0;
  assign wr_cpl.stop = 1'b0;
  assign wr_output.stop = 1'b0;
  assign wr_record.stop = 1'b0;
  assign wr_soft.req_valid = 1'b0;
  assign wr_soft.req_addr = '0;
  assign wr_soft.req_len = '0;
  assign wr_soft.dat_valid = 1'b0;
  assign wr_soft.dat_data = '0;
  assign wr_soft.dat_count = '0;
  assign wr_soft.dat_last = 1'b0;
  assign wr_soft.stop = 1'b0;
  assign wr_soft.abort = 1'b0;

  wk_dma u_dma (
      .clk         (clk),
      .rst_n       (rst_n),
      .axi         (axi.master),
      .rd_desc     (rd_desc.dma),
      .rd_record   (rd_record.dma),
      .rd_llr      (rd_llr.dma),
      .rd_payload  (rd_payload.dma),
      .wr_cpl      (wr_cpl.dma),
      .wr_output   (wr_output.dma),
      .wr_record   (wr_record.dma),
      .wr_encoded  (wr_encoded.dma),
      .wr_soft     (wr_soft.dma),
      .wr_abandoned(wr_abandoned)
  );

  tb_axi_mem #(
      .MemBytes(MemBytes),
      .Base    (Base)
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi.slave)
  );

  wk_encoder dut (
      .clk   (clk),
      .rst_n (rst_n),
      .enc   (enc.unit),
      .pay_rd(rd_payload.client),
      .enc_wr(wr_encoded.client)
  );

  // Bookkeeping
  int passed = 0;
  int failed = 0;
  int results_ahead = 0;
  int serial = 0;
  longint cycle = 0;
  enc_job inflight[$];
  bit take_results = 1'b1;
  int result_pct = 100;
  longint result_cycles[$];

  always @(posedge clk) cycle <= cycle + 1;

  // First error response on AXI since the last failed result, and the longest
  // time from it to that result
  longint fault_cycle = -1;
  longint fault_latency_max = 0;

  always @(posedge clk) begin
    if (rst_n && fault_cycle < 0 && ((axi.rvalid && axi.rready && axi.rresp[1])
        || (axi.bvalid && axi.bready && axi.bresp[1]))) begin
      fault_cycle <= cycle;
    end
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // Model buffers, sized for the largest block as the DPI layer needs
  byte unsigned payload[KMax/8];
  byte unsigned cbits[NcbMax];
  byte unsigned bits[NcbMax];
  byte unsigned packed_bytes[MaxOutBytes];

  function automatic void entry_for(input code_e code, input int k, input bit use_default,
                                    output il_entry_t entry);
    int p;
    int q0;
    int q1;
    int q2;
    int q3;
    int cf;
    int spread;
    if (code == CodeDoubleBinary) begin
      db_entry_for(k, use_default, p, q0, q1, q2, q3);
    end else if (use_default) begin
      void'(wk_dpi_tbl_default(k / 64 - 1, p, q0, q1, q2, q3));
    end else begin
      do begin
        p  = 2 * $urandom_range(k / 2 - 1) + 1;
        q0 = $urandom_range(k - 1);
        q1 = $urandom_range(k - 1);
        q2 = $urandom_range(k - 1);
        q3 = $urandom_range(k - 1);
      end while (wk_dpi_tbl_check(
          k, p, q0, q1, q2, q3, cf, spread
      ) != 1);
    end
    entry.p = IlWidth'(p);
    entry.q[0] = IlWidth'(q0);
    entry.q[1] = IlWidth'(q1);
    entry.q[2] = IlWidth'(q2);
    entry.q[3] = IlWidth'(q3);
  endfunction

  // Double-binary bank: the default entry, or a random one the model takes as a bijection
  function automatic void db_entry_for(input int k, input bit use_default, output int p,
                                       output int q0, output int q1, output int q2, output int q3);
    int spread;
    if (use_default) begin
      void'(wk_dpi_db_tbl_default(k / 64 - 1, p, q0, q1, q2, q3));
    end else begin
      do begin
        p  = 2 * $urandom_range(k / 4 - 1) + 1;
        q0 = $urandom_range(k / 2 - 1);
        q1 = $urandom_range(k / 2 - 1);
        q2 = $urandom_range(k / 2 - 1);
        q3 = $urandom_range(k / 2 - 1);
      end while (wk_dpi_db_tbl_check(
          k, p, q0, q1, q2, q3, spread
      ) != 1);
    end
  endfunction

  // Expected burst bits of a job
  function automatic void model_encode(input code_e code, input int k, input il_entry_t entry,
                                       input int rv, input int e);
    wk_dpi_encode_code(int'(code), k, int'(entry.p), int'(entry.q[0]), int'(entry.q[1]),
                       int'(entry.q[2]), int'(entry.q[3]), payload, cbits);
    wk_dpi_rate_match_code(int'(code), k, rv, e, cbits, bits);
  endfunction

  // Builds a job with its payload in memory and its expected output
  function automatic enc_job make_job(input int k, input int e, input int rv, input bit use_default,
                                      input int in_skew, input int out_skew,
                                      input code_e code = CodeBinary);
    enc_job item = new();
    longint in_offset;
    longint out_offset;
    int region;
    item.serial = serial;
    region = serial % Regions;
    serial++;
    in_offset = InBase + longint'(region) * RegionBytes + longint'(in_skew);
    out_offset = OutBase + longint'(region) * RegionBytes + GuardBytes + longint'(out_skew);
    item.job = '0;
    item.job.ctx = CtxWidth'(item.serial);
    item.job.opcode = OpEncode;
    item.job.code = code;
    item.job.k = KWidth'(k);
    item.job.e = EWidth'(e);
    item.job.rv = 2'(rv);
    item.job.in_addr = Base + AddrWidth'(in_offset);
    item.job.out_addr = Base + AddrWidth'(out_offset);
    entry_for(code, k, use_default, item.job.entry);
    item.status = StatusOk;
    item.detail = PhaseNone;
    item.nbytes = (e + 7) / 8;

    for (int n = 0; n < (k - 24) / 8; n++) begin
      payload[n] = 8'($urandom);
      u_mem.mem[in_offset+n] = payload[n];
    end
    for (int n = -GuardBytes; n < item.nbytes + GuardBytes; n++) begin
      u_mem.mem[out_offset+n] = GuardByte;
    end
    model_encode(code, k, item.job.entry, rv, e);
    if (code == CodeDoubleBinary) begin
      int start[2];
      void'(wk_dpi_db_encode_states(
          k,
          int'(item.job.entry.p),
          int'(item.job.entry.q[0]),
          int'(item.job.entry.q[1]),
          int'(item.job.entry.q[2]),
          int'(item.job.entry.q[3]),
          payload,
          start[0],
          item.circ[0],
          start[1],
          item.circ[1]
      ));
    end
    wk_dpi_pack_bits(e, bits, packed_bytes);
    item.expected = new[item.nbytes];
    for (int n = 0; n < item.nbytes; n++) begin
      item.expected[n] = packed_bytes[n];
    end
    return item;
  endfunction

  function automatic int e_min(input int k);
    return (6 * k + 4) / 5;
  endfunction

  function automatic int ncb(input code_e code, input int k);
    return (code == CodeDoubleBinary) ? 3 * k : 3 * k + 12;
  endfunction

  // Double-binary jobs take a K with a circulation state, N = K/2 not a multiple of 7
  function automatic int random_k(input code_e code);
    int k;
    do begin
      k = 64 * $urandom_range(128, 4);
    end while (code == CodeDoubleBinary && k % DbNoCirculationK == 0);
    return k;
  endfunction

  // Both codes at random, a third of the jobs double-binary
  int db_pct = 33;

  function automatic enc_job random_job();
    int k;
    int e;
    code_e code;
    code = ($urandom_range(99) < db_pct) ? CodeDoubleBinary : CodeBinary;
    k = random_k(code);
    case ($urandom_range(
        3
    ))
      0: e = e_min(k);
      1: e = ncb(code, k);
      default: e = $urandom_range(ncb(code, k), e_min(k));
    endcase
    return make_job(
        k, e, $urandom_range(3), $urandom_range(1), $urandom_range(63), $urandom_range(63), code
    );
  endfunction

  // Output bytes and the guard bytes around them
  task automatic check_output(input enc_job item);
    longint offset;
    int wrong;
    int first_wrong;
    offset = longint'(item.job.out_addr - Base);
    wrong = 0;
    first_wrong = -1;
    for (int n = 0; n < item.nbytes; n++) begin
      if (u_mem.mem[offset+n] != item.expected[n]) begin
        if (first_wrong < 0) first_wrong = n;
        wrong++;
      end
    end
    check(wrong == 0, $sformatf(
          "job %0d %s K=%0d E=%0d rv=%0d: %0d of %0d bytes wrong, first %0d (got %02x, expected %02x)",
          item.serial,
          item.job.code.name(),
          item.job.k,
          item.job.e,
          item.job.rv,
          wrong,
          item.nbytes,
          first_wrong,
          (first_wrong >= 0) ? u_mem.mem[offset+first_wrong] : 8'h00,
          (first_wrong >= 0) ? item.expected[first_wrong] : 8'h00
          ));
    wrong = 0;
    for (int n = 1; n <= GuardBytes; n++) begin
      if (u_mem.mem[offset-n] != GuardByte) wrong++;
      if (u_mem.mem[offset+item.nbytes-1+n] != GuardByte) wrong++;
    end
    check(wrong == 0, $sformatf("job %0d: %0d guard bytes overwritten", item.serial, wrong));
  endtask

  task automatic start_random();
    enc_job item;
    item = random_job();
    start_job(item);
  endtask

  // Start port, driven and judged between edges where everything is settled
  task automatic start_job(input enc_job item);
    @(negedge clk);
    inflight.push_back(item);
    enc.start_valid = 1'b1;
    enc.job = item.job;
    while (!enc.start_ready) @(negedge clk);
    @(negedge clk);
    enc.start_valid = 1'b0;
  endtask

  // Index of a job still in flight, or -1
  function automatic int inflight_index(input enc_job item);
    foreach (inflight[i]) begin
      if (inflight[i] == item) return i;
    end
    return -1;
  endfunction

  // Result port: each result names a job in flight that was not aborted, in
  // any order between the two payload buffers
  always @(posedge clk) begin
    if (!rst_n) begin
      enc.result_ready <= 1'b0;
    end else begin
      if (enc.result_valid && enc.result_ready) begin
        enc_job item;
        int index;
        while (inflight.size() > 0 && inflight[0].aborted) void'(inflight.pop_front());
        index = -1;
        foreach (inflight[i]) begin
          if (index < 0 && !inflight[i].aborted && inflight[i].job.ctx == enc.result_ctx) index = i;
        end
        if (index < 0) begin
          check(1'b0, $sformatf("result for context %0d with no job in flight", enc.result_ctx));
        end else begin
          item = inflight[index];
          inflight.delete(index);
          result_cycles.push_back(cycle);
          if (index > 0) results_ahead++;
          check(enc.result_status == item.status && enc.result_detail == 8'(item.detail), $sformatf(
                "job %0d: status %0d detail %0d, expected %0d detail %0d",
                item.serial,
                enc.result_status,
                enc.result_detail,
                item.status,
                item.detail
                ));
          if (item.status == StatusOk) begin
            check_output(item);
          end else if (fault_cycle >= 0) begin
            if (cycle - fault_cycle > fault_latency_max) fault_latency_max = cycle - fault_cycle;
            fault_cycle <= -1;
          end
        end
      end
      enc.result_ready <= take_results && ($urandom_range(99) < result_pct);
    end
  end

  // Circulation state that each encoder of a double-binary job reports as it ends
  int circ_checks = 0;

  task automatic check_circ(input logic slot, input int encoder, input logic [2:0] circ);
    foreach (inflight[i]) begin
      if (!inflight[i].aborted && inflight[i].job.ctx == dut.slot_job[slot].ctx
          && inflight[i].job.code == CodeDoubleBinary) begin
        circ_checks++;
        check(int'(circ) == inflight[i].circ[encoder], $sformatf(
              "job %0d K=%0d: encoder %0d circulation state %0d, expected %0d",
              inflight[i].serial,
              inflight[i].job.k,
              encoder + 1,
              circ,
              inflight[i].circ[encoder]
              ));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && dut.load_done && !dut.load_error) check_circ(dut.load_slot, 0, dut.load_circ);
    if (rst_n && dut.perm_done) check_circ(dut.perm_slot, 1, dut.perm_circ);
  end

  task automatic wait_idle(input longint limit);
    longint stop_at;
    stop_at = cycle + limit;
    while (cycle < stop_at) begin
      int live;
      live = 0;
      foreach (inflight[i]) if (!inflight[i].aborted) live++;
      if (live == 0 && !enc.result_valid) break;
      @(posedge clk);
    end
    check(cycle < stop_at, $sformatf(
          "encoder idle within %0d cycles (%0d jobs left)", limit, inflight.size()));
    repeat (4) @(posedge clk);
    inflight.delete();
  endtask

  int aborts_by_phase[phase_e];

  task automatic abort_job(input enc_job item);
    longint began;
    @(negedge clk);
    for (int s = 0; s < 2; s++) begin
      if (enc.slot_busy[s] && enc.slot_ctx[s] == item.job.ctx) begin
        aborts_by_phase[enc.slot_phase[s]]++;
      end
    end
    item.aborted = 1'b1;
    enc.abort_valid = 1'b1;
    enc.abort_ctx = item.job.ctx;
    @(negedge clk);
    enc.abort_valid = 1'b0;
    began = cycle;
    while (!enc.abort_done && cycle < began + 1000) @(negedge clk);
    check(enc.abort_done, $sformatf("job %0d: abort done", item.serial));
    @(posedge clk);
    for (int s = 0; s < 2; s++) begin
      check(!(enc.slot_busy[s] && enc.slot_ctx[s] == item.job.ctx), $sformatf(
            "job %0d: slot %0d still holds it after the abort", item.serial, s));
    end
  endtask

  task automatic bus_setup(input int lat_min, input int lat_max, input int ready_pct);
    u_mem.lat_min = lat_min;
    u_mem.lat_max = lat_max;
    u_mem.ar_ready_pct = ready_pct;
    u_mem.aw_ready_pct = ready_pct;
    u_mem.w_ready_pct = ready_pct;
    u_mem.r_valid_pct = ready_pct;
    u_mem.b_valid_pct = ready_pct;
  endtask

  task automatic mark_errors(input longint offset, input int nbytes, input logic [1:0] resp);
    for (longint g = offset / 32; g <= (offset + nbytes - 1) / 32; g++) begin
      u_mem.granule_err[g] = resp;
    end
  endtask

  task automatic clear_errors();
    foreach (u_mem.granule_err[g]) u_mem.granule_err[g] = AxiRespOkay;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    enc.start_valid = 1'b0;
    enc.abort_valid = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  // Tests
  task automatic test_directed();
    int sizes[3] = '{256, 320, 8192};
    foreach (sizes[i]) begin
      int k;
      k = sizes[i];
      for (int rv = 0; rv < 4; rv++) begin
        enc_job item;
        item = make_job(k, e_min(k), rv, 1'b1, rv * 7 + 1, rv * 5 + 3);
        start_job(item);
        item = make_job(k, 3 * k + 12, rv, 1'b0, rv, 31 - rv);
        start_job(item);
        item = make_job(k, $urandom_range(3 * k + 12, e_min(k)), rv, 1'b0, 17, 9);
        start_job(item);
      end
      wait_idle(200_000);
    end
  endtask

  // Double-binary encodes at the named sizes and at one K for each N mod 7 from 1
  // to 6 (K=832, 576, 320, 512, 640, 768), every rv with E at both ends and between
  task automatic test_db();
    int sizes[9] = '{256, 576, 1024, 6144, 8192, 320, 512, 640, 768};
    int k;
    foreach (sizes[i]) begin
      k = sizes[i];
      for (int rv = 0; rv < 4; rv++) begin
        enc_job item;
        item = make_job(k, e_min(k), rv, 1'b1, rv * 3 + 2, rv * 7 + 1, CodeDoubleBinary);
        start_job(item);
        item = make_job(k, 3 * k, rv, 1'b0, 31 - rv, rv, CodeDoubleBinary);
        start_job(item);
        item = make_job(k, $urandom_range(3 * k, e_min(k)), rv, 1'b0, 5, 60, CodeDoubleBinary);
        start_job(item);
      end
      wait_idle(200_000);
    end
    k = 832;
    for (int rv = 0; rv < 4; rv++) begin
      start_job(make_job(k, 3 * k, rv, 1'b1, 0, 0, CodeDoubleBinary));
    end
    wait_idle(200_000);
  endtask

  // Binary and double-binary jobs back to back in both orders, at one K and at two
  task automatic test_mixed();
    code_e first;
    code_e second;
    for (int n = 0; n < 8; n++) begin
      int k1;
      int k2;
      first = (n % 2 == 0) ? CodeBinary : CodeDoubleBinary;
      second = (first == CodeBinary) ? CodeDoubleBinary : CodeBinary;
      k1 = random_k(CodeDoubleBinary);
      k2 = (n < 4) ? k1 : random_k(CodeDoubleBinary);
      for (int m = 0; m < 3; m++) begin
        start_job(make_job(k1, ncb(first, k1), m, 1'b1, m, 2 * m, first));
        start_job(make_job(k2, e_min(k2), 3 - m, 1'b0, 3 * m, m, second));
      end
      wait_idle(200_000);
    end
  endtask

  // An abort of a double-binary job in each engine, with a binary job in the
  // other buffer, and clean jobs of both codes after it
  task automatic test_db_abort();
    enc_job victim;
    enc_job other;
    for (int n = 0; n < 6; n++) begin
      int k;
      int engine;
      int slot;
      bit hit;
      longint stop_at;
      engine = n % 3;
      victim = make_job(8192, 3 * 8192, n % 4, 1'b1, 0, 0, CodeDoubleBinary);
      other  = make_job(1024, e_min(1024), 1, 1'b1, 0, 0, CodeBinary);
      if (n < 3) begin
        start_job(victim);
        start_job(other);
      end else begin
        start_job(other);
        start_job(victim);
      end
      hit = 1'b0;
      stop_at = cycle + 50_000;
      while (!hit && cycle < stop_at) begin
        @(negedge clk);
        slot = (dut.slot_job[0].ctx == victim.job.ctx && enc.slot_busy[0]) ? 0 : 1;
        case (engine)
          0: hit = dut.load_busy && dut.load_slot == 1'(slot) && dut.u_load.byte_index > 100;
          1: hit = dut.perm_busy && dut.perm_slot == 1'(slot) && dut.u_perm.read_index > 100;
          default: hit = dut.match_busy && dut.match_slot == 1'(slot) && dut.u_match.region != 0;
        endcase
      end
      check(hit, $sformatf("double-binary job reaches engine %0d for its abort", engine));
      take_results = 1'b0;
      abort_job(victim);
      take_results = 1'b1;
      k = random_k(CodeDoubleBinary);
      start_job(make_job(k, 3 * k, 2, 1'b0, 1, 1, CodeDoubleBinary));
      start_job(make_job(512, 3 * 512 + 12, 3, 1'b0, 2, 2, CodeBinary));
      wait_idle(200_000);
    end
  endtask

  task automatic test_random(input int count);
    for (int n = 0; n < count; n++) begin
      start_random();
      repeat ($urandom_range(3) == 0 ? $urandom_range(400) : 0) @(posedge clk);
    end
    wait_idle(count * 10_000 + 50_000);
  endtask

  task automatic test_errors(input int count);
    for (int n = 0; n < count; n++) begin
      enc_job item;
      item = random_job();
      case ($urandom_range(
          2
      ))
        0: begin
          mark_errors(longint'(item.job.in_addr - Base) + $urandom_range((item.job.k - 24) / 8 - 1),
                      1, AxiRespSlvErr);
          item.status = StatusDmaReadError;
          item.detail = PhasePayloadRead;
        end
        1: begin
          mark_errors(longint'(item.job.out_addr - Base) + $urandom_range(item.nbytes - 1), 1,
                      AxiRespDecErr);
          item.status = StatusDmaWriteError;
          item.detail = PhaseEncodedWrite;
        end
        default: begin
        end
      endcase
      start_job(item);
      wait_idle(100_000);
      clear_errors();
    end
  endtask

  // A long job, and a failed one behind it or its own write error
  task automatic test_fault_order();
    enc_job older;
    enc_job younger;
    for (int n = 0; n < 2; n++) begin
      older   = make_job(8192, 3 * 8192 + 12, 0, 1'b1, 3, 5);
      younger = make_job(256, e_min(256), 0, 1'b1, 0, 0);
      if (n == 0) begin
        mark_errors(longint'(younger.job.in_addr - Base), 1, AxiRespSlvErr);
        younger.status = StatusDmaReadError;
        younger.detail = PhasePayloadRead;
      end else begin
        mark_errors(longint'(older.job.out_addr - Base), 1, AxiRespSlvErr);
        older.status = StatusDmaWriteError;
        older.detail = PhaseEncodedWrite;
      end
      fault_latency_max = 0;
      fault_cycle = -1;
      start_job(older);
      start_job(younger);
      wait_idle(100_000);
      clear_errors();
      $display("%s error: %0d cycles from the error response to the result",
               string'((n == 0) ? "payload read" : "encoded write"), fault_latency_max);
      check(fault_latency_max > 0 && fault_latency_max < FaultBoundCycles, $sformatf(
            "error to result within the fault bound (%0d cycles)", fault_latency_max));
    end
  endtask

  // A younger job fails while an older K=8192 job in the other buffer has its
  // output writes slowed to a few percent of clocks. The failed result must
  // not wait for the older one.
  task automatic test_fault_behind();
    enc_job older;
    enc_job younger;
    longint older_done;
    longint younger_done;
    longint wait_run;
    longint wait_max;
    longint stop_at;
    int older_slot;
    string what;
    for (int n = 0; n < 2; n++) begin
      older   = make_job(8192, 3 * 8192 + 12, 0, 1'b1, 3, 5);
      younger = make_job(256, e_min(256), 0, 1'b1, 0, 0);
      if (n == 0) begin
        mark_errors(longint'(younger.job.in_addr - Base), 1, AxiRespSlvErr);
        younger.status = StatusDmaReadError;
        younger.detail = PhasePayloadRead;
      end else begin
        mark_errors(longint'(younger.job.out_addr - Base), 1, AxiRespSlvErr);
        younger.status = StatusDmaWriteError;
        younger.detail = PhaseEncodedWrite;
      end
      bus_setup(1, 100, 80);
      u_mem.w_ready_pct = SlowWritePct;
      fault_latency_max = 0;
      fault_cycle = -1;
      older_done = -1;
      younger_done = -1;
      wait_run = 0;
      wait_max = 0;
      start_job(older);
      start_job(younger);
      older_slot = (enc.slot_busy[0] && enc.slot_ctx[0] == older.job.ctx) ? 0 : 1;
      stop_at = cycle + 100_000;
      while ((older_done < 0 || younger_done < 0) && cycle < stop_at) begin
        @(posedge clk);
        if (older_done < 0 && inflight_index(older) < 0) older_done = cycle;
        if (younger_done < 0 && inflight_index(younger) < 0) younger_done = cycle;
        if (enc.slot_busy[older_slot] && enc.slot_ctx[older_slot] == older.job.ctx
            && enc.slot_waiting[older_slot]) begin
          wait_run++;
          if (wait_run > wait_max) wait_max = wait_run;
        end else begin
          wait_run = 0;
        end
      end
      wait_idle(100_000);
      clear_errors();
      bus_setup(1, 100, 80);
      what = (n == 0) ? "payload read" : "encoded write";
      $display("perf fault behind K=8192, %s error: %0d cycles to the result, %0d before the older",
               what, fault_latency_max, older_done - younger_done);
      $display("perf fault behind K=8192, %s error: older job waits at most %0d cycles in a row",
               what, wait_max);
      check(fault_latency_max > 0 && fault_latency_max < FaultBoundCycles, $sformatf(
            "younger error to result within the fault bound (%0d cycles)", fault_latency_max));
      if (n == 0) begin
        check(younger_done >= 0 && older_done > younger_done,
              "failed payload read returns ahead of the older job");
      end
    end
  endtask

  task automatic plant_error(input enc_job item);
    case ($urandom_range(
        2
    ))
      0: begin
        mark_errors(longint'(item.job.in_addr - Base) + $urandom_range((item.job.k - 24) / 8 - 1),
                    1, AxiRespSlvErr);
        item.status = StatusDmaReadError;
        item.detail = PhasePayloadRead;
      end
      1: begin
        mark_errors(longint'(item.job.out_addr - Base) + $urandom_range(item.nbytes - 1), 1,
                    AxiRespDecErr);
        item.status = StatusDmaWriteError;
        item.detail = PhaseEncodedWrite;
      end
      default: begin
      end
    endcase
  endtask

  // Two jobs at once with errors on either, sometimes an abort of one of them,
  // and sometimes the result port held until both buffers have finished
  int both_ended = 0;
  int same_cycle_ends = 0;
  logic [1:0] ended_before = '0;

  always @(posedge clk) begin
    ended_before <= dut.slot_ended;
    if (rst_n && ((dut.slot_ended & ~ended_before) == 2'b11)) same_cycle_ends++;
  end

  task automatic test_overlap(input int count);
    for (int n = 0; n < count; n++) begin
      enc_job pair[2];
      int mode;
      longint stop_at;
      pair[0] = random_job();
      pair[1] = random_job();
      plant_error(pair[0]);
      plant_error(pair[1]);
      mode = $urandom_range(3);
      start_job(pair[0]);
      if (mode == 1) take_results = 1'b0;
      start_job(pair[1]);
      case (mode)
        0: begin
          repeat ($urandom_range(3000)) @(posedge clk);
          take_results = 1'b0;
          repeat (2) @(posedge clk);
          begin
            int pick;
            pick = $urandom_range(1);
            if (inflight_index(pair[pick]) >= 0) abort_job(pair[pick]);
          end
          take_results = 1'b1;
        end
        1: begin
          stop_at = cycle + 100_000;
          while (dut.slot_ended != 2'b11 && cycle < stop_at) @(posedge clk);
          if (dut.slot_ended == 2'b11) both_ended++;
          repeat ($urandom_range(20)) @(posedge clk);
          take_results = 1'b1;
        end
        default: begin
        end
      endcase
      wait_idle(200_000);
      clear_errors();
    end
    $display("pairs held until both buffers finished: %0d", both_ended);
  endtask

  // An older job beside a younger one whose payload read fails after the given
  // latency, and the cycle in which each job finishes in its buffer
  task automatic run_end_pair(input int hold, output longint older_end, output longint younger_end);
    enc_job older;
    enc_job younger;
    longint stop_at;
    older   = make_job(512, 3 * 512 + 12, 0, 1'b1, 0, 0);
    younger = make_job(256, e_min(256), 0, 1'b1, 0, 0);
    mark_errors(longint'(younger.job.in_addr - Base), 1, AxiRespSlvErr);
    younger.status = StatusDmaReadError;
    younger.detail = PhasePayloadRead;
    u_mem.hold_lo = longint'(younger.job.in_addr - Base);
    u_mem.hold_hi = u_mem.hold_lo + 32;
    u_mem.hold_cycles = hold;
    older_end = -1;
    younger_end = -1;
    start_job(older);
    start_job(younger);
    stop_at = cycle + 20_000;
    while ((older_end < 0 || younger_end < 0) && cycle < stop_at) begin
      @(posedge clk);
      for (int s = 0; s < 2; s++) begin
        if (dut.slot_ended[s] && dut.slot_job[s].ctx == older.job.ctx && older_end < 0) begin
          older_end = cycle;
        end
        if (dut.slot_ended[s] && dut.slot_job[s].ctx == younger.job.ctx && younger_end < 0) begin
          younger_end = cycle;
        end
      end
    end
    wait_idle(20_000);
    clear_errors();
    u_mem.hold_lo = -1;
    u_mem.hold_hi = -1;
  endtask

  // Both buffers finish in one cycle: the older job's output ends as the
  // younger job's payload read fails. The error's latency is swept around the
  // value that lines the two up on a fixed-latency bus.
  task automatic test_same_cycle();
    longint older_end;
    longint younger_end;
    int hold;
    int ends_seen;
    bit hit;
    bus_setup(20, 20, 100);
    run_end_pair(20, older_end, younger_end);
    hold = 20 + int'(older_end - younger_end);
    check(hold > 0, $sformatf("same-cycle end: error latency %0d to line up the jobs", hold));
    hit = 1'b0;
    for (int offset = -4; offset <= 4 && !hit && hold > 4; offset++) begin
      ends_seen = same_cycle_ends;
      run_end_pair(hold + offset, older_end, younger_end);
      hit = (same_cycle_ends > ends_seen) && (older_end == younger_end);
    end
    check(hit, "both payload buffers finish in one cycle");
    bus_setup(1, 100, 80);
  endtask

  task automatic test_abort(input int count);
    for (int n = 0; n < count; n++) begin
      enc_job first;
      enc_job second;
      first  = random_job();
      second = random_job();
      start_job(first);
      start_job(second);
      repeat ($urandom_range(4000)) @(posedge clk);
      take_results = 1'b0;
      repeat (2) @(posedge clk);
      if ($urandom_range(1) == 0) begin
        if (inflight_index(first) >= 0) abort_job(first);
      end else begin
        if (inflight_index(second) >= 0) abort_job(second);
      end
      take_results = 1'b1;
      start_random();
      wait_idle(200_000);
    end
    foreach (aborts_by_phase[phase]) begin
      $display("aborts in phase %s: %0d", phase.name(), aborts_by_phase[phase]);
    end
  endtask

  // A payload read held by the memory shows as waiting in its slot, then is aborted
  task automatic test_stall();
    enc_job item;
    bit seen;
    item = random_job();
    u_mem.hold_lo = longint'(item.job.in_addr - Base);
    u_mem.hold_hi = u_mem.hold_lo + 64;
    u_mem.hold_cycles = 3000;
    start_job(item);
    seen = 1'b0;
    repeat (1500) begin
      @(posedge clk);
      for (int s = 0; s < 2; s++) begin
        if (enc.slot_busy[s] && enc.slot_ctx[s] == item.job.ctx && enc.slot_waiting[s]
            && enc.slot_phase[s] == PhasePayloadRead) begin
          seen = 1'b1;
        end
      end
    end
    check(seen, "held payload read shows as waiting");
    abort_job(item);
    u_mem.hold_lo = -1;
    u_mem.hold_hi = -1;
    repeat (3000) @(posedge clk);
    start_random();
    wait_idle(100_000);
  endtask

  task automatic test_reset();
    start_random();
    start_random();
    repeat ($urandom_range(3000, 200)) @(posedge clk);
    inflight.delete();
    do_reset();
    // Late write beats of the cut jobs land in their own regions, which are not reused here
    serial += 2;
    check(enc.slot_busy == '0 && !enc.result_valid, "encoder idle after reset");
    start_random();
    start_random();
    wait_idle(100_000);
  endtask

  task automatic test_perf(input int k, input int count, input code_e code = CodeBinary);
    real   rate;
    string name;
    name = (code == CodeDoubleBinary) ? " double-binary" : "";
    bus_setup(80, 80, 100);
    result_pct = 100;
    result_cycles.delete();
    for (int n = 0; n < count; n++) begin
      enc_job item;
      item = make_job(k, ncb(code, k), 0, 1'b1, 0, 0, code);
      start_job(item);
    end
    wait_idle(longint'(count) * 20_000);
    if (result_cycles.size() == count) begin
      rate = real'(k) * real'(count - 2) / real'(result_cycles[count-1] - result_cycles[1]);
      $display("perf%s K=%0d rate 1/3: %0.3f encoded information bits per clock over %0d jobs",
               name, k, rate, count - 2);
    end
    check(result_cycles.size() == count, $sformatf("perf%s K=%0d: all results seen", name, k));
  endtask

  initial begin
    string test;
    int seed;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    enc.start_valid = 1'b0;
    enc.abort_valid = 1'b0;
    enc.abort_ctx = '0;
    enc.job = '0;
    clear_errors();
    bus_setup(1, 100, 80);
    result_pct = 70;
    do_reset();

    case (test)
      "all": begin
        test_directed();
        test_db();
        test_mixed();
        test_random(40);
        test_errors(12);
        test_abort(12);
        test_db_abort();
        test_stall();
        test_reset();
        test_fault_order();
        test_fault_behind();
        test_overlap(24);
        test_same_cycle();
      end
      "directed": test_directed();
      "db": test_db();
      "mixed": test_mixed();
      "db_abort": test_db_abort();
      "random": test_random(60);
      "errors": test_errors(20);
      "abort": test_abort(20);
      "stall": test_stall();
      "reset": test_reset();
      "fault_order": test_fault_order();
      "fault_behind": test_fault_behind();
      "overlap": test_overlap(60);
      "same_cycle": test_same_cycle();
      "perf": begin
        test_perf(6144, 8);
        test_perf(512, 24);
        test_perf(6144, 8, CodeDoubleBinary);
        test_perf(512, 24, CodeDoubleBinary);
      end
      default: check(1'b0, {"unknown test ", test});
    endcase

    repeat (100) @(posedge clk);
    check(u_mem.protocol_errors == 0, "memory model saw no protocol error");
    $display("results returned ahead of an older job: %0d", results_ahead);
    $display("circulation states checked: %0d", circ_checks);
    $display("both payload buffers finished in one cycle: %0d", same_cycle_ends);
    $display("%s: %0d passed, %0d failed", test, passed, failed);
    $finish;
  end

  initial begin
    #(64'd400_000_000);
    $display("ERROR: time-out");
    $display("time-out: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end
endmodule
