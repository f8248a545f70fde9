// Unit testbench of wk_dma: nine concurrent clients against a random AXI memory
module tb_dma;
  import wk_pkg::*;

  import tb_dma_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [AbandonWidth-1:0] wr_abandoned;

  always #1 clk = ~clk;

  wk_axi_if axi ();
  wk_dma_rd_if rd_port[NumRdClients] ();
  wk_dma_wr_if wr_port[NumWrClients] ();

  wk_dma dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .axi         (axi),
      .rd_desc     (rd_port[RdDesc]),
      .rd_record   (rd_port[RdRecord]),
      .rd_llr      (rd_port[RdLlr]),
      .rd_payload  (rd_port[RdPayload]),
      .wr_cpl      (wr_port[WrCpl]),
      .wr_output   (wr_port[WrOutput]),
      .wr_record   (wr_port[WrRecord]),
      .wr_encoded  (wr_port[WrEncoded]),
      .wr_soft     (wr_port[WrSoft]),
      .wr_abandoned(wr_abandoned)
  );

  tb_axi_mem #(
      .MemBytes(MemBytes),
      .Base    (Base)
  ) u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi)
  );

  tb_dma_rd_driver #(
      .Client(RdDesc),
      .Name  ("desc")
  ) u_rd_desc (
      .clk (clk),
      .port(rd_port[RdDesc])
  );
  tb_dma_rd_driver #(
      .Client(RdRecord),
      .Name  ("record")
  ) u_rd_record (
      .clk (clk),
      .port(rd_port[RdRecord])
  );
  tb_dma_rd_driver #(
      .Client(RdLlr),
      .Name  ("llr")
  ) u_rd_llr (
      .clk (clk),
      .port(rd_port[RdLlr])
  );
  tb_dma_rd_driver #(
      .Client(RdPayload),
      .Name  ("payload")
  ) u_rd_payload (
      .clk (clk),
      .port(rd_port[RdPayload])
  );
  tb_dma_wr_driver #(
      .Client(WrCpl),
      .Name  ("cpl")
  ) u_wr_cpl (
      .clk (clk),
      .port(wr_port[WrCpl])
  );
  tb_dma_wr_driver #(
      .Client(WrOutput),
      .Name  ("output")
  ) u_wr_output (
      .clk (clk),
      .port(wr_port[WrOutput])
  );
  tb_dma_wr_driver #(
      .Client(WrRecord),
      .Name  ("record")
  ) u_wr_record (
      .clk (clk),
      .port(wr_port[WrRecord])
  );
  tb_dma_wr_driver #(
      .Client(WrEncoded),
      .Name  ("encoded")
  ) u_wr_encoded (
      .clk (clk),
      .port(wr_port[WrEncoded])
  );
  tb_dma_wr_driver #(
      .Client(WrSoft),
      .Name  ("soft")
  ) u_wr_soft (
      .clk (clk),
      .port(wr_port[WrSoft])
  );

  // Expected image of the write regions, unknown where a write was cut short
  logic [7:0] shadow[MemBytes];
  bit known[MemBytes];

  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    while (cycle < MaxCycles) @(posedge clk);
    $display("watchdog: no end after %0d cycles", MaxCycles);
    failed++;
    finish();
  end





  task automatic all_traffic(int reads, int writes);
    fork
      u_rd_desc.traffic(reads);
      u_rd_record.traffic(reads);
      u_rd_llr.traffic(reads);
      u_rd_payload.traffic(reads);
      u_wr_cpl.traffic(writes);
      u_wr_output.traffic(writes);
      u_wr_record.traffic(writes);
      u_wr_encoded.traffic(writes);
      u_wr_soft.traffic(writes);
    join
  endtask

  task automatic clear_ports();
    u_rd_desc.clear();
    u_rd_record.clear();
    u_rd_llr.clear();
    u_rd_payload.clear();
    u_wr_cpl.clear();
    u_wr_output.clear();
    u_wr_record.clear();
    u_wr_encoded.clear();
    u_wr_soft.clear();
  endtask

  function automatic bit check_image(int start, int len, string who);
    for (int a = start; a < start + len; a++) begin
      if (known[a] && u_mem.mem[a] !== shadow[a]) begin
        fail($sformatf("%s: memory at %0h is %h, expected %h", who, a, u_mem.mem[a], shadow[a]));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // One read request; abort_after >= 0 aborts once that many beats arrived

  // One write request; abort_after >= 0 aborts once that many beats were taken


  function automatic void sync_shadow();
    for (int a = WrRegionBase; a < MemBytes; a++) begin
      shadow[a] = u_mem.mem[a];
      known[a]  = 1'b1;
    end
  endfunction





  task automatic wait_quiet();
    int waited;
    waited = 0;
    while ((wr_abandoned != 0 || u_mem.reads.size() != 0 || u_mem.writes.size() != 0
            || u_mem.bresps.size() != 0) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(50);
    if (waited >= 20000) fail("traffic did not drain");
  endtask

  // Abort with a response held back, then a new request on the same client
  task automatic held_read();
    bit ok;
    longint took;
    int held;
    held = RdLlr * RegionBytes + 4096 + 5;
    u_mem.hold_lo = held & ~127;
    u_mem.hold_hi = (held & ~127) + 128;
    u_mem.hold_cycles = 4000;
    u_rd_llr.do_read(held, 4000, -1, 200, 100, ok, took);
    u_rd_llr.do_read(RdLlr * RegionBytes + 65536 + 3, 9000, -1, -1, 100, ok, took);
    if (ok && took < 3000) begin
      passed++;
    end else begin
      fail($sformatf("rd llr: request behind a held response took %0d cycles", took));
    end
    // Abort twice; the third request waits for an ID to drain
    u_rd_llr.do_read(RdLlr * RegionBytes + 100000, 2000, 0, -1, 100, ok, took);
    u_rd_llr.do_read(RdLlr * RegionBytes + 110000 + 17, 3000, -1, -1, 100, ok, took);
    if (ok) passed++;
    wait_cycles(4200);
    u_rd_llr.do_read(RdLlr * RegionBytes + 120000 + 9, 5000, -1, -1, 100, ok, took);
    if (ok) passed++;
  endtask

  task automatic held_write();
    bit ok;
    longint took;
    int held;
    int peak;
    held = WrRegionBase + WrOutput * RegionBytes + 300000 + 7;
    u_mem.hold_lo = held & ~127;
    u_mem.hold_hi = (held & ~127) + 512;
    u_wr_output.do_write(held, 2000, -1, 150, 100, ok, took);
    peak = int'(wr_abandoned);
    wait_cycles(4);
    peak = (int'(wr_abandoned) > peak) ? int'(wr_abandoned) : peak;
    u_wr_output.do_write(held + 4000, 6000, -1, -1, 100, ok, took);
    if (ok && took < 3000 && peak > 0) begin
      passed++;
    end else begin
      fail($sformatf(
           "wr output: request behind held responses took %0d cycles, abandoned %0d", took, peak));
    end
    if (wr_abandoned == 0) fail("wr output: abandoned count cleared while responses are held");
    wait_cycles(4200);
    if (wr_abandoned != 0) begin
      fail($sformatf("wr output: %0d abandoned after the responses returned", wr_abandoned));
    end else begin
      passed++;
    end
  endtask

  // Bursts of the clients other than the descriptor fetch and the completion writes
  int rd_shared_open;
  int wr_shared_open;
  bit waiter_ok;
  bit waiter_done;
  longint waiter_took;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_shared_open <= 0;
      wr_shared_open <= 0;
    end else begin
      rd_shared_open <= rd_shared_open
          + int'(axi.arvalid && axi.arready && int'(axi.arid[AxiIdWidth-1:1]) != RdDesc)
          - int'(axi.rvalid && axi.rready && axi.rlast && int'(axi.rid[AxiIdWidth-1:1]) != RdDesc);
      wr_shared_open <= wr_shared_open
          + int'(axi.awvalid && axi.awready && int'(axi.awid[AxiIdWidth-1:1]) != WrCpl)
          - int'(axi.bvalid && axi.bready && int'(axi.bid[AxiIdWidth-1:1]) != WrCpl);
    end
  end

  function automatic void hold_client(int client, bit hold);
    u_mem.hold_id[2*client]   = hold;
    u_mem.hold_id[2*client+1] = hold;
  endfunction

  // Retired IDs of the record and LLR reads hold every shared read burst, and
  // descriptor reads still go out and complete. A payload read waits for the
  // held bursts.
  task automatic held_reads_kept();
    bit ok;
    longint took;
    hold_client(RdLlr, 1'b1);
    hold_client(RdRecord, 1'b1);
    u_rd_llr.do_read(RdLlr * RegionBytes + 200000, 2048, -1, 300, 100, ok, took);
    u_rd_record.do_read(RdRecord * RegionBytes + 200000 + 5, 2048, -1, 300, 100, ok, took);
    if (rd_shared_open != MaxReadsOutstanding - 1) begin
      fail($sformatf(
           "rd held: %0d shared reads held, expected %0d", rd_shared_open, MaxReadsOutstanding - 1
           ));
    end
    waiter_done = 1'b0;
    fork
      begin
        u_rd_payload.do_read(RdPayload * RegionBytes + 200000 + 3, 300, -1, -1, 100, waiter_ok,
                             waiter_took);
        waiter_done = 1'b1;
      end
    join_none
    for (int n = 0; n < 6; n++) begin
      int len;
      len = (n == 5) ? 300 : 64;
      u_rd_desc.do_read(RdDesc * RegionBytes + 200000 + n * 1024 + ((n == 5) ? 17 : 0), len, -1, -1,
                        100, ok, took);
      if (ok && took < 400 && rd_shared_open == MaxReadsOutstanding - 1 && !waiter_done) begin
        passed++;
      end else begin
        fail($sformatf(
             "rd held: descriptor read %0d ok %0b took %0d, shared %0d, payload done %0b",
             n,
             ok,
             took,
             rd_shared_open,
             waiter_done
             ));
      end
    end
    hold_client(RdLlr, 1'b0);
    hold_client(RdRecord, 1'b0);
    wait (waiter_done);
    if (waiter_ok) passed++;
    else fail("rd held: payload read behind the held bursts failed");
  endtask

  // The same for writes: retired IDs of two clients hold every shared write
  // burst, completion writes go on, a third client waits
  task automatic held_writes_kept(int first, int second, int waiter);
    bit ok;
    longint took;
    int base;
    base = WrRegionBase + 400000;
    hold_client(first, 1'b1);
    hold_client(second, 1'b1);
    client_write(first, base + first * RegionBytes, 1024, -1, 300, ok, took);
    client_write(second, base + second * RegionBytes + 7, 1024, -1, 300, ok, took);
    if (wr_shared_open != MaxWritesOutstanding - 1) begin
      fail($sformatf(
           "wr held: %0d shared writes held, expected %0d", wr_shared_open, MaxWritesOutstanding - 1
           ));
    end
    waiter_done = 1'b0;
    fork
      begin
        client_write(waiter, base + waiter * RegionBytes + 9, 300, -1, -1, waiter_ok, waiter_took);
        waiter_done = 1'b1;
      end
    join_none
    for (int n = 0; n < 6; n++) begin
      u_wr_cpl.do_write(base + WrCpl * RegionBytes + n * 64, 32, -1, -1, 100, ok, took);
      if (ok && took < 400 && wr_shared_open == MaxWritesOutstanding - 1 && !waiter_done) begin
        passed++;
      end else begin
        fail($sformatf(
             "wr held: completion write %0d ok %0b took %0d, shared %0d, client %0d done %0b",
             n,
             ok,
             took,
             wr_shared_open,
             waiter,
             waiter_done
             ));
      end
    end
    hold_client(first, 1'b0);
    hold_client(second, 1'b0);
    wait (waiter_done);
    if (waiter_ok) passed++;
    else fail($sformatf("wr held: write of client %0d behind the held bursts failed", waiter));
  endtask

  // Bursts put on AW per write client, and the ID of the last one
  int aw_bursts [NumWrClients];
  int aw_last_id[NumWrClients];

  always @(posedge clk) begin
    if (rst_n && axi.awvalid && axi.awready) begin
      aw_bursts[axi.awid[AxiIdWidth-1:1]]++;
      aw_last_id[axi.awid[AxiIdWidth-1:1]] = int'(axi.awid);
    end
  end

  task automatic client_write(int client, int start, int len, int abort_after, int abort_wait,
                              output bit ok, output longint took, input int stop_after = -1,
                              input bit stop_on_error = 1'b0);
    case (client)
      WrCpl:
      u_wr_cpl.do_write(start, len, abort_after, abort_wait, 100, ok, took, stop_after,
                        stop_on_error);
      WrOutput:
      u_wr_output.do_write(start, len, abort_after, abort_wait, 100, ok, took, stop_after,
                           stop_on_error);
      WrRecord:
      u_wr_record.do_write(start, len, abort_after, abort_wait, 100, ok, took, stop_after,
                           stop_on_error);
      WrEncoded:
      u_wr_encoded.do_write(start, len, abort_after, abort_wait, 100, ok, took, stop_after,
                            stop_on_error);
      default:
      u_wr_soft.do_write(start, len, abort_after, abort_wait, 100, ok, took, stop_after,
                         stop_on_error);
    endcase
  endtask

  // An error response on the first or on a late burst of a long request. The
  // request issues no burst after it, so at most the bursts that its ID
  // could hold at the error go out.
  task automatic error_stop(int client, bit late, bit stop_on_error);
    bit ok;
    longint took;
    int start;
    int len;
    int at;
    int burst;
    int bursts_before;
    int issued;
    int granule;
    len = 8192;
    start = WrRegionBase + client * RegionBytes + 420000 + (late ? 10000 : 0) + urange(0, 31);
    at = late ? len / 2 + urange(0, 127) : urange(0, 100);
    granule = (start + at) / 32;
    if (granule * 32 < start) at = 0;
    burst = ((start + at) >> 7) - (start >> 7);
    u_mem.granule_err[granule] = (urange(0, 1) == 0) ? AxiRespSlvErr : AxiRespDecErr;
    bursts_before = aw_bursts[client];
    client_write(client, start, len, -1, -1, ok, took, -1, stop_on_error);
    issued = aw_bursts[client] - bursts_before;
    u_mem.granule_err[granule] = 2'b00;
    if (ok && issued > burst && issued <= burst + MaxWritesOutstanding / 2) begin
      passed++;
    end else begin
      fail($sformatf(
           "wr client %0d: error in burst %0d, %0d bursts issued of %0d, ok %0b, stop %0b",
           client,
           burst,
           issued,
           (((start + len - 1) >> 7) - (start >> 7)) + 1,
           ok,
           stop_on_error
           ));
    end
  endtask

  // A stop once some beats were taken: only bursts already complete go out
  task automatic stop_mid(int client, int stop_after);
    bit ok;
    longint took;
    int start;
    int bursts_before;
    int issued;
    start = WrRegionBase + client * RegionBytes + 440000 + urange(0, 31);
    bursts_before = aw_bursts[client];
    client_write(client, start, 8192, -1, -1, ok, took, stop_after);
    issued = aw_bursts[client] - bursts_before;
    if (ok && issued <= stop_after / 4 + 2) begin
      passed++;
    end else begin
      fail($sformatf(
           "wr client %0d: stop after %0d beats, %0d bursts issued, ok %0b",
           client,
           stop_after,
           issued,
           ok
           ));
    end
  endtask

  // Soft-output IDs 8 and 9: an abort with held responses retires one ID and
  // the next request goes out on the other. Two held aborts retire both, a
  // request is then refused and withdrawn, and nothing of it reaches AXI.
  task automatic held_soft();
    bit ok;
    longint took;
    int held;
    int first_id;
    int bursts_before;
    int waited;
    held = WrRegionBase + WrSoft * RegionBytes + 300000 + 7;
    u_mem.hold_lo = held & ~127;
    u_mem.hold_hi = (held & ~127) + 512;
    u_wr_soft.do_write(held, 2000, -1, 150, 100, ok, took);
    first_id = aw_last_id[WrSoft];
    wait_cycles(4);
    if (wr_abandoned == 0 || !wr_port[WrSoft].abandoned) fail("wr soft: held bursts not abandoned");
    u_wr_soft.do_write(held + 4000, 6000, -1, -1, 100, ok, took);
    if (ok && took < 3000 && (first_id >> 1) == WrSoft && aw_last_id[WrSoft] == (first_id ^ 1)) begin
      passed++;
    end else begin
      fail($sformatf(
           "wr soft: request behind a held ID %0d took %0d cycles on ID %0d",
           first_id,
           took,
           aw_last_id[WrSoft]
           ));
    end
    u_mem.hold_lo = -1;
    u_mem.hold_hi = -1;
    wait_quiet();

    hold_client(WrSoft, 1'b1);
    u_wr_soft.do_write(held + 20000, 1024, -1, 100, 100, ok, took);
    u_wr_soft.do_write(held + 30000, 1024, -1, 100, 100, ok, took);
    bursts_before = aw_bursts[WrSoft];
    u_wr_soft.offer_refused(held + 40000, 512, 300, ok);
    if (ok) passed++;
    hold_client(WrSoft, 1'b0);
    waited = 0;
    while (wr_port[WrSoft].abandoned && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(20);
    if (aw_bursts[WrSoft] == bursts_before && !wr_port[WrSoft].busy && !wr_port[WrSoft].abandoned
        && wr_abandoned == 0) begin
      passed++;
    end else begin
      fail($sformatf(
           "wr soft: withdrawn request issued %0d bursts, abandoned %0d",
           aw_bursts[WrSoft] - bursts_before,
           wr_abandoned
           ));
    end
    u_wr_soft.do_write(held + 50000, 3000, -1, -1, 100, ok, took);
    if (ok) passed++;
  endtask

  // Mid-traffic reset, then requests from the first cycle after it
  task automatic reset_in_traffic();
    bit ok;
    longint took;
    fork
      all_traffic(100, 100);
    join_none
    wait_cycles(3000);
    stop_traffic = 1'b1;
    rst_n <= 1'b0;
    clear_ports();
    wait_cycles(3);
    wait fork;
    wait_cycles(2);
    stop_traffic = 1'b0;
    sync_shadow();
    rst_n <= 1'b1;
    fork
      begin
        u_rd_payload.do_read(RdPayload * RegionBytes + 1234, 3333, -1, -1, 100, ok, took);
        if (ok) passed++;
      end
      begin
        u_rd_desc.do_read(RdDesc * RegionBytes + 64, 64, -1, -1, 100, ok, took);
        if (ok) passed++;
      end
      begin
        u_wr_cpl.do_write(WrRegionBase + WrCpl * RegionBytes + 200000 + 11, 1500, -1, -1, 100, ok,
                          took);
        if (ok) passed++;
      end
    join
  endtask

  // Read bandwidth against a fixed latency
  task automatic throughput(int clients, int len, output real rate);
    longint t0;
    longint beats0;
    bit ok[4];
    longint took[4];
    beats0 = u_mem.r_beats;
    t0 = cycle;
    fork
      u_rd_llr.do_read(RdLlr * RegionBytes + 8192, len, -1, -1, 100, ok[0], took[0]);
      if (clients > 1)
        u_rd_record.do_read(RdRecord * RegionBytes + 8192, len, -1, -1, 100, ok[1], took[1]);
      if (clients > 2)
        u_rd_payload.do_read(RdPayload * RegionBytes + 8192, len, -1, -1, 100, ok[2], took[2]);
      if (clients > 3)
        u_rd_desc.do_read(RdDesc * RegionBytes + 8192, len, -1, -1, 100, ok[3], took[3]);
    join
    rate = real'(u_mem.r_beats - beats0) / real'(cycle - t0);
    for (int k = 0; k < clients; k++) begin
      if (ok[k]) passed++;
    end
  endtask

  task automatic finish();
    int check_failures;
    check_failures = dut.u_axi_check.failures + u_mem.protocol_errors
        + dut.u_client_check_0.failures + dut.u_client_check_1.failures
        + dut.u_client_check_2.failures + dut.u_client_check_3.failures
        + dut.u_budget_check.failures + dut.u_wr_check_0.failures + dut.u_wr_check_1.failures
        + dut.u_wr_check_2.failures + dut.u_wr_check_3.failures + dut.u_wr_check_4.failures;
    failed += check_failures;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dma failed");
    $finish;
  endtask

  initial begin
    real one_rate;
    real two_rate;
    real four_rate;
    clear_ports();

    // Memory image and error granules
    for (int a = 0; a < MemBytes; a++) u_mem.mem[a] = 8'($urandom);
    for (int g = 0; g < MemBytes / 32; g++) u_mem.granule_err[g] = 2'b00;
    for (int region = 0; region < NumRdClients + NumWrClients; region++) begin
      for (int at = ErrZoneStart; at < RegionBytes; at += ErrSpacing) begin
        int g;
        g = (region * RegionBytes + at + urange(0, ErrSpacing - 1)) / 32;
        u_mem.granule_err[g] = ($urandom_range(1) == 0) ? AxiRespSlvErr : AxiRespDecErr;
      end
    end
    sync_shadow();

    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    $display("phase: random traffic on all clients");
    all_traffic(1500, 1200);
    wait_quiet();
    if (check_image(WrRegionBase, MemBytes - WrRegionBase, "final image")) passed++;

    $display("phase: aborts with held responses");
    u_mem.lat_min = 10;
    u_mem.lat_max = 60;
    u_mem.hold_cycles = 4000;
    fork
      held_read();
    join
    fork
      held_write();
    join
    u_mem.hold_lo = -1;
    u_mem.hold_hi = -1;
    u_mem.hold_cycles = 0;
    wait_quiet();

    $display("phase: kept descriptor and completion bursts beside held IDs");
    held_reads_kept();
    wait_quiet();
    held_writes_kept(WrOutput, WrRecord, WrEncoded);
    wait_quiet();
    held_writes_kept(WrSoft, WrEncoded, WrOutput);
    wait_quiet();
    held_writes_kept(WrRecord, WrSoft, WrEncoded);
    u_mem.lat_min = 1;
    u_mem.lat_max = 100;
    wait_quiet();
    if (check_image(WrRegionBase, MemBytes - WrRegionBase, "image after held IDs")) passed++;

    $display("phase: first-error stop and user stop on every write client");
    for (int client = 0; client < NumWrClients; client++) begin
      error_stop(client, 1'b0, 1'b0);
      error_stop(client, 1'b1, 1'b0);
      error_stop(client, 1'b0, 1'b1);
      error_stop(client, 1'b1, 1'b1);
      stop_mid(client, 0);
      stop_mid(client, urange(1, 255));
    end
    for (int round = 0; round < 2; round++) begin
      for (int client = 0; client < NumWrClients; client++) begin
        fork
          automatic int c = client;
          automatic bit late = (round == 1);
          error_stop(c, late, late);
        join_none
      end
      wait fork;
    end
    wait_quiet();
    if (check_image(WrRegionBase, MemBytes - WrRegionBase, "image after stops")) passed++;

    $display("phase: held responses on the soft-output IDs");
    u_mem.lat_min = 10;
    u_mem.lat_max = 60;
    u_mem.hold_cycles = 4000;
    held_soft();
    u_mem.hold_cycles = 0;
    u_mem.lat_min = 1;
    u_mem.lat_max = 100;
    wait_quiet();

    $display("phase: reset in mid-traffic");
    reset_in_traffic();
    wait_quiet();
    if (check_image(WrRegionBase, MemBytes - WrRegionBase, "image after reset")) passed++;

    $display("phase: read bandwidth at 80 cycles latency");
    u_mem.lat_min = 80;
    u_mem.lat_max = 80;
    u_mem.ar_ready_pct = 100;
    u_mem.r_valid_pct = 100;
    throughput(1, 65536, one_rate);
    throughput(2, 65536, two_rate);
    throughput(4, 32768, four_rate);
    $display("read beats per clock: one client %0.3f, two clients %0.3f, four clients %0.3f",
             one_rate, two_rate, four_rate);
    // Two clients other than the descriptor fetch share 15 bursts, which give
    // 15 x 4 beats per round trip of about 88 cycles
    if (two_rate < 0.66) fail($sformatf("two-client read rate %0.3f below 0.66", two_rate));
    else passed++;

    finish();
  end
endmodule
