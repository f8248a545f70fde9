// Completion writer. Queues whose head record is ready take turns on the
// completion DMA client, one record per request. Each queue has at most one
// record on its way, and the queues of the requests in flight are kept in
// order so that every done pulse is credited to its own queue.
module wk_cpl_writer
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

  // One 32-byte beat per record
  assign cpl_wr.req_valid = rst_n && req_pending;
  assign cpl_wr.req_addr = req_addr;
  assign cpl_wr.req_len = XferLenWidth'(CplBytes);
  assign cpl_wr.dat_valid = rst_n && dat_pending;
  assign cpl_wr.dat_data = AxiDataWidth'(dat_record);
  assign cpl_wr.dat_count = BeatCountWidth'(CplBytes);
  assign cpl_wr.dat_last = 1'b1;
  assign cpl_wr.abort = 1'b0;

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
      .pop_ready (cpl_wr.done),
      .pop_data  (order_qid),
      .count     (unused_order_count)
  );

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      logic mine;
      mine = cpl_wr.done && order_valid && (order_qid == QueueWidth'(unsigned'(q)));
      written[q] = mine && !cpl_wr.done_error;
      failed[q] = mine && cpl_wr.done_error;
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
