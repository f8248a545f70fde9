// Proof wrapper of wk_dma: read requests and aborts of the driven clients
// against a responder that interleaves IDs and fails beats at will. Write
// clients stay idle.
module wk_dma_rd_formal
  import wk_pkg::*;
#(
    parameter  logic [NumRdClients-1:0] Driven     = 4'b0101,
    parameter  int                      MaxLen     = 32,
    parameter  int                      Entries    = 4,
    localparam int                      EntryWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int                      TagWidth   = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [NumRdClients-1:0]                   req_valid_in,
    input logic [NumRdClients-1:0][   AddrWidth-1:0] req_addr_in,
    input logic [NumRdClients-1:0][XferLenWidth-1:0] req_len_in,
    input logic [NumRdClients-1:0]                   abort_in,
    input logic [NumRdClients-1:0]                   dat_ready_in,

    input logic                  ar_take,
    input logic                  r_take,
    input logic [EntryWidth-1:0] r_pick,
    input logic                  r_fail
);
  localparam int LaneWidth = $clog2(BeatBytes);
  localparam int BeatAddrWidth = AddrWidth - LaneWidth;
  localparam int FillWidth = $clog2(Entries + 1);

  wk_axi_if axi ();
  wk_dma_rd_if rd_port[NumRdClients] ();
  wk_dma_wr_if wr_port[NumWrClients] ();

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

  // Client ports
  logic [NumRdClients-1:0] req_valid;
  logic [NumRdClients-1:0] req_ready;
  logic [NumRdClients-1:0][AddrWidth-1:0] req_addr;
  logic [NumRdClients-1:0][XferLenWidth-1:0] req_len;
  logic [NumRdClients-1:0] abort;
  logic [NumRdClients-1:0] dat_valid;
  logic [NumRdClients-1:0] dat_ready;
  logic [NumRdClients-1:0][AxiDataWidth-1:0] dat_data;
  logic [NumRdClients-1:0][BeatCountWidth-1:0] dat_count;
  logic [NumRdClients-1:0] dat_last;
  logic [NumRdClients-1:0] dat_error;

  assign req_valid = req_valid_in & Driven;
  assign abort = abort_in & Driven;
  assign dat_ready = dat_ready_in | ~Driven;
  assign req_addr = req_addr_in;
  assign req_len = req_len_in;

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

  // Write channels stay quiet
  assign axi.awready = 1'b1;
  assign axi.wready = 1'b1;
  assign axi.bvalid = 1'b0;
  assign axi.bid = '0;
  assign axi.bresp = AxiRespOkay;

  // Model and responder
  logic [Entries-1:0] entry_valid;
  logic [Entries-1:0][AxiIdWidth-1:0] entry_id;
  logic [Entries-1:0][BeatAddrWidth-1:0] entry_beat;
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

  // Environment: one reset at the start, short requests, one new request a
  // cycle and only on a tag that nothing holds
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !init);
    assume ($countones(req_valid) <= 1);
    if (req_valid != '0) begin
      assume (tag_free);
    end
    for (int client = 0; client < NumRdClients; client++) begin
      assume (req_len[client] != '0 && req_len[client] <= XferLenWidth'(MaxLen));
    end
  end

  // Read bursts of the clients other than the descriptor fetch, on the bus or
  // waiting in the AR register
  logic [FillWidth:0] shared_reads;

  always_comb begin
    shared_reads = (FillWidth + 1)'(axi.arvalid && int'(axi.arid[AxiIdWidth-2:1]) != RdDesc);
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && int'(entry_id[entry][AxiIdWidth-2:1]) != RdDesc) begin
        shared_reads = shared_reads + 1'b1;
      end
    end
  end

  // Properties
  always_comb begin
    if (!init) begin
      assert (int'(shared_reads) <= MaxReadsOutstanding - 1);
      if (ar_new) begin
        assert (ar_fresh);
      end
      if (r_fire) begin
        assert (r_known && r_last_ok);
      end
      for (int client = 0; client < NumRdClients; client++) begin
        if (dat_valid[client]) begin
          assert (dat_in_request[client]);
          if (dat_error[client]) begin
            assert (dat_error_ok[client]);
          end else begin
            assert (dat_count_ok[client]);
            assert (dat_bytes_ok[client]);
          end
        end
      end
    end
  end

  // Reachability
  logic llr_stale_out;

  always_comb begin
    llr_stale_out = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && int'(entry_id[entry][AxiIdWidth-2:1]) == RdLlr
          && entry_tag[entry] != tag[RdLlr]) begin
        llr_stale_out = 1'b1;
      end
    end
  end

  always_comb begin
    if (!init) begin
      cover (ar_new && ar_beside_stale);
      cover (r_fire && r_stale);
      cover (r_fire && r_stale && r_fail);
      cover (dat_valid[RdDesc] && dat_error[RdDesc]);
      cover (two_burst_done[RdLlr]);
      cover (dat_fire[RdDesc] && dat_fire[RdLlr]);
      cover (dat_fire[RdLlr] && dat_last[RdLlr] && !dat_error[RdLlr] && llr_stale_out);
      cover (ar_new && int'(axi.arid[AxiIdWidth-2:1]) == RdDesc
             && int'(shared_reads) == MaxReadsOutstanding - 1);
    end
  end
endmodule
