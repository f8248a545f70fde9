// Random harness that runs the bound checkers of the units under proof
module tb_formal_sva;
  import wk_pkg::*;

  localparam int RunCycles = 100000;
  localparam int CycleLimit = RunCycles + 1000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  logic [5:0] goals_met;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $display("FAIL watchdog: %0d cycles", cycle);
      $fatal(1, "cycle watchdog expired");
    end
  end

  tb_formal_fifo #(
      .Depth(2)
  ) u_fifo2 (
      .clk     (clk),
      .goal_met(goals_met[0])
  );

  tb_formal_fifo #(
      .Depth(4)
  ) u_fifo4 (
      .clk     (clk),
      .goal_met(goals_met[1])
  );

  tb_formal_cpl_slots u_cpl_slots (
      .clk     (clk),
      .goal_met(goals_met[2])
  );

  tb_formal_queue_arb u_queue_arb (
      .clk     (clk),
      .goal_met(goals_met[3])
  );

  tb_formal_dma u_dma (
      .clk     (clk),
      .goal_met(goals_met[4])
  );

  tb_formal_dma_wr u_dma_wr (
      .clk     (clk),
      .goal_met(goals_met[5])
  );

  initial begin
    int passed;
    int failed;
    repeat (RunCycles) @(posedge clk);
    passed = 0;
    failed = 0;
    // Every checker must have been exercised
    for (int unit = 0; unit < 6; unit++) begin
      if (goals_met[unit]) begin
        passed++;
      end else begin
        failed++;
      end
    end
    $display("tb_formal_sva: %0d cycles", RunCycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "FAIL: a unit was not exercised");
    end
    $display("PASS");
    $finish;
  end
endmodule

