// Register block against its copy with row M03 applied, both driven by the same inputs
module wk_regs_queues_miter
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite master
    input logic                          awvalid,
    input logic [  AxiLiteAddrWidth-1:0] awaddr,
    input logic [                   2:0] awprot,
    input logic                          wvalid,
    input logic [  AxiLiteDataWidth-1:0] wdata,
    input logic [AxiLiteDataWidth/8-1:0] wstrb,
    input logic                          bready,
    input logic                          arvalid,
    input logic [  AxiLiteAddrWidth-1:0] araddr,
    input logic [                   2:0] arprot,
    input logic                          rready,

    // Scheduler, table and completion DMA
    input logic                      fetch_ready,
    input logic                      fetch_done,
    input logic [    QueueWidth-1:0] fetch_done_qid,
    input logic                      cpl_valid,
    input logic [    QueueWidth-1:0] cpl_qid,
    input logic [RingIndexWidth-1:0] cpl_index,
    input cpl_t                      cpl_record,
    input logic [     NumQueues-1:0] qreset_done,
    input logic                      idle,
    input logic                      tbl_commit_busy,
    input il_entry_t                 tbl_rb_entry,
    input logic                      tbl_rb_ok,
    input logic                      tbl_rb_cf,
    input logic                      wr_req_ready,
    input logic                      wr_dat_ready,
    input logic                      wr_done,
    input logic                      wr_done_error,
    input logic                      wr_busy,
    input logic                      wr_axi_pending,
    input logic                      wr_axi_beat,
    input logic                      wr_abandoned_pulse,
    input logic [  AbandonWidth-1:0] wr_abandoned
);
  wk_axil_if axil_gold ();
  wk_axil_if axil_mutant ();
  wk_fetch_if fetch_gold ();
  wk_fetch_if fetch_mutant ();
  wk_cpl_if cpl_gold ();
  wk_cpl_if cpl_mutant ();
  wk_qctl_if qctl_gold ();
  wk_qctl_if qctl_mutant ();
  wk_tbl_if tbl_gold ();
  wk_tbl_if tbl_mutant ();
  wk_dma_wr_if wr_gold ();
  wk_dma_wr_if wr_mutant ();

  typedef struct packed {
    logic awready;
    logic wready;
    logic bvalid;
    logic [1:0] bresp;
    logic arready;
    logic rvalid;
    logic [AxiLiteDataWidth-1:0] rdata;
    logic [1:0] rresp;
    logic fetch_valid;
    logic [QueueWidth-1:0] fetch_qid;
    logic [AddrWidth-1:0] fetch_addr;
    logic [RingIndexWidth-1:0] fetch_index;
    logic cpl_ready;
    cfg_t cfg;
    logic [NumQueues-1:0] qreset_req;
    logic commit_valid;
    logic commit_bank;
    logic [TableIndexWidth-1:0] commit_index;
    il_entry_t commit_entry;
    logic [TableIndexWidth-1:0] rb_index;
    logic rb_bank;
    logic req_valid;
    logic [AddrWidth-1:0] req_addr;
    logic [XferLenWidth-1:0] req_len;
    logic dat_valid;
    logic [AxiDataWidth-1:0] dat_data;
    logic [BeatCountWidth-1:0] dat_count;
    logic dat_last;
    logic abort;
    logic [NumQueues-1:0] irq;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  wk_regs_queues u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .axil        (axil_gold.slave),
      .fetch       (fetch_gold.regs),
      .cpl         (cpl_gold.regs),
      .qctl        (qctl_gold.regs),
      .tbl         (tbl_gold.regs),
      .cpl_wr      (wr_gold.client),
      .wr_abandoned(wr_abandoned),
      .irq         (gold.irq)
  );

  wk_regs_queues_mutant u_mutant (
      .clk         (clk),
      .rst_n       (rst_n),
      .axil        (axil_mutant.slave),
      .fetch       (fetch_mutant.regs),
      .cpl         (cpl_mutant.regs),
      .qctl        (qctl_mutant.regs),
      .tbl         (tbl_mutant.regs),
      .cpl_wr      (wr_mutant.client),
      .wr_abandoned(wr_abandoned),
      .irq         (mutant.irq)
  );

  // Shared inputs
  assign axil_gold.awvalid = awvalid;
  assign axil_gold.awaddr = awaddr;
  assign axil_gold.awprot = awprot;
  assign axil_gold.wvalid = wvalid;
  assign axil_gold.wdata = wdata;
  assign axil_gold.wstrb = wstrb;
  assign axil_gold.bready = bready;
  assign axil_gold.arvalid = arvalid;
  assign axil_gold.araddr = araddr;
  assign axil_gold.arprot = arprot;
  assign axil_gold.rready = rready;
  assign fetch_gold.ready = fetch_ready;
  assign fetch_gold.done = fetch_done;
  assign fetch_gold.done_qid = fetch_done_qid;
  assign cpl_gold.valid = cpl_valid;
  assign cpl_gold.qid = cpl_qid;
  assign cpl_gold.index = cpl_index;
  assign cpl_gold.record = cpl_record;
  assign qctl_gold.qreset_done = qreset_done;
  assign qctl_gold.idle = idle;
  assign tbl_gold.commit_busy = tbl_commit_busy;
  assign tbl_gold.rb_entry = tbl_rb_entry;
  assign tbl_gold.rb_ok = tbl_rb_ok;
  assign tbl_gold.rb_cf = tbl_rb_cf;
  assign wr_gold.req_ready = wr_req_ready;
  assign wr_gold.dat_ready = wr_dat_ready;
  assign wr_gold.done = wr_done;
  assign wr_gold.done_error = wr_done_error;
  assign wr_gold.busy = wr_busy;
  assign wr_gold.axi_pending = wr_axi_pending;
  assign wr_gold.axi_beat = wr_axi_beat;
  assign wr_gold.abandoned = wr_abandoned_pulse;

  assign axil_mutant.awvalid = awvalid;
  assign axil_mutant.awaddr = awaddr;
  assign axil_mutant.awprot = awprot;
  assign axil_mutant.wvalid = wvalid;
  assign axil_mutant.wdata = wdata;
  assign axil_mutant.wstrb = wstrb;
  assign axil_mutant.bready = bready;
  assign axil_mutant.arvalid = arvalid;
  assign axil_mutant.araddr = araddr;
  assign axil_mutant.arprot = arprot;
  assign axil_mutant.rready = rready;
  assign fetch_mutant.ready = fetch_ready;
  assign fetch_mutant.done = fetch_done;
  assign fetch_mutant.done_qid = fetch_done_qid;
  assign cpl_mutant.valid = cpl_valid;
  assign cpl_mutant.qid = cpl_qid;
  assign cpl_mutant.index = cpl_index;
  assign cpl_mutant.record = cpl_record;
  assign qctl_mutant.qreset_done = qreset_done;
  assign qctl_mutant.idle = idle;
  assign tbl_mutant.commit_busy = tbl_commit_busy;
  assign tbl_mutant.rb_entry = tbl_rb_entry;
  assign tbl_mutant.rb_ok = tbl_rb_ok;
  assign tbl_mutant.rb_cf = tbl_rb_cf;
  assign wr_mutant.req_ready = wr_req_ready;
  assign wr_mutant.dat_ready = wr_dat_ready;
  assign wr_mutant.done = wr_done;
  assign wr_mutant.done_error = wr_done_error;
  assign wr_mutant.busy = wr_busy;
  assign wr_mutant.axi_pending = wr_axi_pending;
  assign wr_mutant.axi_beat = wr_axi_beat;
  assign wr_mutant.abandoned = wr_abandoned_pulse;

  // Outputs on the interfaces
  assign gold.awready = axil_gold.awready;
  assign gold.wready = axil_gold.wready;
  assign gold.bvalid = axil_gold.bvalid;
  assign gold.bresp = axil_gold.bresp;
  assign gold.arready = axil_gold.arready;
  assign gold.rvalid = axil_gold.rvalid;
  assign gold.rdata = axil_gold.rdata;
  assign gold.rresp = axil_gold.rresp;
  assign gold.fetch_valid = fetch_gold.valid;
  assign gold.fetch_qid = fetch_gold.qid;
  assign gold.fetch_addr = fetch_gold.addr;
  assign gold.fetch_index = fetch_gold.index;
  assign gold.cpl_ready = cpl_gold.ready;
  assign gold.cfg = qctl_gold.cfg;
  assign gold.qreset_req = qctl_gold.qreset_req;
  assign gold.commit_valid = tbl_gold.commit_valid;
  assign gold.commit_bank = tbl_gold.commit_bank;
  assign gold.commit_index = tbl_gold.commit_index;
  assign gold.commit_entry = tbl_gold.commit_entry;
  assign gold.rb_index = tbl_gold.rb_index;
  assign gold.rb_bank = tbl_gold.rb_bank;
  assign gold.req_valid = wr_gold.req_valid;
  assign gold.req_addr = wr_gold.req_addr;
  assign gold.req_len = wr_gold.req_len;
  assign gold.dat_valid = wr_gold.dat_valid;
  assign gold.dat_data = wr_gold.dat_data;
  assign gold.dat_count = wr_gold.dat_count;
  assign gold.dat_last = wr_gold.dat_last;
  assign gold.abort = wr_gold.abort;

  assign mutant.awready = axil_mutant.awready;
  assign mutant.wready = axil_mutant.wready;
  assign mutant.bvalid = axil_mutant.bvalid;
  assign mutant.bresp = axil_mutant.bresp;
  assign mutant.arready = axil_mutant.arready;
  assign mutant.rvalid = axil_mutant.rvalid;
  assign mutant.rdata = axil_mutant.rdata;
  assign mutant.rresp = axil_mutant.rresp;
  assign mutant.fetch_valid = fetch_mutant.valid;
  assign mutant.fetch_qid = fetch_mutant.qid;
  assign mutant.fetch_addr = fetch_mutant.addr;
  assign mutant.fetch_index = fetch_mutant.index;
  assign mutant.cpl_ready = cpl_mutant.ready;
  assign mutant.cfg = qctl_mutant.cfg;
  assign mutant.qreset_req = qctl_mutant.qreset_req;
  assign mutant.commit_valid = tbl_mutant.commit_valid;
  assign mutant.commit_bank = tbl_mutant.commit_bank;
  assign mutant.commit_index = tbl_mutant.commit_index;
  assign mutant.commit_entry = tbl_mutant.commit_entry;
  assign mutant.rb_index = tbl_mutant.rb_index;
  assign mutant.rb_bank = tbl_mutant.rb_bank;
  assign mutant.req_valid = wr_mutant.req_valid;
  assign mutant.req_addr = wr_mutant.req_addr;
  assign mutant.req_len = wr_mutant.req_len;
  assign mutant.dat_valid = wr_mutant.dat_valid;
  assign mutant.dat_data = wr_mutant.dat_data;
  assign mutant.dat_count = wr_mutant.dat_count;
  assign mutant.dat_last = wr_mutant.dat_last;
  assign mutant.abort = wr_mutant.abort;

  // Slave registers
  logic same_slave;

  assign same_slave = (u_gold.u_axil_slave.up == u_mutant.u_axil_slave.up) &&
      (u_gold.u_axil_slave.aw_full == u_mutant.u_axil_slave.aw_full) &&
      (u_gold.u_axil_slave.aw_addr == u_mutant.u_axil_slave.aw_addr) &&
      (u_gold.u_axil_slave.w_full == u_mutant.u_axil_slave.w_full) &&
      (u_gold.u_axil_slave.w_data == u_mutant.u_axil_slave.w_data) &&
      (u_gold.u_axil_slave.w_strb == u_mutant.u_axil_slave.w_strb) &&
      (u_gold.u_axil_slave.b_full == u_mutant.u_axil_slave.b_full) &&
      (u_gold.u_axil_slave.b_resp == u_mutant.u_axil_slave.b_resp) &&
      (u_gold.u_axil_slave.ar_full == u_mutant.u_axil_slave.ar_full) &&
      (u_gold.u_axil_slave.ar_addr == u_mutant.u_axil_slave.ar_addr) &&
      (u_gold.u_axil_slave.rd_stage == u_mutant.u_axil_slave.rd_stage) &&
      (u_gold.u_axil_slave.r_full == u_mutant.u_axil_slave.r_full) &&
      (u_gold.u_axil_slave.r_data == u_mutant.u_axil_slave.r_data) &&
      (u_gold.u_axil_slave.r_resp == u_mutant.u_axil_slave.r_resp);

  // Read stage one, apart from the page register
  logic same_read;

  assign same_read = (u_gold.rd_mapped_q == u_mutant.rd_mapped_q) &&
      (u_gold.page_data_q == u_mutant.page_data_q);

  // Global page
  logic same_global;

  assign same_global = (u_gold.u_global.enable == u_mutant.u_global.enable) &&
      (u_gold.u_global.wdog_limit == u_mutant.u_global.wdog_limit) &&
      (u_gold.u_global.sb_base_lo == u_mutant.u_global.sb_base_lo) &&
      (u_gold.u_global.sb_base_hi == u_mutant.u_global.sb_base_hi) &&
      (u_gold.u_global.sb_stride == u_mutant.u_global.sb_stride) &&
      (u_gold.u_global.tbl_index == u_mutant.u_global.tbl_index) &&
      (u_gold.u_global.tbl_bank == u_mutant.u_global.tbl_bank) &&
      (u_gold.u_global.staged == u_mutant.u_global.staged) &&
      (u_gold.u_global.drain_count == u_mutant.u_global.drain_count) &&
      (u_gold.u_global.cfg == u_mutant.u_global.cfg) &&
      (u_gold.u_global.commit_state == u_mutant.u_global.commit_state) &&
      (u_gold.u_global.commit_index == u_mutant.u_global.commit_index) &&
      (u_gold.u_global.commit_bank == u_mutant.u_global.commit_bank) &&
      (u_gold.u_global.commit_entry == u_mutant.u_global.commit_entry) &&
      (u_gold.u_global.last_ok == u_mutant.u_global.last_ok) &&
      (u_gold.u_global.last_cf == u_mutant.u_global.last_cf) &&
      (u_gold.u_global.readback_stale == u_mutant.u_global.readback_stale);

  // Queue pages
  logic [NumQueues-1:0] same_queue;

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    assign same_queue[q] =
        (u_gold.g_queue[q].u_queue.dq_base_lo == u_mutant.g_queue[q].u_queue.dq_base_lo) &&
        (u_gold.g_queue[q].u_queue.dq_base_hi == u_mutant.g_queue[q].u_queue.dq_base_hi) &&
        (u_gold.g_queue[q].u_queue.dq_size == u_mutant.g_queue[q].u_queue.dq_size) &&
        (u_gold.g_queue[q].u_queue.dq_head == u_mutant.g_queue[q].u_queue.dq_head) &&
        (u_gold.g_queue[q].u_queue.dq_consumed == u_mutant.g_queue[q].u_queue.dq_consumed) &&
        (u_gold.g_queue[q].u_queue.dq_tail == u_mutant.g_queue[q].u_queue.dq_tail) &&
        (u_gold.g_queue[q].u_queue.cq_base_lo == u_mutant.g_queue[q].u_queue.cq_base_lo) &&
        (u_gold.g_queue[q].u_queue.cq_base_hi == u_mutant.g_queue[q].u_queue.cq_base_hi) &&
        (u_gold.g_queue[q].u_queue.cq_size == u_mutant.g_queue[q].u_queue.cq_size) &&
        (u_gold.g_queue[q].u_queue.cq_prod == u_mutant.g_queue[q].u_queue.cq_prod) &&
        (u_gold.g_queue[q].u_queue.cq_cons == u_mutant.g_queue[q].u_queue.cq_cons) &&
        (u_gold.g_queue[q].u_queue.prio_strict == u_mutant.g_queue[q].u_queue.prio_strict) &&
        (u_gold.g_queue[q].u_queue.prio_weight == u_mutant.g_queue[q].u_queue.prio_weight) &&
        (u_gold.g_queue[q].u_queue.coal_count == u_mutant.g_queue[q].u_queue.coal_count) &&
        (u_gold.g_queue[q].u_queue.coal_timer == u_mutant.g_queue[q].u_queue.coal_timer) &&
        (u_gold.g_queue[q].u_queue.enable == u_mutant.g_queue[q].u_queue.enable) &&
        (u_gold.g_queue[q].u_queue.error == u_mutant.g_queue[q].u_queue.error) &&
        (u_gold.g_queue[q].u_queue.reset_busy == u_mutant.g_queue[q].u_queue.reset_busy) &&
        (u_gold.g_queue[q].u_queue.reset_acked == u_mutant.g_queue[q].u_queue.reset_acked) &&
        (u_gold.g_queue[q].u_queue.qreset_req == u_mutant.g_queue[q].u_queue.qreset_req) &&
        (u_gold.g_queue[q].u_queue.reset_done == u_mutant.g_queue[q].u_queue.reset_done) &&
        (u_gold.g_queue[q].u_queue.int_cause == u_mutant.g_queue[q].u_queue.int_cause) &&
        (u_gold.g_queue[q].u_queue.int_mask == u_mutant.g_queue[q].u_queue.int_mask) &&
        (u_gold.g_queue[q].u_queue.irq == u_mutant.g_queue[q].u_queue.irq) &&
        (u_gold.g_queue[q].u_queue.u_irq_coal.count ==
         u_mutant.g_queue[q].u_queue.u_irq_coal.count) &&
        (u_gold.g_queue[q].u_queue.u_irq_coal.timer ==
         u_mutant.g_queue[q].u_queue.u_irq_coal.timer) &&
        (u_gold.g_queue[q].u_queue.u_irq_coal.running ==
         u_mutant.g_queue[q].u_queue.u_irq_coal.running);
  end

  // Arbiter, slots and writer
  logic same_arb;
  logic same_slots;
  logic same_writer;

  assign same_arb = (u_gold.u_arb.offer_valid == u_mutant.u_arb.offer_valid) &&
      (u_gold.u_arb.offer_qid == u_mutant.u_arb.offer_qid) &&
      (u_gold.u_arb.offer_addr == u_mutant.u_arb.offer_addr) &&
      (u_gold.u_arb.offer_index == u_mutant.u_arb.offer_index) &&
      (u_gold.u_arb.turn_owner == u_mutant.u_arb.turn_owner) &&
      (u_gold.u_arb.turn_used == u_mutant.u_arb.turn_used);

  assign same_slots = (u_gold.u_slots.in_valid == u_mutant.u_slots.in_valid) &&
      (u_gold.u_slots.in_qid == u_mutant.u_slots.in_qid) &&
      (u_gold.u_slots.in_index == u_mutant.u_slots.in_index) &&
      (u_gold.u_slots.in_result == u_mutant.u_slots.in_result) &&
      (u_gold.u_slots.reserved == u_mutant.u_slots.reserved) &&
      (u_gold.u_slots.full == u_mutant.u_slots.full) &&
      (u_gold.u_slots.slot_index == u_mutant.u_slots.slot_index) &&
      (u_gold.u_slots.slot_result == u_mutant.u_slots.slot_result) &&
      (u_gold.u_slots.alloc_ptr == u_mutant.u_slots.alloc_ptr) &&
      (u_gold.u_slots.retire_ptr == u_mutant.u_slots.retire_ptr) &&
      (u_gold.u_slots.inflight == u_mutant.u_slots.inflight);

  assign same_writer = (u_gold.u_writer.req_pending == u_mutant.u_writer.req_pending) &&
      (u_gold.u_writer.dat_pending == u_mutant.u_writer.dat_pending) &&
      (u_gold.u_writer.turn == u_mutant.u_writer.turn) &&
      (u_gold.u_writer.req_addr == u_mutant.u_writer.req_addr) &&
      (u_gold.u_writer.dat_record == u_mutant.u_writer.dat_record) &&
      (u_gold.u_writer.window_count == u_mutant.u_writer.window_count) &&
      (u_gold.u_writer.give_up_abort == u_mutant.u_writer.give_up_abort) &&
      (u_gold.u_writer.give_up_withdraw == u_mutant.u_writer.give_up_withdraw) &&
      (u_gold.u_writer.busy == u_mutant.u_writer.busy) &&
      (u_gold.u_writer.u_order.wr_ptr == u_mutant.u_writer.u_order.wr_ptr) &&
      (u_gold.u_writer.u_order.rd_ptr == u_mutant.u_writer.u_order.rd_ptr) &&
      (u_gold.u_writer.u_order.count == u_mutant.u_writer.u_order.count) &&
      (u_gold.u_writer.u_order.store[0] == u_mutant.u_writer.u_order.store[0]) &&
      (u_gold.u_writer.u_order.store[1] == u_mutant.u_writer.u_order.store[1]) &&
      (u_gold.u_writer.u_order.store[2] == u_mutant.u_writer.u_order.store[2]) &&
      (u_gold.u_writer.u_order.store[3] == u_mutant.u_writer.u_order.store[3]);

  logic same_state;

  assign same_state = same_slave && same_read && same_global && (same_queue == '1) && same_arb &&
      same_slots && same_writer;

  // A read has been sampled since reset. From then on both page registers hold the page of
  // the last read sampled.
  logic read_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seen <= 1'b0;
    end else if (u_gold.rd_sample) begin
      read_seen <= 1'b1;
    end
  end

  // Both copies power up alike, the page register included, and start in reset. Equal
  // power-up state is the premise of the comparison, so the fault shows only through its reset.
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n && same_state && u_gold.rd_page_q == u_mutant.rd_page_q);
    end else begin
      assert (same_state);
      assert (gold == mutant);
      if (read_seen) begin
        assert (u_gold.rd_page_q == u_mutant.rd_page_q);
      end else begin
        assert (!u_gold.u_axil_slave.rd_stage);
      end
    end
  end

  // The fault's case: the page registers differ out of reset, and a read is sampled then
  always_comb begin
    if (!init && rst_n) begin
      cover (u_gold.rd_page_q != u_mutant.rd_page_q);
      cover (u_gold.rd_page_q != u_mutant.rd_page_q && u_gold.rd_sample);
    end
  end
endmodule
