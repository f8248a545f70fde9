// Turbo encoder and decoder subsystem, flat ports
module wk_fec
  import wk_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic                          s_axil_awvalid,
    output logic                          s_axil_awready,
    input  logic [  AxiLiteAddrWidth-1:0] s_axil_awaddr,
    input  logic [                   2:0] s_axil_awprot,
    input  logic                          s_axil_wvalid,
    output logic                          s_axil_wready,
    input  logic [  AxiLiteDataWidth-1:0] s_axil_wdata,
    input  logic [AxiLiteDataWidth/8-1:0] s_axil_wstrb,
    output logic                          s_axil_bvalid,
    input  logic                          s_axil_bready,
    output logic [                   1:0] s_axil_bresp,
    input  logic                          s_axil_arvalid,
    output logic                          s_axil_arready,
    input  logic [  AxiLiteAddrWidth-1:0] s_axil_araddr,
    input  logic [                   2:0] s_axil_arprot,
    output logic                          s_axil_rvalid,
    input  logic                          s_axil_rready,
    output logic [  AxiLiteDataWidth-1:0] s_axil_rdata,
    output logic [                   1:0] s_axil_rresp,

    // Memory port
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AxiIdWidth-1:0] m_axi_awid,
    output logic [   AddrWidth-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [AxiDataWidth-1:0] m_axi_wdata,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [  AxiIdWidth-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output logic [  AxiIdWidth-1:0] m_axi_arid,
    output logic [   AddrWidth-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic                    m_axi_arlock,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic [  AxiIdWidth-1:0] m_axi_rid,
    input  logic [AxiDataWidth-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,

    // One level interrupt per queue
    output logic [NumQueues-1:0] irq
);

  wk_axil_if axil ();
  wk_axi_if axi ();

  wk_fetch_if fetch ();
  wk_cpl_if cpl ();
  wk_qctl_if qctl ();
  wk_tbl_if tbl ();
  wk_load_if load ();
  wk_dec_if dec ();
  wk_wb_if wb ();
  wk_enc_if enc ();

  wk_dma_rd_if rd_desc ();
  wk_dma_rd_if rd_record ();
  wk_dma_rd_if rd_llr ();
  wk_dma_rd_if rd_payload ();
  wk_dma_wr_if wr_cpl ();
  wk_dma_wr_if wr_output ();
  wk_dma_wr_if wr_record ();
  wk_dma_wr_if wr_encoded ();
  wk_dma_wr_if wr_soft ();

  wk_llr_wr_if #(.NumSiso(NumSiso)) llr_wr ();
  wk_siso_ctl_if siso_ctl ();
  wk_siso_mem_if #(.NumSiso(NumSiso)) siso_mem ();
  wk_mem_ctl_if #(.NumSiso(NumSiso)) mem_ctl ();
  wk_route_if #(.NumSiso(NumSiso)) route ();
  wk_llr_rb_if #(.NumSiso(NumSiso)) llr_rb ();
  wk_sb_if sb ();

  logic [AbandonWidth-1:0] wr_abandoned;

  // Register port. Every handshake output is gated with the reset so that nothing is offered or
  // accepted in the cycle in which the reset is first sampled, before the registers have cleared.
  assign axil.awvalid = s_axil_awvalid;
  assign s_axil_awready = axil.awready & rst_n;
  assign axil.awaddr = s_axil_awaddr;
  assign axil.awprot = s_axil_awprot;
  assign axil.wvalid = s_axil_wvalid;
  assign s_axil_wready = axil.wready & rst_n;
  assign axil.wdata = s_axil_wdata;
  assign axil.wstrb = s_axil_wstrb;
  assign s_axil_bvalid = axil.bvalid & rst_n;
  assign axil.bready = s_axil_bready;
  assign s_axil_bresp = axil.bresp;
  assign axil.arvalid = s_axil_arvalid;
  assign s_axil_arready = axil.arready & rst_n;
  assign axil.araddr = s_axil_araddr;
  assign axil.arprot = s_axil_arprot;
  assign s_axil_rvalid = axil.rvalid & rst_n;
  assign axil.rready = s_axil_rready;
  assign s_axil_rdata = axil.rdata;
  assign s_axil_rresp = axil.rresp;

  // Memory port, gated the same way
  assign m_axi_awvalid = axi.awvalid & rst_n;
  assign axi.awready = m_axi_awready;
  assign m_axi_awid = axi.awid;
  assign m_axi_awaddr = axi.awaddr;
  assign m_axi_awlen = axi.awlen;
  assign m_axi_awsize = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_awlock = axi.awlock;
  assign m_axi_awcache = axi.awcache;
  assign m_axi_awprot = axi.awprot;
  assign m_axi_wvalid = axi.wvalid & rst_n;
  assign axi.wready = m_axi_wready;
  assign m_axi_wdata = axi.wdata;
  assign m_axi_wstrb = axi.wstrb;
  assign m_axi_wlast = axi.wlast;
  assign axi.bvalid = m_axi_bvalid;
  assign m_axi_bready = axi.bready & rst_n;
  assign axi.bid = m_axi_bid;
  assign axi.bresp = m_axi_bresp;
  assign m_axi_arvalid = axi.arvalid & rst_n;
  assign axi.arready = m_axi_arready;
  assign m_axi_arid = axi.arid;
  assign m_axi_araddr = axi.araddr;
  assign m_axi_arlen = axi.arlen;
  assign m_axi_arsize = axi.arsize;
  assign m_axi_arburst = axi.arburst;
  assign m_axi_arlock = axi.arlock;
  assign m_axi_arcache = axi.arcache;
  assign m_axi_arprot = axi.arprot;
  assign axi.rvalid = m_axi_rvalid;
  assign m_axi_rready = axi.rready & rst_n;
  assign axi.rid = m_axi_rid;
  assign axi.rdata = m_axi_rdata;
  assign axi.rresp = m_axi_rresp;
  assign axi.rlast = m_axi_rlast;

  wk_regs_queues #(
      .NumSiso(NumSiso)
  ) u_regs_queues (
      .clk         (clk),
      .rst_n       (rst_n),
      .axil        (axil.slave),
      .fetch       (fetch.regs),
      .cpl         (cpl.regs),
      .qctl        (qctl.regs),
      .tbl         (tbl.regs),
      .cpl_wr      (wr_cpl.client),
      .wr_abandoned(wr_abandoned),
      .irq         (irq)
  );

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

  wk_sched u_sched (
      .clk    (clk),
      .rst_n  (rst_n),
      .fetch  (fetch.sched),
      .desc_rd(rd_desc.client),
      .tbl    (tbl.sched),
      .qctl   (qctl.sched),
      .cpl    (cpl.sched),
      .load   (load.sched),
      .dec    (dec.sched),
      .wb     (wb.sched),
      .enc    (enc.sched)
  );

  wk_rate_recovery #(
      .NumSiso(NumSiso)
  ) u_rate_recovery (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (load.unit),
      .llr_rd  (rd_llr.client),
      .llr_wr  (llr_wr.unit),
      .llr_rb  (llr_rb.unit),
      .sb      (sb.rr),
      .dma_soft(wr_soft.client)
  );

  wk_softbuf u_softbuf (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (qctl.cfg),
      .wb    (wb.unit),
      .sb    (sb.sb),
      .rec_rd(rd_record.client),
      .rec_wr(wr_record.client)
  );

  wk_encoder u_encoder (
      .clk   (clk),
      .rst_n (rst_n),
      .enc   (enc.unit),
      .pay_rd(rd_payload.client),
      .enc_wr(wr_encoded.client)
  );

  wk_il_agen #(
      .NumSiso(NumSiso)
  ) u_il_agen (
      .clk  (clk),
      .rst_n(rst_n),
      .tbl  (tbl.agen),
      .mctl (mem_ctl.agen),
      .smem (siso_mem.monitor),
      .route(route.agen)
  );

  wk_llr_mem #(
      .NumSiso(NumSiso)
  ) u_llr_mem (
      .clk   (clk),
      .rst_n (rst_n),
      .llr_wr(llr_wr.mem),
      .llr_rb(llr_rb.mem),
      .smem  (siso_mem.mem),
      .mctl  (mem_ctl.mem),
      .route (route.mem)
  );

  wk_siso_array #(
      .NumSiso(NumSiso)
  ) u_siso_array (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (siso_ctl.siso),
      .smem (siso_mem.siso)
  );

  wk_iter_ctrl #(
      .NumSiso(NumSiso)
  ) u_iter_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .dec   (dec.unit),
      .sctl  (siso_ctl.ctrl),
      .mctl  (mem_ctl.ctrl),
      .smem  (siso_mem.monitor),
      .out_wr(wr_output.client)
  );

endmodule