// wk_fifo under random push, pop, flush and reset. The two marked values
// of the checker are pushed once per reset or flush, the second after the first.
module tb_formal_fifo #(
    parameter int Depth = 2
) (
    input  logic clk,
    output logic goal_met
);
  localparam int Width = 4;
  localparam int CountWidth = $clog2(Depth + 1);
  localparam logic [Width-1:0] FirstTag = Width'(5);
  localparam logic [Width-1:0] SecondTag = Width'(10);

  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic push_valid = 1'b0;
  logic push_ready;
  logic [Width-1:0] push_data = '0;
  logic pop_valid;
  logic pop_ready = 1'b0;
  logic [Width-1:0] pop_data;
  logic [CountWidth-1:0] count;

  wk_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  int second_delivered = 0;
  int refused = 0;
  int flushed_inside = 0;

  initial begin
    bit first_pushed;
    bit second_pushed;
    int push_percent;
    int pop_percent;
    first_pushed  = 1'b0;
    second_pushed = 1'b0;
    push_percent  = 50;
    pop_percent   = 50;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    forever begin
      @(posedge clk);

      // What the edge did
      if (rst_n && pop_valid && pop_ready && pop_data == SecondTag) second_delivered++;
      if (rst_n && push_valid && !push_ready) refused++;
      if (!rst_n || flush) begin
        if (first_pushed && count != '0) flushed_inside++;
        first_pushed  = 1'b0;
        second_pushed = 1'b0;
      end else if (push_valid && push_ready) begin
        if (push_data == FirstTag) first_pushed = 1'b1;
        if (push_data == SecondTag) second_pushed = 1'b1;
      end

      // Next cycle
      #1;
      if ($urandom_range(255) == 0) begin
        push_percent = $urandom_range(100);
        pop_percent  = $urandom_range(100);
      end
      rst_n = ($urandom_range(999) != 0);
      flush = ($urandom_range(99) == 0);
      push_valid = ($urandom_range(99) < push_percent);
      pop_ready = ($urandom_range(99) < pop_percent);
      do begin
        push_data = Width'($urandom);
      end while (push_data == FirstTag || push_data == SecondTag);
      if ($urandom_range(3) == 0) begin
        if (!first_pushed) begin
          push_data = FirstTag;
        end else if (!second_pushed) begin
          push_data = SecondTag;
        end
      end
    end
  end

  final begin
    $display(
        "fifo Depth %0d: second token out %0d times, %0d pushes refused, %0d flushes with tokens",
        Depth, second_delivered, refused, flushed_inside);
  end

  assign goal_met = (second_delivered > 100) && (refused > 100) && (flushed_inside > 10);
endmodule

// wk_cpl_slots with four queues: fetches while a slot is free, records of
// jobs in flight in random order, retires of full heads, queue resets
module tb_formal_cpl_slots (
    input  logic clk,
    output logic goal_met
);
  import wk_pkg::*;

  localparam int SlotsPerQueue = 4;
  localparam int SlotCountWidth = $clog2(SlotsPerQueue + 1);

  wk_cpl_if cpl ();

  logic rst_n = 1'b0;
  logic reserve_valid = 1'b0;
  logic [QueueWidth-1:0] reserve_qid = '0;
  logic [RingIndexWidth-1:0] reserve_index = '0;
  logic [NumQueues-1:0] retire = '0;
  logic [NumQueues-1:0] drop = '0;
  logic [NumQueues-1:0][SlotCountWidth-1:0] inflight;
  logic [NumQueues-1:0] head_full;
  cpl_t [NumQueues-1:0] head_record;
  logic [NumQueues-1:0] arriving;

  wk_cpl_slots #(
      .SlotsPerQueue (SlotsPerQueue),
      .SlotCountWidth(SlotCountWidth)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .reserve_valid(reserve_valid),
      .reserve_qid  (reserve_qid),
      .reserve_index(reserve_index),
      .cpl          (cpl.regs),
      .retire       (retire),
      .drop         (drop),
      .inflight     (inflight),
      .head_full    (head_full),
      .head_record  (head_record),
      .arriving     (arriving)
  );

  // Jobs in flight per queue, oldest first
  int unsigned next_job[NumQueues];
  int unsigned oldest_job[NumQueues];
  int unsigned ring_size[NumQueues];
  int unsigned ring_head[NumQueues];
  bit sent[NumQueues][SlotsPerQueue];
  int unsigned job_index[NumQueues][SlotsPerQueue];

  int retired = 0;
  int late_arrivals = 0;
  int drops = 0;
  int full_queues = 0;

  task automatic clear_queue(input int q);
    next_job[q]   = 0;
    oldest_job[q] = 0;
    ring_head[q]  = 0;
    ring_size[q]  = $urandom_range(12, 2);
    if ($urandom_range(7) == 0) ring_size[q] = RingSizeMax;
    for (int slot = 0; slot < SlotsPerQueue; slot++) sent[q][slot] = 1'b0;
  endtask

  initial begin
    cpl.valid  = 1'b0;
    cpl.qid    = '0;
    cpl.index  = '0;
    cpl.record = '0;
    for (int q = 0; q < NumQueues; q++) clear_queue(q);
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    forever begin
      @(posedge clk);

      // What the edge did
      if (!rst_n) begin
        for (int q = 0; q < NumQueues; q++) clear_queue(q);
      end else begin
        for (int q = 0; q < NumQueues; q++) begin
          if (drop[q]) begin
            clear_queue(q);
            drops++;
          end else if (retire[q]) begin
            sent[q][oldest_job[q]%SlotsPerQueue] = 1'b0;
            oldest_job[q]++;
            retired++;
          end
        end
        if (reserve_valid && !drop[reserve_qid]) begin
          job_index[reserve_qid][next_job[reserve_qid]%SlotsPerQueue] = reserve_index;
          next_job[reserve_qid]++;
          ring_head[reserve_qid] = (ring_head[reserve_qid] + 1) % ring_size[reserve_qid];
        end
        if (cpl.valid && cpl.ready) begin
          sent[cpl.qid][cpl.record.tag%SlotsPerQueue] = 1'b1;
          if (cpl.record.tag != oldest_job[cpl.qid]) late_arrivals++;
        end
      end

      // Next cycle
      #1;
      rst_n  = ($urandom_range(4999) != 0);
      drop   = '0;
      retire = '0;
      for (int q = 0; q < NumQueues; q++) begin
        if (next_job[q] - oldest_job[q] == SlotsPerQueue) full_queues++;
        if (head_full[q] && $urandom_range(3) == 0) retire[q] = 1'b1;
        if (!arriving[q] && !retire[q] && $urandom_range(1999) == 0) drop[q] = 1'b1;
      end

      reserve_qid = QueueWidth'($urandom);
      // A queue fetches while it has fewer jobs in flight than slots and ring entries
      reserve_valid = (next_job[reserve_qid] - oldest_job[reserve_qid] < SlotsPerQueue)
          && (next_job[reserve_qid] - oldest_job[reserve_qid] < ring_size[reserve_qid])
          && !drop[reserve_qid] && ($urandom_range(2) == 0);
      reserve_index = RingIndexWidth'(ring_head[reserve_qid]);

      // A record of a random job in flight that has not sent one
      cpl.valid = 1'b0;
      if ($urandom_range(1) == 0) begin
        int q;
        int unsigned offset;
        int unsigned job;
        q = $urandom_range(NumQueues - 1);
        if (next_job[q] != oldest_job[q] && !drop[q]) begin
          offset = $urandom_range(next_job[q] - oldest_job[q] - 1);
          job = oldest_job[q] + offset;
          if (!sent[q][job%SlotsPerQueue]) begin
            cpl.valid = 1'b1;
            cpl.qid = QueueWidth'(unsigned'(q));
            cpl.index = RingIndexWidth'(job_index[q][job%SlotsPerQueue]);
            cpl.record = cpl_t'({
              $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
            });
            cpl.record.tag = 16'(job);
            cpl.record.index = cpl.index;
          end
        end
      end
    end
  end

  final begin
    $display(
        "cpl_slots: %0d retired, %0d records before the oldest, %0d queue resets, %0d full cycles",
        retired, late_arrivals, drops, full_queues);
  end

  assign goal_met = (retired > 1000) && (late_arrivals > 1000) && (drops > 10)
      && (full_queues > 100);
