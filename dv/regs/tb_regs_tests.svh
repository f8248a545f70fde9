// Test bodies of tb_regs, included inside the module

// Reset gating and an access in the first cycle after reset
task automatic t_reset_handshake();
  int e = errors;
  logic [31:0] data;
  @(posedge clk);
  axil.awvalid <= 1'b1;
  axil.awaddr <= RegWdogLimit;
  axil.wvalid <= 1'b1;
  axil.wdata <= 32'd1234;
  axil.wstrb <= 4'hF;
  axil.arvalid <= 1'b1;
  axil.araddr <= RegId;
  rst_n <= 1'b0;
  repeat (4) begin
    @(posedge clk);
    #1;
    check(!axil.awready && !axil.wready && !axil.arready && !axil.bvalid && !axil.rvalid,
          "AXI4-Lite ready and valid low in reset");
    check(!fetch.valid && !cpl.ready && !cpl_wr.req_valid && !cpl_wr.dat_valid,
          "unit valid and ready low in reset");
  end
  rst_n <= 1'b1;
  @(posedge clk);
  #1;
  check(axil.awready && axil.wready && axil.arready, "ready in the first cycle after reset");
  fork
    begin
      do @(posedge clk); while (!axil.awready);
      axil.awvalid <= 1'b0;
    end
    begin
      do @(posedge clk); while (!axil.wready);
      axil.wvalid <= 1'b0;
    end
    begin
      do @(posedge clk); while (!axil.arready);
      axil.arvalid <= 1'b0;
    end
  join
  fork
    begin
      do @(posedge clk); while (!axil.bvalid);
      check_eq(axil.bresp, AxiRespOkay, "first write response");
    end
    begin
      do @(posedge clk); while (!axil.rvalid);
      check_eq(axil.rdata, BlockId, "first read data");
    end
  join
  rd(RegWdogLimit, data);
  check_eq(data, 1234, "first write landed");
  finish_test("reset handshake", e);
endtask

