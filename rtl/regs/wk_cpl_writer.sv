// Completion writer. Queues whose head record is ready take turns on the
// completion DMA client, one record per request. Each queue has at most one
// record on its way, and the queues of the requests in flight are kept in
// order so that every done pulse is credited to its own queue. A record whose
// write response is held for WDOG_LIMIT cycles, or whose request is refused that
// long because both completion IDs are retired, is given up: the DMA request is
// aborted or withdrawn and the queue is told as for an error response.
module wk_cpl_writer
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [WdogWidth-1:0] wdog_limit,

    input logic [NumQueues-1:0]                ready,
    input logic [NumQueues-1:0][AddrWidth-1:0] cq_addr,
    input cpl_t [NumQueues-1:0]                head_record,

    wk_dma_wr_if.client cpl_wr,

    output logic [NumQueues-1:0] written,
    output logic [NumQueues-1:0] failed,
    output logic [NumQueues-1:0] busy
);
  localparam int CountWidth = $clog2(NumQueues + 1);

  logic req_pending;
  logic dat_pending;
  logic [AddrWidth-1:0] req_addr;
  cpl_t dat_record;
  logic [QueueWidth-1:0] turn;

  logic [NumQueues-1:0] candidates;
  logic load;
  logic [QueueWidth-1:0] load_qid;

  logic order_ready;
  logic order_valid;
  logic [QueueWidth-1:0] order_qid;
  logic [CountWidth-1:0] unused_order_count;

  logic window_wait;
  logic window_expire;
  logic [WdogWidth-1:0] window_count;
  logic give_up_abort;
  logic give_up_withdraw;
  logic give_up;

  assign candidates = ready & ~busy;

  // Round robin from the queue after the last one served
  always_comb begin
    logic [QueueWidth-1:0] candidate;
    load_qid = turn;
    for (int step = NumQueues; step >= 1; step--) begin
      candidate = turn + QueueWidth'(unsigned'(step));
      if (candidates[candidate]) begin
        load_qid = candidate;
      end
    end
  end

  assign load = !req_pending && !dat_pending && (candidates != '0) && order_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_pending <= 1'b0;
      dat_pending <= 1'b0;
      turn <= '0;
    end else if (load) begin
      req_pending <= 1'b1;
      dat_pending <= 1'b1;
      turn <= load_qid;
    end else if (give_up_withdraw) begin
      req_pending <= 1'b0;
      dat_pending <= 1'b0;
    end else begin
      if (cpl_wr.req_valid && cpl_wr.req_ready) begin
        req_pending <= 1'b0;
      end
      if (cpl_wr.dat_valid && cpl_wr.dat_ready) begin
        dat_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      req_addr   <= cq_addr[load_qid];
      dat_record <= head_record[load_qid];
    end
  end

  // One 32-byte beat per record. A refused request is withdrawn when its window
  // expires, so it must not be taken in that cycle.
  assign cpl_wr.req_valid = rst_n && req_pending && !give_up_withdraw;
  assign cpl_wr.req_addr = req_addr;
  assign cpl_wr.req_len = XferLenWidth'(CplBytes);
  assign cpl_wr.dat_valid = rst_n && dat_pending;
  assign cpl_wr.dat_data = AxiDataWidth'(dat_record);
  assign cpl_wr.dat_count = BeatCountWidth'(CplBytes);
  assign cpl_wr.dat_last = 1'b1;
  assign cpl_wr.stop = 1'b0;
  assign cpl_wr.abort = give_up_abort;

  // Held-response window, off at a limit of zero. The writer's own request
  // waiting for the busy client is not counted, because the record ahead of it
  // has a window of its own.
  assign window_wait = (wdog_limit != '0) && !give_up
      && ((cpl_wr.axi_pending && !cpl_wr.axi_beat)
          || (req_pending && !cpl_wr.req_ready && !cpl_wr.busy));
  assign window_expire = window_wait && (window_count >= wdog_limit - 1'b1);
  assign give_up = give_up_abort || give_up_withdraw;

  always_ff @(posedge clk) begin
    if (!rst_n || !window_wait || window_expire) begin
      window_count <= '0;
    end else begin
      window_count <= window_count + 1'b1;
    end
  end

  // The record given up is the oldest in flight in the cycle after the expiry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      give_up_abort <= 1'b0;
      give_up_withdraw <= 1'b0;
    end else begin
      give_up_abort <= window_expire && cpl_wr.busy;
      give_up_withdraw <= window_expire && !cpl_wr.busy;
    end
  end

  // Requests in flight, oldest first
  wk_fifo #(
      .Width(QueueWidth),
      .Depth(NumQueues)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(load),
      .push_ready(order_ready),
      .push_data (load_qid),
      .pop_valid (order_valid),
      .pop_ready (cpl_wr.done || give_up),
      .pop_data  (order_qid),
      .count     (unused_order_count)
  );

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      logic mine;
      mine = order_valid && (order_qid == QueueWidth'(unsigned'(q)));
      written[q] = mine && cpl_wr.done && !cpl_wr.done_error;
      failed[q] = mine && ((cpl_wr.done && cpl_wr.done_error) || give_up);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      for (int q = 0; q < NumQueues; q++) begin
        if (load && (load_qid == QueueWidth'(unsigned'(q)))) begin
          busy[q] <= 1'b1;
        end else if (written[q] || failed[q]) begin
          busy[q] <= 1'b0;
        end
      end
    end
  end
endmodule