endmodule

// wk_queue_arb with eligibility that comes and goes, occasional strict
// queues, weights up to 4 and a scheduler that takes offers at random
module tb_formal_queue_arb (
    input  logic clk,
    output logic goal_met
);
  import wk_pkg::*;

  localparam int MaxWeight = 4;

  wk_fetch_if fetch ();

  logic rst_n = 1'b0;
  logic [NumQueues-1:0] eligible = '0;
  logic [NumQueues-1:0] strict = '0;
  logic [NumQueues-1:0][7:0] weight = '0;
  logic [NumQueues-1:0][AddrWidth-1:0] desc_addr = '0;
  logic [NumQueues-1:0][RingIndexWidth-1:0] dq_head = '0;
  logic [NumQueues-1:0] pop;
  logic [NumQueues-1:0] offer_pending;

  wk_queue_arb u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .eligible     (eligible),
      .strict       (strict),
      .weight       (weight),
      .desc_addr    (desc_addr),
      .dq_head      (dq_head),
      .fetch        (fetch.regs),
      .pop          (pop),
      .offer_pending(offer_pending)
  );

  int offers[NumQueues];
  int strict_over_shared = 0;

  initial begin
    int ready_percent;
    ready_percent = 50;
    fetch.ready   = 1'b0;
    for (int q = 0; q < NumQueues; q++) offers[q] = 0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    forever begin
      @(posedge clk);

      // What the edge did
      if (rst_n && fetch.valid && fetch.ready) begin
        offers[fetch.qid]++;
        if (strict[fetch.qid] && (eligible & ~strict) != '0) strict_over_shared++;
      end

      // Next cycle
      #1;
      if ($urandom_range(511) == 0) ready_percent = $urandom_range(10, 100);
      rst_n = ($urandom_range(4999) != 0);
      fetch.ready = ($urandom_range(99) < ready_percent);
      for (int q = 0; q < NumQueues; q++) begin
        if ($urandom_range(7) == 0) eligible[q] = ~eligible[q];
        if ($urandom_range(999) == 0) strict[q] = ($urandom_range(3) == 0);
        if ($urandom_range(499) == 0) weight[q] = 8'($urandom_range(MaxWeight));
        desc_addr[q] = {$urandom, $urandom};
        dq_head[q]   = RingIndexWidth'($urandom);
      end
    end
  end

  final begin
    $display("queue_arb: offers taken %0d %0d %0d %0d, %0d strict over shared", offers[0],
             offers[1], offers[2], offers[3], strict_over_shared);
  end

  assign goal_met = (offers[0] > 1000) && (offers[1] > 1000) && (offers[2] > 1000)
      && (offers[3] > 1000) && (strict_over_shared > 100);
endmodule

// wk_dma reads: requests of up to 256 bytes on random clients, aborts, and a
// responder that interleaves IDs, holds bursts back and fails some beats
module tb_formal_dma (
    input  logic clk,
    output logic goal_met
);
  import wk_pkg::*;

  localparam int Entries = 4;
  localparam int EntryWidth = $clog2(Entries);
  localparam int TagWidth = 3;
  localparam int LaneWidth = $clog2(BeatBytes);
  localparam int FillWidth = $clog2(Entries + 1);
  localparam int MaxLen = 256;
  localparam int Window = 4096;

  wk_axi_if axi ();
  wk_dma_rd_if rd_port[NumRdClients] ();
  wk_dma_wr_if wr_port[NumWrClients] ();

  logic rst_n = 1'b0;
  logic [AbandonWidth-1:0] wr_abandoned;

  wk_dma u_dut (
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

  logic [NumRdClients-1:0] req_valid = '0;
  logic [NumRdClients-1:0] req_ready;
  logic [NumRdClients-1:0][AddrWidth-1:0] req_addr = '0;
  logic [NumRdClients-1:0][XferLenWidth-1:0] req_len = '0;
  logic [NumRdClients-1:0] abort = '0;
  logic [NumRdClients-1:0] dat_valid;
  logic [NumRdClients-1:0] dat_ready = '0;
  logic [NumRdClients-1:0][AxiDataWidth-1:0] dat_data;
  logic [NumRdClients-1:0][BeatCountWidth-1:0] dat_count;
  logic [NumRdClients-1:0] dat_last;
  logic [NumRdClients-1:0] dat_error;

  for (genvar client = 0; client < NumRdClients; client++) begin : g_client
    assign rd_port[client].req_valid = req_valid[client];
    assign rd_port[client].req_addr = req_addr[client];
    assign rd_port[client].req_len = req_len[client];
    assign rd_port[client].abort = abort[client];
    assign rd_port[client].dat_ready = dat_ready[client];
    assign req_ready[client] = rd_port[client].req_ready;
    assign dat_valid[client] = rd_port[client].dat_valid;
    assign dat_data[client] = rd_port[client].dat_data;
    assign dat_count[client] = rd_port[client].dat_count;
    assign dat_last[client] = rd_port[client].dat_last;
    assign dat_error[client] = rd_port[client].dat_error;
  end

  for (genvar client = 0; client < NumWrClients; client++) begin : g_writer
    assign wr_port[client].req_valid = 1'b0;
    assign wr_port[client].req_addr = '0;
    assign wr_port[client].req_len = '0;
    assign wr_port[client].dat_valid = 1'b0;
    assign wr_port[client].dat_data = '0;
    assign wr_port[client].dat_count = '0;
    assign wr_port[client].dat_last = 1'b0;
    assign wr_port[client].abort = 1'b0;
    assign wr_port[client].stop = 1'b0;
  end

  assign axi.awready = 1'b1;
  assign axi.wready = 1'b1;
  assign axi.bvalid = 1'b0;
  assign axi.bid = '0;
  assign axi.bresp = AxiRespOkay;

  // Model and responder
  logic ar_take = 1'b0;
  logic r_take = 1'b0;
  logic [EntryWidth-1:0] r_pick = '0;
  logic r_fail = 1'b0;

  logic [Entries-1:0] entry_valid;
  logic [Entries-1:0][AxiIdWidth-1:0] entry_id;
  logic [Entries-1:0][AddrWidth-LaneWidth-1:0] entry_beat;
  logic [Entries-1:0][7:0] entry_left;
  logic [Entries-1:0][TagWidth-1:0] entry_tag;
  logic [FillWidth-1:0] fill;
  logic [NumRdClients-1:0] live;
  logic [NumRdClients-1:0][TagWidth-1:0] tag;
  logic [TagWidth-1:0] next_tag;
  logic tag_free;
  logic ar_new;
  logic ar_fresh;
  logic ar_beside_stale;
  logic r_fire;
  logic r_known;
  logic r_last_ok;
  logic r_stale;
  logic [NumRdClients-1:0] dat_fire;
  logic [NumRdClients-1:0] dat_in_request;
  logic [NumRdClients-1:0] dat_bytes_ok;
  logic [NumRdClients-1:0] dat_count_ok;
  logic [NumRdClients-1:0] dat_error_ok;
  logic [NumRdClients-1:0] two_burst_done;

  wk_dma_rd_track #(
      .Entries(Entries)
  ) u_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_addr       (req_addr),
      .req_len        (req_len),
      .abort          (abort),
      .dat_valid      (dat_valid),
      .dat_ready      (dat_ready),
      .dat_data       (dat_data),
      .dat_count      (dat_count),
      .dat_last       (dat_last),
      .dat_error      (dat_error),
      .arvalid        (axi.arvalid),
      .arready        (axi.arready),
      .arid           (axi.arid),
      .araddr         (axi.araddr),
      .arlen          (axi.arlen),
      .rvalid         (axi.rvalid),
      .rready         (axi.rready),
      .rid            (axi.rid),
      .rresp          (axi.rresp),
      .rlast          (axi.rlast),
      .entry_valid    (entry_valid),
      .entry_id       (entry_id),
      .entry_beat     (entry_beat),
      .entry_left     (entry_left),
      .entry_tag      (entry_tag),
      .fill           (fill),
      .live           (live),
      .tag            (tag),
      .next_tag       (next_tag),
      .tag_free       (tag_free),
      .ar_new         (ar_new),
      .ar_fresh       (ar_fresh),
      .ar_beside_stale(ar_beside_stale),
      .r_fire         (r_fire),
      .r_known        (r_known),
      .r_last_ok      (r_last_ok),
      .r_stale        (r_stale),
      .dat_fire       (dat_fire),
      .dat_in_request (dat_in_request),
      .dat_bytes_ok   (dat_bytes_ok),
      .dat_count_ok   (dat_count_ok),
      .dat_error_ok   (dat_error_ok),
      .two_burst_done (two_burst_done)
  );

  wk_dma_rd_responder #(
      .Entries(Entries)
  ) u_responder (
      .ar_take    (ar_take),
      .r_take     (r_take),
      .r_pick     (r_pick),
      .r_fail     (r_fail),
      .rready     (axi.rready),
      .entry_valid(entry_valid),
      .entry_id   (entry_id),
      .entry_beat (entry_beat),
      .entry_left (entry_left),
      .entry_tag  (entry_tag),
      .fill       (fill),
      .arready    (axi.arready),
      .rvalid     (axi.rvalid),
      .rid        (axi.rid),
      .rdata      (axi.rdata),
      .rresp      (axi.rresp),
      .rlast      (axi.rlast)
  );

  int stale_dropped = 0;
  int beside_stale = 0;
  int two_bursts = 0;
  int errors_out = 0;
  int beats_out = 0;

  initial begin
    int abort_percent;
    int hold_percent;
    abort_percent = 2;
    hold_percent  = 30;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    forever begin
      @(posedge clk);

      // What the edge did
      if (rst_n) begin
        if (r_fire && r_stale) stale_dropped++;
        if (ar_new && ar_beside_stale) beside_stale++;
        for (int client = 0; client < NumRdClients; client++) begin
          if (two_burst_done[client]) two_bursts++;
          if (dat_fire[client] && dat_error[client]) errors_out++;
          if (dat_fire[client]) beats_out++;
        end
      end

      // Next cycle
      #1;
      if ($urandom_range(1023) == 0) begin
        abort_percent = $urandom_range(3);
        hold_percent  = $urandom_range(60);
      end
      rst_n = ($urandom_range(19999) != 0);

      // One new request a cycle, on a tag that nothing holds
      req_valid = '0;
      if (tag_free && $urandom_range(1) == 0) begin
        int client;
        client = $urandom_range(NumRdClients - 1);
        req_valid[client] = 1'b1;
        req_addr[client] = AddrWidth'($urandom_range(Window - 1));
        req_len[client] = XferLenWidth'($urandom_range(MaxLen, 1));
      end
      for (int client = 0; client < NumRdClients; client++) begin
        abort[client] = ($urandom_range(99) < abort_percent);
        dat_ready[client] = ($urandom_range(99) >= hold_percent);
      end

      ar_take = ($urandom_range(99) >= hold_percent);
      r_take  = ($urandom_range(99) >= hold_percent);
      r_pick  = EntryWidth'($urandom);
      r_fail  = ($urandom_range(49) == 0);
    end
  end

  final begin
    $display("dma: %0d beats out, %0d stale beats dropped, %0d bursts beside a draining ID",
             beats_out, stale_dropped, beside_stale);
    $display("dma: %0d requests of two bursts done, %0d error beats out", two_bursts, errors_out);
  end

  assign goal_met = (beats_out > 10000) && (stale_dropped > 100) && (beside_stale > 100)
      && (two_bursts > 100) && (errors_out > 100);
