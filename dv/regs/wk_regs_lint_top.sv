// Flat-port shell around the register block for unit lint
module wk_regs_lint_top
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                          awvalid,
    output logic                          awready,
    input  logic [  AxiLiteAddrWidth-1:0] awaddr,
    input  logic [                   2:0] awprot,
    input  logic                          wvalid,
    output logic                          wready,
    input  logic [  AxiLiteDataWidth-1:0] wdata,
    input  logic [AxiLiteDataWidth/8-1:0] wstrb,
    output logic                          bvalid,
    input  logic                          bready,
    output logic [                   1:0] bresp,
    input  logic                          arvalid,
    output logic                          arready,
    input  logic [  AxiLiteAddrWidth-1:0] araddr,
    input  logic [                   2:0] arprot,
    output logic                          rvalid,
    input  logic                          rready,
    output logic [  AxiLiteDataWidth-1:0] rdata,
    output logic [                   1:0] rresp,

    output logic                      fetch_valid,
    input  logic                      fetch_ready,
    input  logic                      fetch_done,
    input  logic [    QueueWidth-1:0] fetch_done_qid,
    output logic [    QueueWidth-1:0] fetch_qid,
    output logic [     AddrWidth-1:0] fetch_addr,
    output logic [RingIndexWidth-1:0] fetch_index,

    input  logic                      cpl_valid,
    output logic                      cpl_ready,
    input  logic [    QueueWidth-1:0] cpl_qid,
    input  logic [RingIndexWidth-1:0] cpl_index,
    input  cpl_t                      cpl_record,

    output cfg_t                 cfg,
    output logic [NumQueues-1:0] qreset_req,
    input  logic [NumQueues-1:0] qreset_done,
    input  logic                 idle,

    output logic                            commit_valid,
    output logic      [TableIndexWidth-1:0] commit_index,
    output logic                            commit_bank,
    output il_entry_t                       commit_entry,
    input  logic                            commit_busy,
    output logic      [TableIndexWidth-1:0] rb_index,
    output logic                            rb_bank,
    input  il_entry_t                       rb_entry,
    input  logic                            rb_ok,
    input  logic                            rb_cf,

    output logic                      wr_req_valid,
    input  logic                      wr_req_ready,
    output logic [     AddrWidth-1:0] wr_req_addr,
    output logic [  XferLenWidth-1:0] wr_req_len,
    output logic                      wr_dat_valid,
    input  logic                      wr_dat_ready,
    output logic [  AxiDataWidth-1:0] wr_dat_data,
    output logic [BeatCountWidth-1:0] wr_dat_count,
    output logic                      wr_dat_last,
    input  logic                      wr_done,
    input  logic                      wr_done_error,
    output logic                      wr_abort,
    output logic                      wr_stop,
    input  logic                      wr_error,
    input  logic                      wr_busy,
    input  logic                      wr_axi_pending,
    input  logic                      wr_axi_beat,
    input  logic                      wr_abandoned_burst,

    input  logic [AbandonWidth-1:0] wr_abandoned,
    output logic [   NumQueues-1:0] irq,

    output logic                       lk_valid,
    output logic [TableIndexWidth-1:0] lk_index,
    output logic                       lk_bank,
    output logic                       unused
);
  wk_axil_if axil ();
  wk_fetch_if fetch ();
  wk_cpl_if cpl ();
  wk_qctl_if qctl ();
  wk_tbl_if tbl ();
  wk_dma_wr_if cpl_wr ();

  assign axil.awvalid = awvalid;
  assign awready = axil.awready;
  assign axil.awaddr = awaddr;
  assign axil.awprot = awprot;
  assign axil.wvalid = wvalid;
  assign wready = axil.wready;
  assign axil.wdata = wdata;
  assign axil.wstrb = wstrb;
  assign bvalid = axil.bvalid;
  assign axil.bready = bready;
  assign bresp = axil.bresp;
  assign axil.arvalid = arvalid;
  assign arready = axil.arready;
  assign axil.araddr = araddr;
  assign axil.arprot = arprot;
  assign rvalid = axil.rvalid;
  assign axil.rready = rready;
  assign rdata = axil.rdata;
  assign rresp = axil.rresp;

  assign fetch_valid = fetch.valid;
  assign fetch.ready = fetch_ready;
  assign fetch.done = fetch_done;
  assign fetch.done_qid = fetch_done_qid;
  assign fetch_qid = fetch.qid;
  assign fetch_addr = fetch.addr;
  assign fetch_index = fetch.index;

  assign cpl.valid = cpl_valid;
  assign cpl_ready = cpl.ready;
  assign cpl.qid = cpl_qid;
  assign cpl.index = cpl_index;
  assign cpl.record = cpl_record;

  assign cfg = qctl.cfg;
  assign qreset_req = qctl.qreset_req;
  assign qctl.qreset_done = qreset_done;
  assign qctl.idle = idle;

  assign commit_valid = tbl.commit_valid;
  assign commit_index = tbl.commit_index;
  assign commit_bank = tbl.commit_bank;
  assign commit_entry = tbl.commit_entry;
  assign tbl.commit_busy = commit_busy;
  assign rb_index = tbl.rb_index;
  assign rb_bank = tbl.rb_bank;
  assign tbl.rb_entry = rb_entry;
  assign tbl.rb_ok = rb_ok;
  assign tbl.rb_cf = rb_cf;
  assign tbl.lk_valid = 1'b0;
  assign tbl.lk_index = '0;
  assign tbl.lk_bank = 1'b0;
  assign tbl.lk_done = 1'b0;
  assign tbl.lk_entry = '0;
  assign tbl.lk_ok = 1'b0;
  assign tbl.lk_cf = 1'b0;
  assign lk_valid = tbl.lk_valid;
  assign lk_index = tbl.lk_index;
  assign lk_bank = tbl.lk_bank;

  assign wr_req_valid = cpl_wr.req_valid;
  assign cpl_wr.req_ready = wr_req_ready;
  assign wr_req_addr = cpl_wr.req_addr;
  assign wr_req_len = cpl_wr.req_len;
  assign wr_dat_valid = cpl_wr.dat_valid;
  assign cpl_wr.dat_ready = wr_dat_ready;
  assign wr_dat_data = cpl_wr.dat_data;
  assign wr_dat_count = cpl_wr.dat_count;
  assign wr_dat_last = cpl_wr.dat_last;
  assign cpl_wr.done = wr_done;
  assign cpl_wr.done_error = wr_done_error;
  assign wr_abort = cpl_wr.abort;
  assign wr_stop = cpl_wr.stop;
  assign cpl_wr.error = wr_error;
  assign cpl_wr.busy = wr_busy;
  assign cpl_wr.axi_pending = wr_axi_pending;
  assign cpl_wr.axi_beat = wr_axi_beat;
  assign cpl_wr.abandoned = wr_abandoned_burst;
  assign unused = ^{tbl.lk_done, tbl.lk_entry, tbl.lk_ok, tbl.lk_cf}
      ^ ^{cpl_wr.busy, cpl_wr.axi_pending, cpl_wr.axi_beat, cpl_wr.error, cpl_wr.abandoned};

  wk_regs_queues u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .axil        (axil.slave),
      .fetch       (fetch.regs),
      .cpl         (cpl.regs),
      .qctl        (qctl.regs),
      .tbl         (tbl.regs),
      .cpl_wr      (cpl_wr.client),
      .wr_abandoned(wr_abandoned),
      .irq         (irq)
  );
endmodule
