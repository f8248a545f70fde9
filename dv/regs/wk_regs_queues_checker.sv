// Handshake, slot and ring-order invariants of wk_regs_queues, bound to it
module wk_regs_queues_checker
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite port
    input logic                        awvalid,
    input logic                        awready,
    input logic                        wvalid,
    input logic                        wready,
    input logic                        bvalid,
    input logic                        bready,
    input logic [                 1:0] bresp,
    input logic                        arvalid,
    input logic                        arready,
    input logic                        rvalid,
    input logic                        rready,
    input logic [AxiLiteDataWidth-1:0] rdata,
    input logic [                 1:0] rresp,

    // Fetch offer
    input logic                      fetch_valid,
    input logic                      fetch_ready,
    input logic [    QueueWidth-1:0] fetch_qid,
    input logic [     AddrWidth-1:0] fetch_addr,
    input logic [RingIndexWidth-1:0] fetch_index,

    // Records from the scheduler
    input logic cpl_valid,
    input logic cpl_ready,

    // Completion writes
    input logic                    wr_req_valid,
    input logic                    wr_req_ready,
    input logic [   AddrWidth-1:0] wr_req_addr,
    input logic                    wr_dat_valid,
    input logic                    wr_dat_ready,
    input logic [AxiDataWidth-1:0] wr_dat_data,
    input logic                    wr_done,
    input logic                    wr_abort,
    input logic                    wr_busy,
    input logic                    wr_axi_pending,
    input logic                    wr_axi_beat,

    // Held-response window of the completion writer
    input logic [WdogWidth-1:0] wdog_limit,
    input logic                 writer_req_pending,
    input logic                 writer_give_up_abort,
    input logic                 writer_give_up_withdraw,

    // Queue reset and table
    input logic [NumQueues-1:0] qreset_req,
    input logic [NumQueues-1:0] qreset_done,
    input logic                 commit_valid,
    input logic                 commit_busy,

    // Internal state
    input logic [ NumQueues-1:0][          2:0] inflight,
    input logic                                 slot_in_valid,
    input logic [           3:0]                slot_hit,
    input logic                                 writer_load,
    input logic [QueueWidth-1:0]                writer_load_qid,
    input logic [QueueWidth-1:0]                writer_turn,
    input cpl_t [ NumQueues-1:0]                head_record,
    input logic [ NumQueues-1:0][AddrWidth-1:0] cq_addr,
    input logic                                 order_valid,
    input logic [ NumQueues-1:0]                written,
    input logic [ NumQueues-1:0]                failed,
    input logic [ NumQueues-1:0]                reset_clear
);
  localparam int SlotsPerQueue = 4;

  // Outstanding AXI4-Lite requests
  int aw_count;
  int w_count;
  int b_count;
  int ar_count;
  int r_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + int'(awvalid && awready);
      w_count  <= w_count + int'(wvalid && wready);
      b_count  <= b_count + int'(bvalid && bready);
      ar_count <= ar_count + int'(arvalid && arready);
      r_count  <= r_count + int'(rvalid && rready);
    end
  end

  // No ready or valid while reset is low
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(awready || wready || arready || bvalid || rvalid
      || fetch_valid || cpl_ready || wr_req_valid || wr_dat_valid))
  else $error("ready or valid driven in reset");

  // AXI4-Lite responses
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $error("B dropped or changed before bready");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("R dropped or changed before rready");

  a_b_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> (aw_count > b_count) && (w_count > b_count))
  else $error("B without a write");

  a_r_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_count > r_count)
  else $error("R without a read");

  a_slverr_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && (rresp != AxiRespOkay) |-> rdata == '0)
  else $error("SLVERR read with data");

  // Fetch offer
  a_fetch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid && !fetch_ready |=> fetch_valid && $stable(
      fetch_qid
  ) && $stable(
      fetch_addr
  ) && $stable(
      fetch_index
  ))
  else $error("fetch offer dropped or changed");

  a_fetch_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid && fetch_ready |-> inflight[fetch_qid] < 3'(SlotsPerQueue))
  else $error("fetch without a free completion slot");

  // One record per reserved slot
  a_cpl_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> cpl_ready)
  else $error("record refused");

  a_slot_match :
  assert property (@(posedge clk) disable iff (!rst_n) slot_in_valid |-> $onehot(slot_hit))
  else $error("record matches no reserved empty slot");

  // Completion writes
  // A refused request is withdrawn only when its window expires
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> (wr_req_valid && $stable(
      wr_req_addr
  )) || writer_give_up_withdraw)
  else $error("completion request dropped or changed");

  a_dat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_dat_valid && !wr_dat_ready && !writer_give_up_withdraw |=> wr_dat_valid && $stable(
      wr_dat_data
  ))
  else $error("completion beat dropped or changed");

  a_req_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && wr_req_ready |-> wr_req_addr == cq_addr[writer_turn])
  else $error("completion written away from CQ_PROD");

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done |-> order_valid)
  else $error("completion done without a request");

  // Held-response window: a record is given up exactly when the writer has
  // waited WDOG_LIMIT consecutive cycles on its response or on a refused request
  logic give_up;
  logic window_wait;
  logic [WdogWidth:0] wait_run;

  assign give_up = writer_give_up_abort || writer_give_up_withdraw;
  assign window_wait = !give_up && ((wr_axi_pending && !wr_axi_beat)
      || (writer_req_pending && !wr_req_ready && !wr_busy));

  logic [WdogWidth:0] last_limit;
  logic give_up_before;
  logic one_failed;

  assign one_failed = $onehot(failed);

  always_ff @(posedge clk) begin
    last_limit <= (WdogWidth + 1)'(wdog_limit);
    give_up_before <= give_up;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !window_wait || give_up) begin
      wait_run <= '0;
    end else if (wait_run <= (WdogWidth + 1)'(wdog_limit)) begin
      wait_run <= wait_run + 1'b1;
    end
  end

  a_give_up_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && give_up |-> last_limit != '0 && wait_run >= last_limit)
  else $error("completion write given up after %0d waiting cycles", wait_run);

  a_give_up_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_wait && wdog_limit != '0 && wait_run == (WdogWidth + 1)'(wdog_limit - 1'b1)
      |=> give_up)
  else $error("completion write not given up after WDOG_LIMIT waiting cycles");

  a_give_up_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && give_up |-> order_valid && one_failed && written == '0 && !wr_done &&
      !give_up_before)
  else $error("give-up not charged to exactly one queue");

  a_give_up_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_give_up_abort |-> wr_abort && wr_busy && !writer_give_up_withdraw)
  else $error("give-up abort without a request in the client");

  a_give_up_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_give_up_withdraw |-> !wr_req_valid && !wr_busy && !wr_abort && writer_req_pending)
  else $error("withdrawn request offered or in the client");

  a_abort_source :
  assert property (@(posedge clk) disable iff (!rst_n) wr_abort |-> writer_give_up_abort)
  else $error("completion write aborted outside a give-up");

  // Records leave each queue in fetch order
  logic [RingIndexWidth-1:0] fetched[NumQueues][$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NumQueues; q++) fetched[q].delete();
    end else begin
      if (writer_load) begin
        a_load_order :
        assert (fetched[writer_load_qid].size() != 0
            && head_record[writer_load_qid].index == fetched[writer_load_qid][0])
        else $error("record of queue %0d written out of ring order", writer_load_qid);
      end
      for (int q = 0; q < NumQueues; q++) begin
        if (reset_clear[q]) begin
          fetched[q].delete();
        end else if (written[q] && fetched[q].size() != 0) begin
          void'(fetched[q].pop_front());
        end
      end
      if (fetch_valid && fetch_ready) begin
        fetched[fetch_qid].push_back(fetch_index);
      end
    end
  end

  // Queue reset handshake
  for (genvar q = 0; q < NumQueues; q++) begin : g_reset
    a_reset_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        qreset_req[q] && !qreset_done[q] |=> qreset_req[q])
    else $error("queue %0d reset request dropped early", q);
  end

  // Table commit handshake; the table is expected to raise busy in the next cycle
  a_commit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> !commit_busy)
  else $error("commit issued while busy");

  a_commit_busy :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |=> commit_busy)
  else $error("table did not raise busy after a commit");

  logic unused;
  assign unused = ^{wr_dat_data};
endmodule
