// DMA against its copy with row M06 applied, both driven by the same inputs
`define SAME(path) (u_gold.path == u_mutant.path)
`define SAME_FIFO(fifo) \
    `SAME(fifo.wr_ptr) && `SAME(fifo.rd_ptr) && `SAME(fifo.count) && \
    `SAME(fifo.store[0]) && `SAME(fifo.store[1]) && `SAME(fifo.store[2]) && \
    `SAME(fifo.store[3]) && `SAME(fifo.store[4]) && `SAME(fifo.store[5]) && \
    `SAME(fifo.store[6]) && `SAME(fifo.store[7])
`define SAME_RD_CLIENT(client) \
    `SAME(client.up) && `SAME(client.active) && `SAME(client.slot_cur) && \
    `SAME(client.remaining) && `SAME(client.next_addr) && `SAME(client.credit) && \
    `SAME(client.slot_count) && `SAME(client.slot_retired) && `SAME(client.in_left) && \
    `SAME(client.out_left) && `SAME(client.have_prev) && `SAME(client.shift) && \
    `SAME(client.last_count) && `SAME(client.prev) && \
    `SAME(client.u_fifo.write_ptr) && `SAME(client.u_fifo.read_ptr) && \
    `SAME(client.u_fifo.ram_count) && `SAME(client.u_fifo.ram_read_pending) && \
    `SAME(client.u_fifo.stage_count) && `SAME(client.u_fifo.stage[0]) && \
    `SAME(client.u_fifo.stage[1]) && `SAME(client.u_fifo.u_ram.rdata)
`define SAME_WR_CLIENT(client) \
    `SAME(client.up) && `SAME(client.active) && `SAME(client.errored) && `SAME(client.stopped) && \
    `SAME(client.slot_cur) && `SAME(client.in_left) && `SAME(client.bus_left) && \
    `SAME(client.part_beats) && `SAME(client.first) && `SAME(client.shift) && \
    `SAME(client.end_lane) && `SAME(client.beat_addr) && `SAME(client.part_addr) && \
    `SAME(client.carry) && `SAME(client.drop_count) && `SAME(client.slot_count) && \
    `SAME(client.slot_retired) && `SAME_FIFO(client.u_beats) && `SAME_FIFO(client.u_bursts)

