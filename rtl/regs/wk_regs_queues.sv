// Register block and queues. The AXI4-Lite slave feeds the global page and
// one page per queue, the arbiter offers the next descriptor to the
// scheduler, and finished records wait in per-queue slots until the writer
// puts them on their completion ring in ring order. Register reads take two
// registered stages: the page muxes first, then the page select.
module wk_regs_queues
  import wk_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n,

    wk_axil_if.slave    axil,
    wk_fetch_if.regs    fetch,
    wk_cpl_if.regs      cpl,
    wk_qctl_if.regs     qctl,
    wk_tbl_if.regs      tbl,
    wk_dma_wr_if.client cpl_wr,

    input logic [AbandonWidth-1:0] wr_abandoned,

    output logic [NumQueues-1:0] irq
);
  localparam int SlotsPerQueue = 4;
  localparam int SlotCountWidth = $clog2(SlotsPerQueue + 1);
  localparam int NumPages = NumQueues + 1;
  localparam int PageWidth = $clog2(NumPages);
  localparam logic [7:0] LastGlobal = RegWrDrain[7:0];
  localparam logic [7:0] LastQueue = QrIntMask;
  localparam logic [7:0] LastPage = 8'(unsigned'(NumQueues));

  // Register access
  logic wr_valid;
  logic [AxiLiteAddrWidth-1:0] wr_addr;
  logic [AxiLiteDataWidth-1:0] wr_data;
  logic [AxiLiteDataWidth-1:0] wr_mask;
  logic wr_mapped;
  logic rd_sample;
  logic [AxiLiteAddrWidth-1:0] rd_addr;
  logic rd_hold;
  logic [AxiLiteDataWidth-1:0] rd_data;
  logic rd_mapped;
  logic [NumPages-1:0] wr_page_sel;
  logic [NumPages-1:0][AxiLiteDataWidth-1:0] page_data;
  logic [NumPages-1:0][AxiLiteDataWidth-1:0] page_data_q;
  logic [PageWidth-1:0] rd_page_q;
  logic rd_mapped_q;

  // Queue state
  logic global_idle;
  logic [NumQueues-1:0] eligible;
  logic [NumQueues-1:0] strict;
  logic [NumQueues-1:0][7:0] weight;
  logic [NumQueues-1:0][AddrWidth-1:0] desc_addr;
  logic [NumQueues-1:0][RingIndexWidth-1:0] dq_head;
  logic [NumQueues-1:0] pop;
  logic [NumQueues-1:0] offer_pending;
  logic [NumQueues-1:0] cq_ready;
  logic [NumQueues-1:0][AddrWidth-1:0] cq_addr;
  logic [NumQueues-1:0] reset_clear;

  // Slots and writer
  logic [NumQueues-1:0][SlotCountWidth-1:0] inflight;
  logic [NumQueues-1:0] head_full;
  cpl_t [NumQueues-1:0] head_record;
  logic [NumQueues-1:0] arriving;
  logic [NumQueues-1:0] written;
  logic [NumQueues-1:0] failed;
  logic [NumQueues-1:0] write_busy;

  function automatic logic mapped(input logic [AxiLiteAddrWidth-1:0] addr);
    logic [7:0] page;
    logic [7:0] offset;
    page   = addr[15:8];
    offset = addr[7:0];
    if (page == 8'd0) begin
      return offset <= LastGlobal;
    end
    return (page <= LastPage) && (offset <= LastQueue);
  endfunction

  wk_axil_slave u_axil_slave (
      .clk      (clk),
      .rst_n    (rst_n),
      .axil     (axil),
      .wr_valid (wr_valid),
      .wr_addr  (wr_addr),
      .wr_data  (wr_data),
      .wr_mask  (wr_mask),
      .wr_mapped(wr_mapped),
      .rd_sample(rd_sample),
      .rd_addr  (rd_addr),
      .rd_hold  (rd_hold),
      .rd_data  (rd_data),
      .rd_mapped(rd_mapped)
  );

  // Page decode
  assign wr_mapped = mapped(wr_addr);
  always_comb begin
    for (int page = 0; page < NumPages; page++) begin
      wr_page_sel[page] = wr_valid && wr_mapped && (wr_addr[15:8] == 8'(unsigned'(page)));
    end
  end

  // Read stage one: every page muxes its own registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_mapped_q <= 1'b0;
      rd_page_q   <= '0;
    end else if (rd_sample) begin
      rd_mapped_q <= mapped(rd_addr);
      rd_page_q   <= PageWidth'(rd_addr[15:8]);
    end
  end

  always_ff @(posedge clk) begin
    if (rd_sample) begin
      page_data_q <= page_data;
    end
  end

  // Read stage two: page select, registered in the slave. Pages past the last read 0.
  logic [2**PageWidth-1:0][AxiLiteDataWidth-1:0] page_pad;
  assign page_pad = $bits(page_pad)'(page_data_q);
  assign rd_data = page_pad[rd_page_q];
  assign rd_mapped = rd_mapped_q;

  assign global_idle = qctl.idle && (inflight == '0);

  wk_regs_global #(
      .NumSiso(NumSiso)
  ) u_global (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_sel      (wr_page_sel[0]),
      .wr_offset   (wr_addr[7:0]),
      .wr_data     (wr_data),
      .wr_mask     (wr_mask),
      .rd_offset   (rd_addr[7:0]),
      .rd_data     (page_data[0]),
      .rd_hold     (rd_hold),
      .idle        (global_idle),
      .wr_abandoned(wr_abandoned),
      .cfg         (qctl.cfg),
      .tbl         (tbl)
  );

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    wk_queue_state #(
        .SlotCountWidth(SlotCountWidth),
        .SlotsPerQueue (SlotsPerQueue)
    ) u_queue (
        .clk            (clk),
        .rst_n          (rst_n),
        .wr_sel         (wr_page_sel[q+1]),
        .wr_offset      (wr_addr[7:0]),
        .wr_data        (wr_data),
        .wr_mask        (wr_mask),
        .rd_offset      (rd_addr[7:0]),
        .rd_data        (page_data[q+1]),
        .global_enable  (qctl.cfg.enable),
        .fetch_pop      (pop[q]),
        .desc_done      (fetch.done && (fetch.done_qid == QueueWidth'(unsigned'(q)))),
        .offer_pending  (offer_pending[q]),
        .inflight       (inflight[q]),
        .eligible       (eligible[q]),
        .strict         (strict[q]),
        .weight         (weight[q]),
        .desc_addr      (desc_addr[q]),
        .dq_head        (dq_head[q]),
        .record_written (written[q]),
        .record_error   (failed[q]),
        .write_busy     (write_busy[q]),
        .record_arriving(arriving[q]),
        .cq_ready       (cq_ready[q]),
        .cq_addr        (cq_addr[q]),
        .qreset_req     (qctl.qreset_req[q]),
        .qreset_done    (qctl.qreset_done[q]),
        .reset_clear    (reset_clear[q]),
        .irq            (irq[q])
    );
  end

  wk_queue_arb u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .eligible     (eligible),
      .strict       (strict),
      .weight       (weight),
      .desc_addr    (desc_addr),
      .dq_head      (dq_head),
      .fetch        (fetch),
      .pop          (pop),
      .offer_pending(offer_pending)
  );

  wk_cpl_slots #(
      .SlotsPerQueue (SlotsPerQueue),
      .SlotCountWidth(SlotCountWidth)
  ) u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .reserve_valid(fetch.valid && fetch.ready),
      .reserve_qid  (fetch.qid),
      .reserve_index(fetch.index),
      .cpl          (cpl),
      .retire       (written),
      .drop         (reset_clear),
      .inflight     (inflight),
      .head_full    (head_full),
      .head_record  (head_record),
      .arriving     (arriving)
  );

  wk_cpl_writer u_writer (
      .clk        (clk),
      .rst_n      (rst_n),
      .wdog_limit (qctl.cfg.wdog_limit),
      .ready      (head_full & cq_ready),
      .cq_addr    (cq_addr),
      .head_record(head_record),
      .cpl_wr     (cpl_wr),
      .written    (written),
      .failed     (failed),
      .busy       (write_busy)
  );
endmodule