// Reset values, access masks, strobes, read-only and unmapped addresses
task automatic t_register_map();
  int e = errors;
  logic [31:0] data;
  logic [1:0] resp;
  logic [15:0] unmapped[6] = '{16'h0044, 16'h00FC, 16'h0144, 16'h0500, 16'hFFFC, 16'h2000};
  do_reset();
  expect_reg(RegId, 32'h5746_4543);
  expect_reg(RegCaps, CapsExpected);
  rd(RegCaps, data);
  check_eq(data[7:0], NumSiso, "CAPS decoders");
  check_eq(data[11:8], NumQueues, "CAPS queues");
  check_eq(data[12], 1, "CAPS LOG_MAP");
  check_eq(data[13], 1, "CAPS SOFT_OUT");
  check_eq(data[15:14], 0, "CAPS zero bits above SOFT_OUT");
  check_eq(data[23:16], KMax / 64, "CAPS K_MAX/64");
  check_eq(data[27:24], 3, "CAPS minor version 3");
  check_eq(data[31:28], 1, "CAPS major version 1");
  expect_reg(RegCtrl, 0);
  expect_reg(RegStatus, 32'h1);
  expect_reg(RegWdogLimit, 2000);
  expect_reg(RegSbBaseLo, 0);
  expect_reg(RegSbBaseHi, 0);
  expect_reg(RegSbStride, 0);
  expect_reg(RegTblIndex, 0);
  expect_reg(RegTblP, 0);
  expect_reg(RegTblQ01, 0);
  expect_reg(RegTblQ23, 0);
  expect_reg(RegTblCommit, 0);
  expect_reg(RegTblRdP, 32'h0003_0001);
  expect_reg(RegWrDrain, 0);
  for (int q = 0; q < NumQueues; q++) begin
    for (int offset = 0; offset <= 8'h40; offset += 4) begin
      logic [31:0] expected;
      expected = 0;
      if (offset == QrPrio) expected = 32'h100;
      if (offset == QrCoalCount) expected = 1;
      if (offset == QrIntMask) expected = 32'hF;
      expect_reg(qreg(q, 8'(offset)), expected);
    end
  end

  // Writable bits of the global page
  wr(RegWdogLimit, '1);
  expect_reg(RegWdogLimit, 32'hFFFF);
  wr(RegSbBaseLo, '1);
  expect_reg(RegSbBaseLo, 32'hFFFF_FFFF);
  wr(RegSbBaseHi, '1);
  expect_reg(RegSbBaseHi, 32'hFFFF);
  wr(RegSbStride, '1);
  expect_reg(RegSbStride, 32'hFFFF_FFFF);
  wr(RegTblIndex, '1);
  expect_reg(RegTblIndex, 32'hFF);
  wr(RegTblP, '1);
  expect_reg(RegTblP, 32'h1FFF);
  wr(RegTblQ01, '1);
  expect_reg(RegTblQ01, 32'h1FFF_1FFF);
  wr(RegTblQ23, '1);
  expect_reg(RegTblQ23, 32'h1FFF_1FFF);
  wr(RegId, 0);
  expect_reg(RegId, 32'h5746_4543);
  wr(RegCaps, 0);
  expect_reg(RegCaps, CapsExpected);
  wr(RegCaps, '1);
  expect_reg(RegCaps, CapsExpected);
  wr(RegStatus, '1);
  expect_reg(RegStatus, 32'h1);

  // Byte strobes
  wr(RegTblQ01, 0);
  axil_write_resp(RegTblQ01, 32'h1234_5678, 4'b0100, resp);
  expect_reg(RegTblQ01, 32'h0034_0000);
  axil_write_resp(RegTblQ01, 32'h1234_5678, 4'b0001, resp);
  expect_reg(RegTblQ01, 32'h0034_0078);
  axil_write_resp(RegTblQ01, 32'hFFFF_FFFF, 4'b0000, resp);
  expect_reg(RegTblQ01, 32'h0034_0078);

  // Writable bits of a queue page, queue disabled
  wr(qreg(2, QrDqBaseLo), '1);
  expect_reg(qreg(2, QrDqBaseLo), 32'hFFFF_FFFF);
  wr(qreg(2, QrDqBaseHi), '1);
  expect_reg(qreg(2, QrDqBaseHi), 32'hFFFF);
  wr(qreg(2, QrDqSize), '1);
  expect_reg(qreg(2, QrDqSize), 32'h1FFF);
  wr(qreg(2, QrDqHead), '1);
  expect_reg(qreg(2, QrDqHead), 0);
  wr(qreg(2, QrDqTail), '1);
  expect_reg(qreg(2, QrDqTail), 32'hFFF);
  wr(qreg(2, QrCqBaseLo), '1);
  expect_reg(qreg(2, QrCqBaseLo), 32'hFFFF_FFFF);
  wr(qreg(2, QrCqBaseHi), '1);
  expect_reg(qreg(2, QrCqBaseHi), 32'hFFFF);
  wr(qreg(2, QrCqSize), '1);
  expect_reg(qreg(2, QrCqSize), 32'h1FFF);
  wr(qreg(2, QrCqProd), '1);
  expect_reg(qreg(2, QrCqProd), 0);
  wr(qreg(2, QrCqCons), '1);
  expect_reg(qreg(2, QrCqCons), 32'hFFF);
  wr(qreg(2, QrPrio), '1);
  expect_reg(qreg(2, QrPrio), 32'hFF01);
  wr(qreg(2, QrCoalCount), '1);
  expect_reg(qreg(2, QrCoalCount), 32'hFFFF);
  wr(qreg(2, QrCoalTimer), '1);
  expect_reg(qreg(2, QrCoalTimer), 32'hFF_FFFF);
  wr(qreg(2, QrStatus), '1);
  expect_reg(qreg(2, QrStatus), 0);
  wr(qreg(2, QrIntCause), '1);
  expect_reg(qreg(2, QrIntCause), 0);
  wr(qreg(2, QrIntMask), 0);
  expect_reg(qreg(2, QrIntMask), 0);
  wr(qreg(2, QrIntMask), '1);
  expect_reg(qreg(2, QrIntMask), 32'hF);

  // Unmapped addresses
  foreach (unmapped[i]) begin
    axil_read_resp(unmapped[i], data, resp);
    check_eq(resp, AxiRespSlvErr, $sformatf("read response at unmapped 0x%0h", unmapped[i]));
    check_eq(data, 0, $sformatf("read data at unmapped 0x%0h", unmapped[i]));
    axil_write_resp(unmapped[i], '1, 4'hF, resp);
    check_eq(resp, AxiRespSlvErr, $sformatf("write response at unmapped 0x%0h", unmapped[i]));
  end
  finish_test("register map", e);
endtask

// Ring registers locked while enabled, tail and consumer range checks
task automatic t_config_rules();
  int e = errors;
  do_reset();
  setup_queue(0, 8, 8);
  wr(qreg(0, QrCtrl), 1);
  expect_reg(qreg(0, QrStatus), 32'h1);
  wr(qreg(0, QrDqBaseLo), 32'h1000);
  wr(qreg(0, QrDqBaseHi), 32'h1);
  wr(qreg(0, QrDqSize), 16);
  wr(qreg(0, QrCqBaseLo), 32'h2000);
  wr(qreg(0, QrCqBaseHi), 32'h1);
  wr(qreg(0, QrCqSize), 16);
  expect_reg(qreg(0, QrDqBaseLo), dq_base(0) [31:0]);
  expect_reg(qreg(0, QrDqBaseHi), 32'(dq_base(0) [47:32]));
  expect_reg(qreg(0, QrDqSize), 8);
  expect_reg(qreg(0, QrCqBaseLo), cq_base(0) [31:0]);
  expect_reg(qreg(0, QrCqBaseHi), 32'(cq_base(0) [47:32]));
  expect_reg(qreg(0, QrCqSize), 8);
  wr(qreg(0, QrDqTail), 8);
  expect_reg(qreg(0, QrDqTail), 0);
  wr(qreg(0, QrCqCons), 9);
  expect_reg(qreg(0, QrCqCons), 0);
  wr(qreg(0, QrCqCons), 7);
  expect_reg(qreg(0, QrCqCons), 7);

  // Descriptors pending but the block is not enabled
  wr(qreg(0, QrDqTail), 3);
  wait_cycles(40);
  check_eq(fetch_log.size(), 0, "no fetch while the block is disabled");
  expect_reg(qreg(0, QrDqHead), 0);

  // A size out of range keeps the queue inactive
  wr(qreg(0, QrCtrl), 0);
  wr(qreg(0, QrDqSize), 1);
  wr(qreg(0, QrCtrl), 1);
  wr(RegCtrl, 1);
  expect_reg(qreg(0, QrStatus), 0);
  wait_cycles(40);
  check_eq(fetch_log.size(), 0, "no fetch with DQ_SIZE 1");
  wr(qreg(0, QrCtrl), 0);
  wr(qreg(0, QrDqSize), 4097);
  wr(qreg(0, QrCtrl), 1);
  expect_reg(qreg(0, QrStatus), 0);
  wait_cycles(40);
  check_eq(fetch_log.size(), 0, "no fetch with DQ_SIZE 4097");
  wr(qreg(0, QrCtrl), 0);
  wr(qreg(0, QrDqSize), 8);
  wr(qreg(0, QrCtrl), 1);
  wait_fetches(3, 200);
  check_eq(fetch_log.size(), 3, "fetches once the size is valid");
  finish_test("ring configuration rules", e);
endtask

// In-flight limit, out-of-order completions written in ring order, wrap
task automatic t_fetch_complete();
  int e = errors;
  logic [31:0] data;
  do_reset();
  setup_queue(1, 8, 8);
  wr(qreg(1, QrCtrl), 1);
  wr(RegCtrl, 1);
  wr(qreg(1, QrDqTail), 6);
  wait_fetches(4, 200);
  wait_cycles(50);
  check_eq(fetch_log.size(), 4, "four jobs in flight at most");
  foreach (fetch_log[i]) begin
    check_eq(fetch_log[i].qid, 1, "fetch queue");
    check_eq(fetch_log[i].index, i, "fetch index");
    check_eq(fetch_log[i].addr, dq_base(1) + 48'(i * 64), "fetch address");
  end
  expect_reg(qreg(1, QrDqHead), 4);
  expect_reg(qreg(1, QrStatus), 32'h0401);
  expect_reg(RegStatus, 32'h0);

  complete(1, 2);
  complete(1, 3);
  wait_cycles(60);
  check_eq(write_log.size(), 0, "nothing written ahead of the oldest job");
  complete(1, 0);
  wait_writes(1, 200);
  wait_cycles(40);
  check_eq(write_log.size(), 1, "only the head record written");
  complete(1, 1);
  wait_writes(4, 400);
  for (int i = 0; i < 4; i++) begin
    check_eq(write_log[i], cq_base(1) + 48'(i * 32), "ring order of writes");
    check_written(1, i, i);
  end
  wait_cycles(10);
  expect_reg(qreg(1, QrCqProd), 4);
  wait_fetches(6, 200);
  expect_reg(qreg(1, QrDqHead), 6);
  complete_all(1);
  wait_writes(6, 400);
  wait_cycles(10);
  expect_reg(qreg(1, QrCqProd), 6);
  expect_reg(RegStatus, 32'h1);

  // Wrap of both rings
  wr(qreg(1, QrCqCons), 6);
  wr(qreg(1, QrDqTail), 1);
  wait_fetches(9, 200);
  check_eq(fetch_log[6].index, 6, "index before wrap");
  check_eq(fetch_log[7].index, 7, "last index");
  check_eq(fetch_log[8].index, 0, "index after wrap");
  check_eq(fetch_log[8].addr, dq_base(1), "address after wrap");
  complete_all(1);
  wait_writes(9, 400);
  wait_cycles(10);
  check_written(1, 6, 6);
  check_written(1, 7, 7);
  check_written(1, 0, 0);
  check_eq(mem[cq_base(1)][43:32], 0, "index field after wrap");
  expect_reg(qreg(1, QrCqProd), 1);
  expect_reg(qreg(1, QrDqHead), 1);
  rd(qreg(1, QrStatus), data);
  check_eq(data[15:8], 0, "no job in flight");
  finish_test("fetch and in-order completion", e);
endtask

// A full completion ring stalls its own queue only
task automatic t_ring_full();
  int e = errors;
  do_reset();
  setup_queue(0, 16, 4);
  setup_queue(3, 16, 16);
  wr(qreg(0, QrCtrl), 1);
  wr(qreg(3, QrCtrl), 1);
  wr(RegCtrl, 1);
  wr(qreg(0, QrDqTail), 6);
  wait_fetches(4, 200);
  complete_all(0);
  wait_writes(3, 400);
  wait_cycles(60);
  check_eq(write_log.size(), 3, "ring holds CQ_SIZE - 1 records");
  expect_reg(qreg(0, QrCqProd), 3);
  wait_fetches(6, 200);
  complete_all(0);

  // Queue 3 is not held up by queue 0
  wr(qreg(3, QrDqTail), 2);
  wait_fetches(8, 200);
  complete_all(3);
  wait_writes(5, 400);
  wait_cycles(20);
  check_eq(write_log.size(), 5, "other queue writes while queue 0 is full");

  wr(qreg(0, QrCqCons), 2);
  wait_writes(7, 400);
  wait_cycles(40);
  check_eq(write_log.size(), 7, "two more after CQ_CONS moves by two");
  expect_reg(qreg(0, QrCqProd), 1);
  wr(qreg(0, QrCqCons), 1);
  wait_writes(8, 400);
  wait_cycles(20);
  expect_reg(qreg(0, QrCqProd), 2);
  check_written(0, 0, 4);
  check_written(0, 1, 5);
  check_written(0, 2, 2);
  check_written(0, 3, 3);
  finish_test("completion ring full", e);
endtask

// Expected fetch order from the arbitration rule, completions held back
function automatic void expected_order(input bit strict[NumQueues], input int weight[NumQueues],
                                       input int total, ref int order[$]);
  int count[NumQueues];
  int owner = 0;
  int used = 0;
  foreach (count[q]) count[q] = 0;
  order.delete();
  for (int n = 0; n < total; n++) begin
    int pick = -1;
    for (int q = 0; q < NumQueues; q++) begin
      if (pick < 0 && strict[q] && count[q] < 4) pick = q;
    end
    if (pick < 0) begin
      int limit;
      limit = (weight[owner] == 0) ? 1 : weight[owner];
      if (!strict[owner] && count[owner] < 4 && used < limit) begin
        pick = owner;
        used++;
      end else begin
        for (int step = 1; step <= NumQueues; step++) begin
          int candidate;
          candidate = (owner + step) % NumQueues;
          if (pick < 0 && !strict[candidate] && count[candidate] < 4) pick = candidate;
        end
        owner = pick;
        used  = 1;
      end
    end
    count[pick]++;
    order.push_back(pick);
  end
endfunction

task automatic run_arbitration(input bit strict[NumQueues], input int weight[NumQueues],
                               input string name);
  int e = errors;
  int order[$];
  do_reset();
  for (int q = 0; q < NumQueues; q++) begin
    setup_queue(q, 64, 64);
    wr(qreg(q, QrPrio), {16'b0, 8'(weight[q]), 7'b0, strict[q]});
    wr(qreg(q, QrCtrl), 1);
    wr(qreg(q, QrDqTail), 20);
  end
  wr(RegCtrl, 1);
  wait_fetches(16, 400);
  wait_cycles(40);
  expected_order(strict, weight, 16, order);
  check_eq(fetch_log.size(), 16, "sixteen fetches with completions held");
  for (int n = 0; n < 16 && n < fetch_log.size(); n++) begin
    check_eq(fetch_log[n].qid, order[n], $sformatf("%s fetch %0d", name, n));
  end
  finish_test(name, e);
endtask

task automatic t_arbitration();
  bit strict[NumQueues];
  int weight[NumQueues];
  strict = '{0, 0, 0, 0};
  weight = '{1, 2, 3, 0};
  run_arbitration(strict, weight, "weighted round robin");
  strict = '{0, 1, 0, 1};
  weight = '{2, 1, 1, 1};
  run_arbitration(strict, weight, "strict queues first");
endtask

// Count and timer coalescing, masking and W1C
task automatic t_coalescing();
  int e = errors;
  longint start;
  do_reset();
  setup_queue(0, 32, 32);
  wr(qreg(0, QrCoalCount), 3);
  wr(qreg(0, QrIntMask), 0);
  wr(qreg(0, QrCtrl), 1);
  wr(RegCtrl, 1);
  wr(qreg(0, QrDqTail), 20);
  wait_fetches(4, 200);
  complete(0, 0);
  complete(0, 1);
  wait_writes(2, 200);
  wait_cycles(20);
  check(!irq[0], "no interrupt before the count");
  expect_reg(qreg(0, QrIntCause), 0);
  complete(0, 2);
  wait_writes(3, 200);
  wait_cycles(20);
  check(irq[0], "interrupt at the count");
  check(irq[3:1] == 0, "other queues quiet");
  expect_reg(qreg(0, QrIntCause), 32'h1);
  wr(qreg(0, QrIntCause), 32'h1);
  expect_reg(qreg(0, QrIntCause), 0);
  wait_cycles(2);
  check(!irq[0], "interrupt falls after W1C");

  // Timer from the first record of a window
  wr(qreg(0, QrCoalCount), 100);
  wr(qreg(0, QrCoalTimer), 200);
  complete(0, 3);
  wait_writes(4, 200);
  start = cycle;
  wait_cycles(150);
  check(!irq[0], "timer not expired yet");
  while (!irq[0] && cycle < start + 300) @(posedge clk);
  check(irq[0], "timer interrupt");
  check(cycle >= start + 195 && cycle <= start + 210, $sformatf(
        "timer interrupt after %0d cycles", cycle - start));
  expect_reg(qreg(0, QrIntCause), 32'h2);

  // Mask hides the cause from irq
  wr(qreg(0, QrIntMask), 32'h2);
  wait_cycles(2);
  check(!irq[0], "masked cause");
  expect_reg(qreg(0, QrIntCause), 32'h2);
  wr(qreg(0, QrIntMask), 0);
  wait_cycles(2);
  check(irq[0], "unmasked cause");
  wr(qreg(0, QrIntCause), 32'h2);

  // COAL_COUNT of 0 counts as 1
  wr(qreg(0, QrCoalCount), 0);
  wr(qreg(0, QrCoalTimer), 0);
  complete(0, 4);
  wait_writes(5, 200);
  wait_cycles(10);
  expect_reg(qreg(0, QrIntCause), 32'h1);
  finish_test("interrupt coalescing", e);
endtask

// An error on a completion write stops that queue only
task automatic t_cpl_error();
  int e = errors;
  int written_q1;
  do_reset();
  setup_queue(0, 16, 16);
  setup_queue(1, 16, 16);
  wr(qreg(1, QrIntMask), 0);
  wr(qreg(0, QrCtrl), 1);
  wr(qreg(1, QrCtrl), 1);
  wr(RegCtrl, 1);
  error_addr[cq_base(1)+48'd32] = 1'b1;
  wr(qreg(0, QrDqTail), 4);
  wr(qreg(1, QrDqTail), 4);
  wait_fetches(8, 300);
  complete_all(1);
  complete_all(0);
  wait_writes(6, 600);
  wait_cycles(100);
  written_q1 = 0;
  foreach (write_log[i]) if (write_log[i][47:16] == cq_base(1) [47:16]) written_q1++;
  check_eq(written_q1, 2, "queue 1 stops after the failed write");
  expect_reg(qreg(1, QrStatus), 32'h0302);
  expect_reg(qreg(1, QrIntCause), 32'h5);
  check(irq[1], "error interrupt");
  expect_reg(qreg(1, QrCqProd), 1);
  expect_reg(qreg(0, QrCqProd), 4);
  wr(qreg(1, QrDqTail), 8);
  wait_cycles(60);
  check_eq(fetch_log.size(), 8, "no fetch in error");

  // Queue reset leaves error
  wr(qreg(1, QrCtrl), 32'h2);
  wait_cycles(100);
  expect_reg(qreg(1, QrStatus), 32'h4);
  expect_reg(qreg(1, QrCqProd), 0);
  expect_reg(qreg(1, QrIntCause), 32'hD);
  finish_test("completion write error", e);
endtask

// Cycle at which irq[q] rises, or -1 past the limit
task automatic wait_irq(input int q, input int limit, output longint at);
  int waited = 0;
  while (!irq[q] && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  at = irq[q] ? cycle : -1;
endtask

function automatic int queue_writes(input int q);
  int count = 0;
  foreach (write_log[i]) if (write_log[i][47:16] == cq_base(q) [47:16]) count++;
  return count;
endfunction

// Held completion responses. The window gives the held record up after
// WDOG_LIMIT cycles and puts its queue in ERROR while other queues go on. With
// both completion IDs retired a refused record is given up as well, and a
// WDOG_LIMIT of 0 holds the records of every queue until the response comes.
task automatic t_cpl_held();
  int e = errors;
  longint start;
  longint at;
  logic [31:0] data;
  do_reset();
  for (int q = 0; q < NumQueues; q++) begin
    setup_queue(q, 16, 16);
    wr(qreg(q, QrIntMask), 0);
    wr(qreg(q, QrCtrl), 1);
  end
  wr(RegWdogLimit, 200);
  wr(RegCtrl, 1);

  // Queue 1's first record is held, queues 0 and 2 complete behind it
  held_addr[cq_base(1)] = 1'b1;
  wr(qreg(1, QrDqTail), 3);
  wait_fetches(3, 300);
  complete_all(1);
  wait_writes(1, 300);
  start = cycle;
  wr(qreg(0, QrDqTail), 3);
  wr(qreg(2, QrDqTail), 3);
  wait_fetches(9, 600);
  complete_all(0);
  complete_all(2);
  wait_irq(1, 1000, at);
  check(at >= start + 195 && at <= start + 215,
        $sformatf("queue 1 in error %0d cycles after its record went out", at - start));
  check_eq(aborts, 1, "held write aborted in the DMA");
  wait_writes(7, 600);
  wait_cycles(20);
  check_eq(queue_writes(1), 1, "queue 1 writes no record after the held one");
  for (int i = 0; i < 3; i++) begin
    check_written(0, i, i);
    check_written(2, i, i);
  end
  expect_reg(qreg(0, QrCqProd), 3);
  expect_reg(qreg(2, QrCqProd), 3);
  expect_reg(qreg(1, QrCqProd), 0);
  expect_reg(qreg(1, QrStatus), 32'h0302);
  expect_reg(qreg(1, QrIntCause), 32'h4);
  check(irq[0] && irq[2] && !irq[3], "other queues interrupt on their records only");
  wr(qreg(1, QrDqTail), 6);
  wait_cycles(60);
  check_eq(fetch_log.size(), 9, "no fetch in error");

  // Queue reset completes with the response still held
  wr(qreg(1, QrCtrl), 32'h2);
  wait_cycles(100);
  expect_reg(qreg(1, QrStatus), 32'h4);
  expect_reg(qreg(1, QrCqProd), 0);

  // A second held record retires the other ID, and the next record, refused
  // by the DMA, is given up without being written
  held_addr[cq_base(3)] = 1'b1;
  wr(qreg(3, QrDqTail), 1);
  wait_fetches(10, 300);
  complete_all(3);
  wait_irq(3, 1000, at);
  check(at > 0, "queue 3 in error");
  check_eq(aborts, 2, "second held write aborted");
  wait_cycles(5);
  check(!cpl_wr.req_ready, "both completion IDs retired");
  wr(qreg(0, QrDqTail), 4);
  wait_fetches(11, 300);
  start = cycle;
  complete_all(0);
  wait_cycles(150);
  expect_reg(qreg(0, QrStatus), 32'h0101);
  wait_cycles(150);
  expect_reg(qreg(0, QrStatus), 32'h0102);
  check_eq(queue_writes(0), 3, "refused record of queue 0 not written");
  check_eq(aborts, 2, "refused record withdrawn, not aborted");
  expect_reg(qreg(0, QrCqProd), 3);

  // Late responses free both IDs, and queue 2 goes on
  held_addr.delete();
  wait_cycles(5);
  check(cpl_wr.req_ready, "IDs free after the late responses");
  wr(qreg(2, QrDqTail), 5);
  wait_fetches(13, 300);
  complete_all(2);
  wait_writes(10, 300);
  wait_cycles(20);
  check_written(2, 3, 3);
  check_written(2, 4, 4);
  expect_reg(qreg(2, QrCqProd), 5);

  // With WDOG_LIMIT at 0 a held record stops every queue until it is answered
  wr(RegWdogLimit, 0);
  held_addr[cq_base(2) + 48'd160] = 1'b1;
  wr(qreg(2, QrDqTail), 6);
  wait_fetches(14, 300);
  complete_all(2);
  wait_writes(11, 300);
  wr(qreg(1, QrCtrl), 1);
  wr(qreg(1, QrDqTail), 2);
  wait_fetches(16, 300);
  complete_all(1);
  wait_cycles(1000);
  check_eq(queue_writes(1), 1, "no record of queue 1 behind the held one");
  rd(qreg(2, QrStatus), data);
  check_eq(data[1], 1'b0, "queue 2 not in error with the window off");
  expect_reg(qreg(2, QrCqProd), 5);
  held_addr.delete();
  wait_writes(13, 300);
  wait_cycles(20);
  expect_reg(qreg(2, QrCqProd), 6);
  expect_reg(qreg(1, QrCqProd), 2);
  check_written(1, 0, 0);
  check_written(1, 1, 1);
  check_eq(aborts, 2, "no abort with the window off");
  finish_test("held completion writes", e);
endtask

// Queue reset with jobs in flight, a record held and a write outstanding
task automatic t_queue_reset();
  int e = errors;
  int q2_writes;
  logic [31:0] data;
  do_reset();
  setup_queue(0, 16, 16);
  setup_queue(2, 16, 16);
  wr(qreg(2, QrPrio), 32'h301);
  wr(qreg(2, QrCoalTimer), 77);
  wr(qreg(0, QrCtrl), 1);
  wr(qreg(2, QrCtrl), 1);
  wr(RegCtrl, 1);
  wr(qreg(2, QrDqTail), 6);
  wait_fetches(4, 200);
  dma_latency = 80;
  complete(2, 1);
  complete(2, 0);
  wait_writes(1, 200);
  reset_delay = 4;
  wr(qreg(2, QrCtrl), 32'h3);
  rd(qreg(2, QrCtrl), data);
  check_eq(data, 32'h3, "CTRL reads RESET while the reset runs");
  rd(qreg(2, QrStatus), data);
  check_eq(data[3:0], 4'h8, "RESET_BUSY");
  wr(qreg(2, QrDqTail), 9);
  wr(qreg(2, QrCqCons), 3);
  wr(qreg(2, QrCtrl), 32'h0);
  expect_reg(qreg(2, QrDqTail), 6);
  expect_reg(qreg(2, QrCqCons), 0);
  rd(qreg(2, QrCtrl), data);
  check_eq(data, 32'h3, "ENABLE write ignored while RESET_BUSY");

  // Other queues run on
  dma_latency = 6;
  wr(qreg(0, QrDqTail), 2);
  wait_fetches(6, 300);
  complete_all(0);
  data = 32'h8;
  while (data[3]) rd(qreg(2, QrStatus), data);
  check(reset_seen[2], "scheduler saw the reset request");
  expect_reg(qreg(2, QrStatus), 32'h4);
  expect_reg(qreg(2, QrIntCause), 32'h9);
  expect_reg(qreg(2, QrCtrl), 0);
  expect_reg(qreg(2, QrDqHead), 0);
  expect_reg(qreg(2, QrDqTail), 0);
  expect_reg(qreg(2, QrCqProd), 0);
  expect_reg(qreg(2, QrCqCons), 0);
  expect_reg(qreg(2, QrDqBaseLo), dq_base(2) [31:0]);
  expect_reg(qreg(2, QrCqSize), 16);
  expect_reg(qreg(2, QrPrio), 32'h301);
  expect_reg(qreg(2, QrCoalTimer), 77);
  expect_reg(qreg(2, QrIntMask), 32'hF);
  q2_writes = 0;
  foreach (write_log[i]) if (write_log[i][47:16] == cq_base(2) [47:16]) q2_writes++;
  check_eq(q2_writes, 1, "held record dropped, outstanding write finished");
  wait_writes(3, 200);
  check_eq(write_log.size(), 3, "queue 0 records written during the reset");
  wr(qreg(2, QrStatus), 32'h4);
  expect_reg(qreg(2, QrStatus), 0);
  wr(qreg(2, QrCtrl), 32'h2);
  wr(qreg(2, QrCtrl), 32'h2);
  data = 32'h8;
  while (data[3]) rd(qreg(2, QrStatus), data);

  // The queue starts again from entry 0
  fetch_log.delete();
  wr(qreg(2, QrCtrl), 1);
  wr(qreg(2, QrDqTail), 2);
  wait_fetches(2, 200);
  check_eq(fetch_log[0].qid, 2, "restart queue");
  check_eq(fetch_log[0].index, 0, "restart index");
  check_eq(fetch_log[0].addr, dq_base(2), "restart address");
  mem.delete();
  complete(2, 0);
  wait_writes(4, 200);
  wait_cycles(10);
  check_written(2, 0, 0);
  finish_test("queue reset", e);
endtask

// Table staging, commit, busy and read-back
task automatic t_table();
  int e = errors;
  logic [31:0] data;
  do_reset();
  wr(RegTblIndex, 9);
  wr(RegTblP, 32'h0123);
  wr(RegTblQ01, 32'h0456_0789);
  wr(RegTblQ23, 32'h0AAA_0BBB);
  wr(RegTblCommit, 1);
  rd(RegTblCommit, data);
  check_eq(data[0], 1, "BUSY after commit");
  rd(RegStatus, data);
  check_eq(data[1], 1, "STATUS.TBL_BUSY");
  wr(RegTblCommit, 1);
  wr(RegTblP, 32'h0222);
  wr(RegTblQ01, 32'h0000_0788);
  wr(RegTblIndex, 10);
  data = 1;
  while (data[0]) rd(RegTblCommit, data);
  check_eq(data, 32'h2, "OK set and CF clear of the first commit");
  check_eq(commit_pulses, 1, "commit while BUSY ignored");
  wr(RegTblIndex, 9);
  expect_reg(RegTblRdP, 32'h0001_0123);
  expect_reg(RegTblRdQ01, 32'h0456_0789);
  expect_reg(RegTblRdQ23, 32'h0AAA_0BBB);
  rd(RegStatus, data);
  check_eq(data[1], 0, "STATUS.TBL_BUSY clear");

  // Second commit to entry 10 with the rewritten staging
  wr(RegTblIndex, 10);
  wr(RegTblCommit, 1);
  data = 1;
  while (data[0]) rd(RegTblCommit, data);
  check_eq(data, 32'h4, "OK clear and CF set of the second commit");
  expect_reg(RegTblRdP, 32'h0002_0222);
  expect_reg(RegTblRdQ01, 32'h0000_0788);
  wr(RegTblIndex, 9);
  expect_reg(RegTblRdP, 32'h0001_0123);
  check_eq(commit_pulses, 2, "two commits");
  finish_test("table commit", e);
endtask

// TBL_INDEX.BANK: commit and read-back of the double-binary bank. The commit takes the bank
// of the commit write, and its OK and CF come from that bank while TBL_INDEX has moved on.
task automatic t_table_bank();
  int e = errors;
  int pulses;
  logic [31:0] data;
  do_reset();
  expect_reg(RegTblIndex, 0);
  wr(RegTblIndex, 32'h85);
  expect_reg(RegTblIndex, 32'h85);
  expect_reg(RegTblRdP, 32'h0003_001C);
  expect_reg(RegTblRdQ01, 32'h0000_0000);
  expect_reg(RegTblRdQ23, 32'h0000_0069);
  // BANK alone changes the read-back of the same entry
  wr(RegTblIndex, 32'h05);
  expect_reg(RegTblRdP, 32'h0003_0010);
  expect_reg(RegTblRdQ23, 32'h0000_0000);
  wr(RegTblIndex, 32'h85);
  expect_reg(RegTblRdP, 32'h0003_001C);
  // Bits above BANK are not stored
  wr(RegTblIndex, 32'hFFFF_FF85);
  expect_reg(RegTblIndex, 32'h85);

  // Binary entry 30 with OK clear and CF set
  pulses = commit_pulses;
  wr(RegTblIndex, 30);
  wr(RegTblP, 32'h0332);
  wr(RegTblQ01, 32'h0011_0022);
  wr(RegTblQ23, 32'h0044_0055);
  wr(RegTblCommit, 1);
  data = 1;
  while (data[0]) rd(RegTblCommit, data);
  check_eq(data, 32'h4, "binary commit: OK clear, CF set");

  // Double-binary entry 30 with OK set and CF clear; TBL_INDEX moves to the binary bank
  // while the commit is busy
  wr(RegTblIndex, 32'h80 | 30);
  wr(RegTblP, 32'h0777);
  wr(RegTblQ01, 32'h0123_0321);
  wr(RegTblQ23, 32'h0456_0654);
  wr(RegTblCommit, 1);
  wr(RegTblIndex, 30);
  data = 1;
  while (data[0]) rd(RegTblCommit, data);
  check_eq(data, 32'h2, "double-binary commit: OK set, CF clear, from its own bank");
  check_eq(commit_pulses, pulses + 2, "two commits");
  check_eq(table_entry[1][30].p, 13'h0777, "double-binary bank written");
  check_eq(table_entry[0][30].p, 13'h0332, "binary bank kept its own entry");
  expect_reg(RegTblRdP, 32'h0002_0332);
  expect_reg(RegTblRdQ01, 32'h0011_0022);
  expect_reg(RegTblRdQ23, 32'h0044_0055);
  wr(RegTblIndex, 32'h80 | 30);
  expect_reg(RegTblRdP, 32'h0001_0777);
  expect_reg(RegTblRdQ01, 32'h0123_0321);
  expect_reg(RegTblRdQ23, 32'h0456_0654);
  // Neighbouring entries of the double-binary bank untouched
  wr(RegTblIndex, 32'h80 | 29);
  expect_reg(RegTblRdP, 32'h0003_0094);
  wr(RegTblIndex, 32'h80 | 31);
  expect_reg(RegTblRdP, 32'h0003_009E);
  finish_test("table bank commit and read-back", e);
endtask

// Read and write of one register in one cycle
task automatic t_same_cycle();
  int e = errors;
  logic [31:0] data;
  logic [1:0] resp;
  do_reset();
  @(posedge clk);
  fork
    axil_write_resp(RegWdogLimit, 32'h1234, 4'hF, resp);
    axil_read_resp(RegWdogLimit, data, resp);
  join
  check_eq(data, 2000, "read in the write cycle returns the old value");
  expect_reg(RegWdogLimit, 32'h1234);
  finish_test("read and write in one cycle", e);
endtask

// Global configuration out and WR_DRAIN
task automatic t_global_cfg();
  int e = errors;
  do_reset();
  wr(RegSbBaseLo, 32'hFFFF_FFFF);
  wr(RegSbBaseHi, 32'hABCD);
  wr(RegSbStride, 32'h0008_001F);
  wr(RegWdogLimit, 77);
  wr(RegCtrl, 1);
  wr_abandoned <= 4'd5;
  wait_cycles(3);
  check_eq(qctl.cfg.sb_base, 48'hABCD_FFFF_FFE0, "cfg.sb_base");
  check_eq(qctl.cfg.sb_stride, 32'h0008_0000, "cfg.sb_stride");
  check_eq(qctl.cfg.wdog_limit, 77, "cfg.wdog_limit");
  check_eq(qctl.cfg.enable, 1, "cfg.enable");
  expect_reg(RegWrDrain, 5);
  finish_test("global configuration", e);
endtask

// Clearing ENABLE stops fetching, jobs in flight still complete
task automatic t_enable_clear();
  int e = errors;
  do_reset();
  setup_queue(0, 16, 16);
  wr(qreg(0, QrCtrl), 1);
  wr(RegCtrl, 1);
  wr(qreg(0, QrDqTail), 8);
  wait_fetches(4, 200);
  wr(qreg(0, QrCtrl), 0);
  complete_all(0);
  wait_writes(4, 400);
  wait_cycles(60);
  check_eq(fetch_log.size(), 4, "no fetch after ENABLE cleared");
  expect_reg(qreg(0, QrCqProd), 4);
  expect_reg(qreg(0, QrDqHead), 4);
  finish_test("queue enable cleared", e);
endtask

// Four queues with random completion order, backpressure and latency
int auto_complete = 0;
always @(posedge clk) begin
  if (rst_n && auto_complete != 0 && jobs.size() != 0 && $urandom_range(3) == 0) begin
    int pick;
    pick = $urandom_range(jobs.size() - 1);
    cpl_queue.push_back(jobs[pick]);
    jobs.delete(pick);
  end
end

task automatic t_random_traffic();
  int e = errors;
  int total = 40;
  int posted[NumQueues];
  int consumed[NumQueues];
  int size[NumQueues];
  logic [31:0] data;
  do_reset();
  void'($urandom(7));
  fetch_ready_percent = 60;
  dma_ready_percent = 50;
  dma_latency = 3;
  size = '{16, 5, 7, 4};
  for (int q = 0; q < NumQueues; q++) begin
    setup_queue(q, size[q], size[q]);
    wr(qreg(q, QrPrio), (q == 1) ? 32'h1 : 32'h200);
    wr(qreg(q, QrCtrl), 1);
    posted[q]   = 0;
    consumed[q] = 0;
  end
  wr(RegCtrl, 1);
  auto_complete = 1;
  for (int round = 0; round < 400; round++) begin
    bit all_done = 1;
    for (int q = 0; q < NumQueues; q++) begin
      int prod;
      int head;
      int room;
      // Consume new records
      rd(qreg(q, QrCqProd), data);
      prod = int'(data);
      while (consumed[q] % size[q] != prod) begin
        check_written(q, consumed[q] % size[q], consumed[q] % size[q]);
        consumed[q]++;
      end
      wr(qreg(q, QrCqCons), prod);
      // Post more descriptors
      rd(qreg(q, QrDqHead), data);
      head = int'(data);
      room = size[q] - 1 - ((posted[q] - head + 4 * size[q]) % size[q]);
      if (room > total - posted[q]) room = total - posted[q];
      if (room > 0) begin
        posted[q] += room;
        wr(qreg(q, QrDqTail), posted[q] % size[q]);
      end
      if (consumed[q] < total) all_done = 0;
    end
    if (all_done) break;
  end
  auto_complete = 0;
  for (int q = 0; q < NumQueues; q++) begin
    check_eq(consumed[q], total, $sformatf("records consumed on queue %0d", q));
  end
  finish_test("random traffic on four queues", e);
endtask

// A reset while the scheduler cannot take a fetch: no offer is made, so the reset
// goes ahead at once and nothing of the queue is fetched afterwards
task automatic t_reset_with_offer();
  int e = errors;
  logic [31:0] data;
  after_reset_fetch_percent = 0;
  do_reset();
  setup_queue(3, 8, 8);
  wr(qreg(3, QrCtrl), 1);
  wr(RegCtrl, 1);
  wr(qreg(3, QrDqTail), 3);
  wait_cycles(10);
  check(!fetch.valid, "no offer while the scheduler cannot take it");
  wr(qreg(3, QrCtrl), 32'h3);
  data = 32'h8;
  while (data[3]) rd(qreg(3, QrStatus), data);
  check(reset_seen[3], "reset request raised");
  fetch_ready_percent = 100;
  wait_cycles(40);
  check_eq(fetch_log.size(), 0, "no fetch of a queue that was reset");
  expect_reg(qreg(3, QrDqHead), 0);
  expect_reg(qreg(3, QrStatus), 32'h4);
  finish_test("queue reset with no fetch possible", e);
endtask

task automatic run_tests();
  t_reset_handshake();
  t_register_map();
  t_header();
  t_config_rules();
  t_fetch_complete();
  t_ring_full();
  t_arbitration();
  t_coalescing();
  t_cpl_error();
  t_cpl_held();
  t_queue_reset();
  t_reset_with_offer();
  t_table();
  t_table_bank();
  t_same_cycle();
  t_global_cfg();
  t_enable_clear();
  t_random_traffic();
endtask