module wk_dma_miter
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Bus
    input logic                    awready,
    input logic                    wready,
    input logic                    bvalid,
    input logic [  AxiIdWidth-1:0] bid,
    input logic [             1:0] bresp,
    input logic                    arready,
    input logic                    rvalid,
    input logic [  AxiIdWidth-1:0] rid,
    input logic [AxiDataWidth-1:0] rdata,
    input logic [             1:0] rresp,
    input logic                    rlast,

    // Read clients
    input logic [NumRdClients-1:0]                   rd_req_valid,
    input logic [NumRdClients-1:0][   AddrWidth-1:0] rd_req_addr,
    input logic [NumRdClients-1:0][XferLenWidth-1:0] rd_req_len,
    input logic [NumRdClients-1:0]                   rd_dat_ready,
    input logic [NumRdClients-1:0]                   rd_abort,

    // Write clients
    input logic [NumWrClients-1:0]                     wr_req_valid,
    input logic [NumWrClients-1:0][     AddrWidth-1:0] wr_req_addr,
    input logic [NumWrClients-1:0][  XferLenWidth-1:0] wr_req_len,
    input logic [NumWrClients-1:0]                     wr_dat_valid,
    input logic [NumWrClients-1:0][  AxiDataWidth-1:0] wr_dat_data,
    input logic [NumWrClients-1:0][BeatCountWidth-1:0] wr_dat_count,
    input logic [NumWrClients-1:0]                     wr_dat_last,
    input logic [NumWrClients-1:0]                     wr_stop,
    input logic [NumWrClients-1:0]                     wr_abort
);
  localparam int ShortRamDepth = 4 * MaxBurstBeats;
  localparam int StreamRamDepth = MaxReadsOutstanding * MaxBurstBeats;

  typedef struct packed {
    logic req_ready;
    logic dat_valid;
    logic [AxiDataWidth-1:0] dat_data;
    logic [BeatCountWidth-1:0] dat_count;
    logic dat_last;
    logic dat_error;
    logic busy;
    logic axi_pending;
    logic axi_beat;
  } rd_outputs_t;

  typedef struct packed {
    logic req_ready;
    logic dat_ready;
    logic done;
    logic done_error;
    logic error;
    logic busy;
    logic axi_pending;
    logic axi_beat;
    logic abandoned;
  } wr_outputs_t;

  typedef struct packed {
    logic awvalid;
    logic [AxiIdWidth-1:0] awid;
    logic [AddrWidth-1:0] awaddr;
    logic [7:0] awlen;
    logic [2:0] awsize;
    logic [1:0] awburst;
    logic awlock;
    logic [3:0] awcache;
    logic [2:0] awprot;
    logic wvalid;
    logic [AxiDataWidth-1:0] wdata;
    logic [AxiStrbWidth-1:0] wstrb;
    logic wlast;
    logic bready;
    logic arvalid;
    logic [AxiIdWidth-1:0] arid;
    logic [AddrWidth-1:0] araddr;
    logic [7:0] arlen;
    logic [2:0] arsize;
    logic [1:0] arburst;
    logic arlock;
    logic [3:0] arcache;
    logic [2:0] arprot;
    logic rready;
    rd_outputs_t [NumRdClients-1:0] rd;
    wr_outputs_t [NumWrClients-1:0] wr;
    logic [AbandonWidth-1:0] wr_abandoned;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  wk_axi_if axi_gold ();
  wk_axi_if axi_mutant ();
  wk_dma_rd_if rd_gold[NumRdClients] ();
  wk_dma_rd_if rd_mutant[NumRdClients] ();
  wk_dma_wr_if wr_gold[NumWrClients] ();
  wk_dma_wr_if wr_mutant[NumWrClients] ();

  wk_dma u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .axi         (axi_gold.master),
      .rd_desc     (rd_gold[RdDesc].dma),
      .rd_record   (rd_gold[RdRecord].dma),
      .rd_llr      (rd_gold[RdLlr].dma),
      .rd_payload  (rd_gold[RdPayload].dma),
      .wr_cpl      (wr_gold[WrCpl].dma),
      .wr_output   (wr_gold[WrOutput].dma),
      .wr_record   (wr_gold[WrRecord].dma),
      .wr_encoded  (wr_gold[WrEncoded].dma),
      .wr_soft     (wr_gold[WrSoft].dma),
      .wr_abandoned(gold.wr_abandoned)
  );

  wk_dma_mutant u_mutant (
      .clk         (clk),
      .rst_n       (rst_n),
      .axi         (axi_mutant.master),
      .rd_desc     (rd_mutant[RdDesc].dma),
      .rd_record   (rd_mutant[RdRecord].dma),
      .rd_llr      (rd_mutant[RdLlr].dma),
      .rd_payload  (rd_mutant[RdPayload].dma),
      .wr_cpl      (wr_mutant[WrCpl].dma),
      .wr_output   (wr_mutant[WrOutput].dma),
      .wr_record   (wr_mutant[WrRecord].dma),
      .wr_encoded  (wr_mutant[WrEncoded].dma),
      .wr_soft     (wr_mutant[WrSoft].dma),
      .wr_abandoned(mutant.wr_abandoned)
  );

  // Shared bus inputs
  assign axi_gold.awready = awready;
  assign axi_gold.wready = wready;
  assign axi_gold.bvalid = bvalid;
  assign axi_gold.bid = bid;
  assign axi_gold.bresp = bresp;
  assign axi_gold.arready = arready;
  assign axi_gold.rvalid = rvalid;
  assign axi_gold.rid = rid;
  assign axi_gold.rdata = rdata;
  assign axi_gold.rresp = rresp;
  assign axi_gold.rlast = rlast;

  assign axi_mutant.awready = awready;
  assign axi_mutant.wready = wready;
  assign axi_mutant.bvalid = bvalid;
  assign axi_mutant.bid = bid;
  assign axi_mutant.bresp = bresp;
  assign axi_mutant.arready = arready;
  assign axi_mutant.rvalid = rvalid;
  assign axi_mutant.rid = rid;
  assign axi_mutant.rdata = rdata;
  assign axi_mutant.rresp = rresp;
  assign axi_mutant.rlast = rlast;

  // Bus outputs
  assign gold.awvalid = axi_gold.awvalid;
  assign gold.awid = axi_gold.awid;
  assign gold.awaddr = axi_gold.awaddr;
  assign gold.awlen = axi_gold.awlen;
  assign gold.awsize = axi_gold.awsize;
  assign gold.awburst = axi_gold.awburst;
  assign gold.awlock = axi_gold.awlock;
  assign gold.awcache = axi_gold.awcache;
  assign gold.awprot = axi_gold.awprot;
  assign gold.wvalid = axi_gold.wvalid;
  assign gold.wdata = axi_gold.wdata;
  assign gold.wstrb = axi_gold.wstrb;
  assign gold.wlast = axi_gold.wlast;
  assign gold.bready = axi_gold.bready;
  assign gold.arvalid = axi_gold.arvalid;
  assign gold.arid = axi_gold.arid;
  assign gold.araddr = axi_gold.araddr;
  assign gold.arlen = axi_gold.arlen;
  assign gold.arsize = axi_gold.arsize;
  assign gold.arburst = axi_gold.arburst;
  assign gold.arlock = axi_gold.arlock;
  assign gold.arcache = axi_gold.arcache;
  assign gold.arprot = axi_gold.arprot;
  assign gold.rready = axi_gold.rready;

  assign mutant.awvalid = axi_mutant.awvalid;
  assign mutant.awid = axi_mutant.awid;
  assign mutant.awaddr = axi_mutant.awaddr;
  assign mutant.awlen = axi_mutant.awlen;
  assign mutant.awsize = axi_mutant.awsize;
  assign mutant.awburst = axi_mutant.awburst;
  assign mutant.awlock = axi_mutant.awlock;
  assign mutant.awcache = axi_mutant.awcache;
  assign mutant.awprot = axi_mutant.awprot;
  assign mutant.wvalid = axi_mutant.wvalid;
  assign mutant.wdata = axi_mutant.wdata;
  assign mutant.wstrb = axi_mutant.wstrb;
  assign mutant.wlast = axi_mutant.wlast;
  assign mutant.bready = axi_mutant.bready;
  assign mutant.arvalid = axi_mutant.arvalid;
  assign mutant.arid = axi_mutant.arid;
  assign mutant.araddr = axi_mutant.araddr;
  assign mutant.arlen = axi_mutant.arlen;
  assign mutant.arsize = axi_mutant.arsize;
  assign mutant.arburst = axi_mutant.arburst;
  assign mutant.arlock = axi_mutant.arlock;
  assign mutant.arcache = axi_mutant.arcache;
  assign mutant.arprot = axi_mutant.arprot;
  assign mutant.rready = axi_mutant.rready;

  // Read clients
  for (genvar client = 0; client < NumRdClients; client++) begin : g_rd
    assign rd_gold[client].req_valid = rd_req_valid[client];
    assign rd_gold[client].req_addr = rd_req_addr[client];
    assign rd_gold[client].req_len = rd_req_len[client];
    assign rd_gold[client].dat_ready = rd_dat_ready[client];
    assign rd_gold[client].abort = rd_abort[client];

    assign rd_mutant[client].req_valid = rd_req_valid[client];
    assign rd_mutant[client].req_addr = rd_req_addr[client];
    assign rd_mutant[client].req_len = rd_req_len[client];
    assign rd_mutant[client].dat_ready = rd_dat_ready[client];
    assign rd_mutant[client].abort = rd_abort[client];

    assign gold.rd[client].req_ready = rd_gold[client].req_ready;
    assign gold.rd[client].dat_valid = rd_gold[client].dat_valid;
    assign gold.rd[client].dat_data = rd_gold[client].dat_data;
    assign gold.rd[client].dat_count = rd_gold[client].dat_count;
    assign gold.rd[client].dat_last = rd_gold[client].dat_last;
    assign gold.rd[client].dat_error = rd_gold[client].dat_error;
    assign gold.rd[client].busy = rd_gold[client].busy;
    assign gold.rd[client].axi_pending = rd_gold[client].axi_pending;
    assign gold.rd[client].axi_beat = rd_gold[client].axi_beat;

    assign mutant.rd[client].req_ready = rd_mutant[client].req_ready;
    assign mutant.rd[client].dat_valid = rd_mutant[client].dat_valid;
    assign mutant.rd[client].dat_data = rd_mutant[client].dat_data;
    assign mutant.rd[client].dat_count = rd_mutant[client].dat_count;
    assign mutant.rd[client].dat_last = rd_mutant[client].dat_last;
    assign mutant.rd[client].dat_error = rd_mutant[client].dat_error;
    assign mutant.rd[client].busy = rd_mutant[client].busy;
    assign mutant.rd[client].axi_pending = rd_mutant[client].axi_pending;
    assign mutant.rd[client].axi_beat = rd_mutant[client].axi_beat;
  end

  // Write clients
  for (genvar client = 0; client < NumWrClients; client++) begin : g_wr
    assign wr_gold[client].req_valid = wr_req_valid[client];
    assign wr_gold[client].req_addr = wr_req_addr[client];
    assign wr_gold[client].req_len = wr_req_len[client];
    assign wr_gold[client].dat_valid = wr_dat_valid[client];
    assign wr_gold[client].dat_data = wr_dat_data[client];
    assign wr_gold[client].dat_count = wr_dat_count[client];
    assign wr_gold[client].dat_last = wr_dat_last[client];
    assign wr_gold[client].stop = wr_stop[client];
    assign wr_gold[client].abort = wr_abort[client];

    assign wr_mutant[client].req_valid = wr_req_valid[client];
    assign wr_mutant[client].req_addr = wr_req_addr[client];
    assign wr_mutant[client].req_len = wr_req_len[client];
    assign wr_mutant[client].dat_valid = wr_dat_valid[client];
    assign wr_mutant[client].dat_data = wr_dat_data[client];
    assign wr_mutant[client].dat_count = wr_dat_count[client];
    assign wr_mutant[client].dat_last = wr_dat_last[client];
    assign wr_mutant[client].stop = wr_stop[client];
    assign wr_mutant[client].abort = wr_abort[client];

    assign gold.wr[client].req_ready = wr_gold[client].req_ready;
    assign gold.wr[client].dat_ready = wr_gold[client].dat_ready;
    assign gold.wr[client].done = wr_gold[client].done;
    assign gold.wr[client].done_error = wr_gold[client].done_error;
    assign gold.wr[client].error = wr_gold[client].error;
    assign gold.wr[client].busy = wr_gold[client].busy;
    assign gold.wr[client].axi_pending = wr_gold[client].axi_pending;
    assign gold.wr[client].axi_beat = wr_gold[client].axi_beat;
    assign gold.wr[client].abandoned = wr_gold[client].abandoned;

    assign mutant.wr[client].req_ready = wr_mutant[client].req_ready;
    assign mutant.wr[client].dat_ready = wr_mutant[client].dat_ready;
    assign mutant.wr[client].done = wr_mutant[client].done;
    assign mutant.wr[client].done_error = wr_mutant[client].done_error;
    assign mutant.wr[client].error = wr_mutant[client].error;
    assign mutant.wr[client].busy = wr_mutant[client].busy;
    assign mutant.wr[client].axi_pending = wr_mutant[client].axi_pending;
    assign mutant.wr[client].axi_beat = wr_mutant[client].axi_beat;
    assign mutant.wr[client].abandoned = wr_mutant[client].abandoned;
  end

  // Return RAM words of the read clients
  logic [ShortRamDepth-1:0] desc_ram_same;
  logic [StreamRamDepth-1:0] record_ram_same;
  logic [StreamRamDepth-1:0] llr_ram_same;
  logic [ShortRamDepth-1:0] payload_ram_same;

  for (genvar word = 0; word < ShortRamDepth; word++) begin : g_short_ram
    assign desc_ram_same[word] = `SAME(u_rd_desc.u_fifo.u_ram.store[word]);
    assign payload_ram_same[word] = `SAME(u_rd_payload.u_fifo.u_ram.store[word]);
  end

  for (genvar word = 0; word < StreamRamDepth; word++) begin : g_stream_ram
    assign record_ram_same[word] = `SAME(u_rd_record.u_fifo.u_ram.store[word]);
    assign llr_ram_same[word] = `SAME(u_rd_llr.u_fifo.u_ram.store[word]);
  end

  // Every register of the two copies. The fault changes only a combinational value, so no
  // register is left out.
  logic same_state;

  assign same_state = `SAME(u_ar_arb.last_winner) && `SAME(u_aw_arb.last_winner) &&
      `SAME(rd_outstanding) && `SAME(rd_shared) && `SAME(rd_room) && `SAME(rd_shared_room) &&
      `SAME(r_valid) && `SAME(r_id) && `SAME(r_data) && `SAME(r_error) && `SAME(r_last) &&
      `SAME(wr_outstanding) && `SAME(wr_shared) && `SAME(wr_room) && `SAME(wr_shared_room) &&
      `SAME(w_beat) && `SAME(b_valid) && `SAME(b_id) && `SAME(b_error) &&
      `SAME_FIFO(u_order) &&
      `SAME_RD_CLIENT(u_rd_desc) && `SAME_RD_CLIENT(u_rd_record) &&
      `SAME_RD_CLIENT(u_rd_llr) && `SAME_RD_CLIENT(u_rd_payload) &&
      (&desc_ram_same) && (&record_ram_same) && (&llr_ram_same) && (&payload_ram_same) &&
      `SAME_WR_CLIENT(u_wr_cpl) && `SAME_WR_CLIENT(u_wr_output) &&
      `SAME_WR_CLIENT(u_wr_record) && `SAME_WR_CLIENT(u_wr_encoded) &&
      `SAME_WR_CLIENT(u_wr_soft) &&
      (gold == mutant);

  // Both copies power up alike and start in reset
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n && same_state);
    end
    assert (same_state);
    assert (gold == mutant);
  end

  // Bursts granted since reset
  logic ar_granted = 1'b0;
  logic aw_granted = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_granted <= 1'b0;
      aw_granted <= 1'b0;
    end else begin
      ar_granted <= ar_granted || u_gold.ar_load;
      aw_granted <= aw_granted || u_gold.aw_load;
    end
  end

  // The fault's case out of reset after a grant: nothing is requested, so the indices differ
  always_comb begin
    cover (rst_n && ar_granted && !`SAME(ar_grant_index));
    cover (rst_n && aw_granted && !`SAME(aw_grant_index));
  end
endmodule