endmodule

// wk_dma writes: requests of up to 256 bytes on random clients, aborts, data
// that comes and goes, and a responder that stalls each channel, answers IDs
// in any order, holds responses back for long stretches and fails some
module tb_formal_dma_wr (
    input  logic clk,
    output logic goal_met
);
  import wk_pkg::*;

  localparam int Entries = MaxWritesOutstanding;
  localparam int EntryWidth = $clog2(Entries);
  localparam int TagWidth = 3;
  localparam int FillWidth = $clog2(Entries + 1);
  localparam int MaxLen = 256;
  localparam int Window = 4096;

  wk_axi_if axi ();
  wk_dma_rd_if rd_port[NumRdClients] ();
  wk_dma_wr_if wr_port[NumWrClients] ();

  logic rst_n = 1'b0;
  logic [AbandonWidth-1:0] wr_abandoned;

  wk_dma u_dut (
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

  logic [NumWrClients-1:0] req_valid = '0;
  logic [NumWrClients-1:0] req_ready;
  logic [NumWrClients-1:0][AddrWidth-1:0] req_addr = '0;
  logic [NumWrClients-1:0][XferLenWidth-1:0] req_len = '0;
  logic [NumWrClients-1:0] abort = '0;
  logic [NumWrClients-1:0] dat_valid = '0;
  logic [NumWrClients-1:0] dat_ready;
  logic [NumWrClients-1:0][AxiDataWidth-1:0] dat_data = '0;
  logic [NumWrClients-1:0][BeatCountWidth-1:0] dat_count = '0;
  logic [NumWrClients-1:0] dat_last = '0;
  logic [NumWrClients-1:0] done;
  logic [NumWrClients-1:0] done_error;
  logic [NumWrClients-1:0] axi_beat;

  for (genvar client = 0; client < NumWrClients; client++) begin : g_client
    assign wr_port[client].req_valid = req_valid[client];
    assign wr_port[client].req_addr = req_addr[client];
    assign wr_port[client].req_len = req_len[client];
    assign wr_port[client].abort = abort[client];
    assign wr_port[client].stop = 1'b0;
    assign wr_port[client].dat_valid = dat_valid[client];
    assign wr_port[client].dat_data = dat_data[client];
    assign wr_port[client].dat_count = dat_count[client];
    assign wr_port[client].dat_last = dat_last[client];
    assign req_ready[client] = wr_port[client].req_ready;
    assign dat_ready[client] = wr_port[client].dat_ready;
    assign done[client] = wr_port[client].done;
    assign done_error[client] = wr_port[client].done_error;
    assign axi_beat[client] = wr_port[client].axi_beat;
  end

  for (genvar client = 0; client < NumRdClients; client++) begin : g_reader
    assign rd_port[client].req_valid = 1'b0;
    assign rd_port[client].req_addr = '0;
    assign rd_port[client].req_len = '0;
    assign rd_port[client].abort = 1'b0;
    assign rd_port[client].dat_ready = 1'b1;
  end

  assign axi.arready = 1'b1;
  assign axi.rvalid = 1'b0;
  assign axi.rid = '0;
  assign axi.rdata = '0;
  assign axi.rresp = AxiRespOkay;
  assign axi.rlast = 1'b0;

  // Model and responder
  logic aw_take = 1'b0;
  logic w_take = 1'b0;
  logic b_take = 1'b0;
  logic [EntryWidth-1:0] b_pick = '0;
  logic b_fail = 1'b0;
  logic b_decode = 1'b0;

  logic [Entries-1:0] entry_valid;
  logic [Entries-1:0][AxiIdWidth-1:0] entry_id;
  logic [Entries-1:0][TagWidth-1:0] entry_tag;
  logic [Entries-1:0] entry_aw_done;
  logic [Entries-1:0] entry_w_done;
  logic [FillWidth-1:0] fill;
  logic [NumWrClients-1:0] live;
  logic [NumWrClients-1:0][TagWidth-1:0] tag;
  logic [TagWidth-1:0] next_tag;
  logic tag_free;
  logic [NumWrClients-1:0] dat_open;
  logic [NumWrClients-1:0][AxiDataWidth-1:0] dat_expect;
  logic [NumWrClients-1:0][BeatCountWidth-1:0] dat_count_expect;
  logic [NumWrClients-1:0] dat_last_expect;
  logic [NumWrClients-1:0][AddrWidth-1:0] dat_addr;
  logic aw_new;
  logic aw_room;
  logic aw_fresh;
  logic aw_in_request;
  logic aw_beside_stale;
  logic w_fire;
  logic w_known;
  logic [$clog2(NumWrClients)-1:0] w_client;
  logic [TagWidth-1:0] w_tag;
  logic [AddrWidth-$clog2(BeatBytes)-1:0] w_beat;
  logic w_last_ok;
  logic w_strb_ok;
  logic w_bytes_ok;
  logic w_stale;
  logic b_fire;
  logic b_known;
  logic b_stale;
  logic [NumWrClients-1:0] done_ok;
  logic [NumWrClients-1:0] done_error_ok;
  logic [NumWrClients-1:0] axi_beat_ok;
  logic abandoned_ok;
  logic [NumWrClients-1:0] done_beside_stale;
  logic [NumWrClients-1:0] two_burst_done;
  logic [NumWrClients-1:0] error_done;

  wk_dma_wr_track #(
      .Entries(Entries)
  ) u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (req_valid),
      .req_ready        (req_ready),
      .req_addr         (req_addr),
      .req_len          (req_len),
      .abort            (abort),
      .dat_valid        (dat_valid),
      .dat_ready        (dat_ready),
      .dat_count        (dat_count),
      .done             (done),
      .done_error       (done_error),
      .axi_beat         (axi_beat),
      .abandoned        (wr_abandoned),
      .awvalid          (axi.awvalid),
      .awready          (axi.awready),
      .awid             (axi.awid),
      .awaddr           (axi.awaddr),
      .awlen            (axi.awlen),
      .wvalid           (axi.wvalid),
      .wready           (axi.wready),
      .wdata            (axi.wdata),
      .wstrb            (axi.wstrb),
      .wlast            (axi.wlast),
      .bvalid           (axi.bvalid),
      .bready           (axi.bready),
      .bid              (axi.bid),
      .bresp            (axi.bresp),
      .entry_valid      (entry_valid),
      .entry_id         (entry_id),
      .entry_tag        (entry_tag),
      .entry_aw_done    (entry_aw_done),
      .entry_w_done     (entry_w_done),
      .fill             (fill),
      .live             (live),
      .tag              (tag),
      .next_tag         (next_tag),
      .tag_free         (tag_free),
      .dat_open         (dat_open),
      .dat_expect       (dat_expect),
      .dat_count_expect (dat_count_expect),
      .dat_last_expect  (dat_last_expect),
      .dat_addr         (dat_addr),
      .aw_new           (aw_new),
      .aw_room          (aw_room),
      .aw_fresh         (aw_fresh),
      .aw_in_request    (aw_in_request),
      .aw_beside_stale  (aw_beside_stale),
      .w_fire           (w_fire),
      .w_known          (w_known),
      .w_client         (w_client),
      .w_tag            (w_tag),
      .w_beat           (w_beat),
      .w_last_ok        (w_last_ok),
      .w_strb_ok        (w_strb_ok),
      .w_bytes_ok       (w_bytes_ok),
      .w_stale          (w_stale),
      .b_fire           (b_fire),
      .b_known          (b_known),
      .b_stale          (b_stale),
      .done_ok          (done_ok),
      .done_error_ok    (done_error_ok),
      .axi_beat_ok      (axi_beat_ok),
      .abandoned_ok     (abandoned_ok),
      .done_beside_stale(done_beside_stale),
      .two_burst_done   (two_burst_done),
      .error_done       (error_done)
  );

  wk_dma_wr_responder #(
      .Entries(Entries)
  ) u_responder (
      .aw_take      (aw_take),
      .w_take       (w_take),
      .b_take       (b_take),
      .b_pick       (b_pick),
      .b_fail       (b_fail),
      .b_decode     (b_decode),
      .bready       (axi.bready),
      .entry_valid  (entry_valid),
      .entry_id     (entry_id),
      .entry_aw_done(entry_aw_done),
      .entry_w_done (entry_w_done),
      .awready      (axi.awready),
      .wready       (axi.wready),
      .bvalid       (axi.bvalid),
      .bid          (axi.bid),
      .bresp        (axi.bresp)
  );

  int dones = 0;
  int error_dones = 0;
  int two_bursts = 0;
  int stale_beats = 0;
  int stale_responses = 0;
  int beside_stale = 0;
  int done_beside = 0;
  int beats_out = 0;
  int kept_bursts = 0;
  int shared_open;

  // Completion bursts issued while the other clients hold every shared burst
  always_comb begin
    shared_open = 0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && int'(entry_id[entry][AxiIdWidth-2:1]) != WrCpl) shared_open++;
    end
  end

  initial begin
    int abort_percent;
    int hold_percent;
    int data_percent;
    int stall;
    abort_percent = 1;
    hold_percent = 30;
    data_percent = 70;
    stall = 0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    forever begin
      @(posedge clk);

      // What the edge did
      if (rst_n) begin
        if (w_fire) beats_out++;
        if (w_fire && w_stale) stale_beats++;
        if (b_fire && b_stale) stale_responses++;
        if (aw_new && aw_beside_stale) beside_stale++;
        if (aw_new && int'(axi.awid[AxiIdWidth-2:1]) == WrCpl
            && shared_open == MaxWritesOutstanding - 1) begin
          kept_bursts++;
        end
        for (int client = 0; client < NumWrClients; client++) begin
          if (done[client]) dones++;
          if (error_done[client]) error_dones++;
          if (two_burst_done[client]) two_bursts++;
          if (done_beside_stale[client]) done_beside++;
        end
      end

      // Next cycle
      #1;
      if ($urandom_range(1023) == 0) begin
        abort_percent = $urandom_range(2);
        hold_percent  = $urandom_range(60);
        data_percent  = $urandom_range(100, 30);
      end
      rst_n = ($urandom_range(19999) != 0);

      // One new request a cycle, on a tag that nothing holds
      req_valid = '0;
      if (tag_free && $urandom_range(1) == 0) begin
        int client;
        client = $urandom_range(NumWrClients - 1);
        req_valid[client] = 1'b1;
        req_addr[client] = AddrWidth'($urandom_range(Window - 1));
        req_len[client] = XferLenWidth'($urandom_range(MaxLen, 1));
      end

      // The owed bytes, with garbage in the lanes past the end
      for (int client = 0; client < NumWrClients; client++) begin
        abort[client] = ($urandom_range(199) < abort_percent);
        dat_valid[client] = dat_open[client] && ($urandom_range(99) < data_percent);
        dat_count[client] = dat_count_expect[client];
        dat_last[client] = dat_last_expect[client];
        for (int lane = 0; lane < BeatBytes; lane++) begin
          dat_data[client][8*lane+:8] = (lane < int'(dat_count_expect[client]))
              ? dat_expect[client][8*lane+:8] : 8'($urandom);
        end
      end

      // Responses stall now and then for up to a few hundred cycles
      if (stall > 0) begin
        stall--;
      end else if ($urandom_range(999) == 0) begin
        stall = $urandom_range(400, 20);
      end
      aw_take  = ($urandom_range(99) >= hold_percent);
      w_take   = ($urandom_range(99) >= hold_percent);
      b_take   = (stall == 0) && ($urandom_range(99) >= hold_percent);
      b_pick   = EntryWidth'($urandom);
      b_fail   = ($urandom_range(79) == 0);
      b_decode = ($urandom_range(1) == 0);
    end
  end

  final begin
    $display("dma writes: %0d W beats, %0d requests done, %0d with an error, %0d of two bursts",
             beats_out, dones, error_dones, two_bursts);
    $display("dma writes: %0d W beats and %0d responses of aborted requests", stale_beats,
             stale_responses);
    $display("dma writes: %0d bursts beside a draining ID, %0d requests done beside one",
             beside_stale, done_beside);
    $display("dma writes: %0d completion bursts while the other clients held %0d", kept_bursts,
             MaxWritesOutstanding - 1);
  end

  assign goal_met = (beats_out > 10000) && (dones > 1000) && (error_dones > 100)
      && (two_bursts > 100) && (stale_beats > 100) && (stale_responses > 100)
      && (beside_stale > 100) && (done_beside > 10);
endmodule
