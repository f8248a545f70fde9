// Proof wrapper of wk_dma: write requests, stops and aborts of the driven clients
// against a responder that stalls AW, W and B at will, answers IDs in any
// order and fails responses at will. Read clients stay idle. Check picks the
// properties: the bursts and strobes on the bus (CheckBus) or what the clients
// see of their responses and the abandoned count (CheckClient), both with free
// data, or one watched byte of one request, at a position and with a value
// chosen at reset, that must reach W at its address (CheckData).
module wk_dma_wr_formal
  import wk_pkg::*;
#(
    parameter  logic [NumWrClients-1:0] Driven      = 5'b00010,
    parameter  int                      MaxLen      = 32,
    parameter  int                      Window      = 2 ** AddrWidth,
    parameter  int                      Check       = 0,
    parameter  int                      Entries     = MaxWritesOutstanding,
    localparam int                      EntryWidth  = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int                      TagWidth    = 3,
    localparam int                      LaneWidth   = $clog2(BeatBytes),
    localparam int                      ClientWidth = $clog2(NumWrClients),
    localparam int                      CheckBus    = 0,
    localparam int                      CheckClient = 1,
    localparam int                      CheckData   = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [NumWrClients-1:0]                     req_valid_in,
    input logic [NumWrClients-1:0][     AddrWidth-1:0] req_addr_in,
    input logic [NumWrClients-1:0][  XferLenWidth-1:0] req_len_in,
    input logic [NumWrClients-1:0]                     abort_in,
    input logic [NumWrClients-1:0]                     stop_in,
    input logic [NumWrClients-1:0]                     dat_valid_in,
    input logic [NumWrClients-1:0][  AxiDataWidth-1:0] dat_data_in,
    input logic [NumWrClients-1:0][BeatCountWidth-1:0] dat_count_in,
    input logic [NumWrClients-1:0]                     dat_last_in,

    input logic                  aw_take,
    input logic                  w_take,
    input logic                  b_take,
    input logic [EntryWidth-1:0] b_pick,
    input logic                  b_fail,
    input logic                  b_decode,

    input logic                    watch_start,
    input logic [XferLenWidth-1:0] watch_pos_in,
    input logic [             7:0] watch_byte_in
);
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
  logic [NumWrClients-1:0] req_valid;
  logic [NumWrClients-1:0] req_ready;
  logic [NumWrClients-1:0][AddrWidth-1:0] req_addr;
  logic [NumWrClients-1:0][XferLenWidth-1:0] req_len;
  logic [NumWrClients-1:0] abort;
  logic [NumWrClients-1:0] stop;
  logic [NumWrClients-1:0] dat_valid;
  logic [NumWrClients-1:0] dat_ready;
  logic [NumWrClients-1:0][AxiDataWidth-1:0] dat_data;
  logic [NumWrClients-1:0][BeatCountWidth-1:0] dat_count;
  logic [NumWrClients-1:0] dat_last;
  logic [NumWrClients-1:0] done;
  logic [NumWrClients-1:0] done_error;
  logic [NumWrClients-1:0] error;
  logic [NumWrClients-1:0] axi_beat;

  assign req_valid = req_valid_in & Driven;
  assign abort = abort_in & Driven;
  assign stop = stop_in & Driven;
  assign dat_valid = dat_valid_in & Driven;
  assign req_addr = req_addr_in;
  assign req_len = req_len_in;
  assign dat_data = dat_data_in;
  assign dat_count = dat_count_in;
  assign dat_last = dat_last_in;

  for (genvar client = 0; client < NumWrClients; client++) begin : g_client
    assign wr_port[client].req_valid = req_valid[client];
    assign wr_port[client].req_addr = req_addr[client];
    assign wr_port[client].req_len = req_len[client];
    assign wr_port[client].abort = abort[client];
    assign wr_port[client].stop = stop[client];
    assign wr_port[client].dat_valid = dat_valid[client];
    assign wr_port[client].dat_data = dat_data[client];
    assign wr_port[client].dat_count = dat_count[client];
    assign wr_port[client].dat_last = dat_last[client];
    assign req_ready[client] = wr_port[client].req_ready;
    assign dat_ready[client] = wr_port[client].dat_ready;
    assign done[client] = wr_port[client].done;
    assign done_error[client] = wr_port[client].done_error;
    assign error[client] = wr_port[client].error;
    assign axi_beat[client] = wr_port[client].axi_beat;
  end

  for (genvar client = 0; client < NumRdClients; client++) begin : g_reader
    assign rd_port[client].req_valid = 1'b0;
    assign rd_port[client].req_addr = '0;
    assign rd_port[client].req_len = '0;
    assign rd_port[client].abort = 1'b0;
    assign rd_port[client].dat_ready = 1'b1;
  end

  // Read channels stay quiet
  assign axi.arready = 1'b1;
  assign axi.rvalid = 1'b0;
  assign axi.rid = '0;
  assign axi.rdata = '0;
  assign axi.rresp = AxiRespOkay;
  assign axi.rlast = 1'b0;

  // Model and responder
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
  logic aw_unhalted;
  logic w_fire;
  logic w_known;
  logic [ClientWidth-1:0] w_client;
  logic [TagWidth-1:0] w_tag;
  logic [AddrWidth-LaneWidth-1:0] w_beat;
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
  logic [NumWrClients-1:0] error_ok;
  logic abandoned_ok;
  logic [NumWrClients-1:0] done_beside_stale;
  logic [NumWrClients-1:0] two_burst_done;
  logic [NumWrClients-1:0] error_done;
  logic [NumWrClients-1:0] stop_done;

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
      .stop             (stop),
      .dat_valid        (dat_valid),
      .dat_ready        (dat_ready),
      .dat_count        (dat_count),
      .done             (done),
      .done_error       (done_error),
      .error            (error),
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
      .aw_unhalted      (aw_unhalted),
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
      .error_ok         (error_ok),
      .abandoned_ok     (abandoned_ok),
      .done_beside_stale(done_beside_stale),
      .two_burst_done   (two_burst_done),
      .error_done       (error_done),
      .stop_done        (stop_done)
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

  // Environment: one reset at the start, short requests that stay inside the
  // window, one new request a cycle and only on a tag that nothing
  // holds, and a byte stream that follows the request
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
    for (int client = 0; client < NumWrClients; client++) begin
      assume (req_len[client] != '0 && req_len[client] <= XferLenWidth'(MaxLen));
      assume ({1'b0, req_addr[client]} + (AddrWidth + 1)'(req_len[client])
              <= (AddrWidth + 1)'(Window));
      if (dat_valid[client]) begin
        assume (dat_open[client]);
        assume (dat_count[client] == dat_count_expect[client]);
        assume (dat_last[client] == dat_last_expect[client]);
      end
    end
  end

  // Watched byte, taken from the request accepted with watch_start. Its tag
  // is never handed out again in the trace.
  logic watching;
  logic [ClientWidth-1:0] watch_client;
  logic [TagWidth-1:0] watch_tag;
  logic [AddrWidth-1:0] watch_addr;
  logic [XferLenWidth-1:0] watch_pos;
  logic [7:0] watch_byte;
  logic [NumWrClients-1:0] accept;
  logic [LaneWidth-1:0] watch_lane;
  logic watch_hit;

  assign accept = req_valid & req_ready;
  assign watch_lane = watch_addr[LaneWidth-1:0];
  assign watch_hit = watching && w_fire && w_known && w_client == watch_client
      && w_tag == watch_tag && w_beat == watch_addr[AddrWidth-1:LaneWidth]
      && axi.wstrb[watch_lane];

  always_ff @(posedge clk) begin
    if (init) begin
      watching <= 1'b0;
      watch_client <= '0;
      watch_tag <= '0;
      watch_addr <= '0;
      watch_pos <= watch_pos_in;
      watch_byte <= watch_byte_in;
    end else if (!watching && accept != '0 && watch_start) begin
      watching <= 1'b1;
      for (int client = 0; client < NumWrClients; client++) begin
        if (accept[client]) begin
          watch_client <= ClientWidth'(unsigned'(client));
          watch_addr   <= req_addr[client] + AddrWidth'(watch_pos);
        end
      end
      watch_tag <= next_tag;
    end
  end

  if (Check == CheckData) begin : g_watch_env
    always_comb begin
      for (int client = 0; client < NumWrClients; client++) begin
        if (!watching && req_valid[client] && watch_start) begin
          assume (watch_pos < req_len[client]);
        end
        if (watching && req_valid[client]) begin
          assume (next_tag != watch_tag);
        end
        if (watching && dat_valid[client] && int'(watch_client) == client
            && tag[client] == watch_tag) begin
          for (int lane = 0; lane < BeatBytes; lane++) begin
            if (lane < int'(dat_count[client])
                && dat_addr[client] + AddrWidth'(lane) == watch_addr) begin
              assume (dat_data[client][8*lane+:8] == watch_byte);
            end
          end
        end
      end
    end
  end

  // Write bursts of the clients other than the completion writes in the table,
  // which takes a burst from its first AWVALID, and a burst appearing on AW
  logic [FillWidth:0] shared_writes;

  always_comb begin
    shared_writes = (FillWidth + 1)'(aw_new && int'(axi.awid[AxiIdWidth-1:1]) != WrCpl);
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && int'(entry_id[entry][AxiIdWidth-1:1]) != WrCpl) begin
        shared_writes = shared_writes + 1'b1;
      end
    end
  end

  // Properties
  if (Check == CheckData) begin : g_watch_check
    always_comb begin
      if (!init && watch_hit) begin
        assert (axi.wdata[8*watch_lane+:8] == watch_byte);
      end
    end
  end else if (Check == CheckBus) begin : g_bus_check
    always_comb begin
      if (!init) begin
        assert (int'(shared_writes) <= MaxWritesOutstanding - 1);
        if (aw_new) begin
          assert (aw_room);
          assert (aw_fresh);
          assert (aw_in_request);
        end
        if (w_fire) begin
          assert (w_known && w_last_ok);
          assert (w_strb_ok);
        end
      end
    end
  end else begin : g_client_check
    always_comb begin
      if (!init) begin
        for (int client = 0; client < NumWrClients; client++) begin
          if (done[client]) begin
            assert (done_ok[client]);
          end
          assert (done_error_ok[client]);
          assert (error_ok[client]);
          assert (axi_beat_ok[client]);
        end
        assert (abandoned_ok);
        if (aw_new) begin
          assert (aw_unhalted);
        end
      end
    end
  end

  // Reachability
  always_comb begin
    if (!init) begin
      cover (aw_new && aw_beside_stale);
      cover (w_fire && w_stale);
      cover (b_fire && b_stale);
      cover (b_fire && b_stale && axi.bresp[1]);
      cover (error_done != '0);
      cover (stop_done != '0);
      cover (error != '0 && done == '0 && entry_valid != '0);
      cover (two_burst_done != '0);
      cover (done_beside_stale != '0);
      cover (done[WrCpl] && done[WrOutput]);
      cover (wr_abandoned != '0);
      cover (watch_hit && watch_lane != '0 && watch_pos != '0);
      cover (aw_new && int'(axi.awid[AxiIdWidth-1:1]) == WrCpl
             && int'(shared_writes) == MaxWritesOutstanding - 1);
    end
  end
endmodule
