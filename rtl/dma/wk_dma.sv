// AXI4 master shared by four read and five write clients. Each client cuts its
// requests into bursts of one 128-byte block at most, and round-robin arbiters
// pass them to the registered AR and AW channels. Read beats go back by ID to
// the client's return FIFO, whose room was reserved at issue, so RREADY stays
// high, and write data follows the AW order once a whole burst is buffered.
module wk_dma
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    wk_axi_if.master axi,

    wk_dma_rd_if.dma rd_desc,
    wk_dma_rd_if.dma rd_record,
    wk_dma_rd_if.dma rd_llr,
    wk_dma_rd_if.dma rd_payload,

    wk_dma_wr_if.dma wr_cpl,
    wk_dma_wr_if.dma wr_output,
    wk_dma_wr_if.dma wr_record,
    wk_dma_wr_if.dma wr_encoded,
    wk_dma_wr_if.dma wr_soft,

    output logic [AbandonWidth-1:0] wr_abandoned
);
  localparam int LaneWidth = $clog2(BeatBytes);
  localparam int BeatAddrWidth = AddrWidth - LaneWidth;
  localparam int BurstLenWidth = $clog2(MaxBurstBeats);
  localparam int ClientWidth = $clog2(NumRdClients);
  localparam int WrClientWidth = $clog2(NumWrClients);
  localparam int WrSlots = 2 ** WrClientWidth;
  localparam int NumSlots = 2;
  localparam int RdCountWidth = $clog2(MaxReadsOutstanding + 1);
  localparam int WrCountWidth = $clog2(MaxWritesOutstanding + 1);
  localparam int StreamFifoDepth = MaxReadsOutstanding * MaxBurstBeats;
  localparam int ShortFifoDepth = 4 * MaxBurstBeats;
  localparam int WriteFifoDepth = 2 * MaxBurstBeats;
  localparam int OrderDepth = MaxWritesOutstanding;

  // One read burst is kept for the descriptor fetch and one write burst for the
  // completion writes, so bursts held on retired IDs of the other clients never
  // stop them. An ID of another client takes at most 12 of the 15 shared reads
  // or 4 of the 7 shared writes. A retired ID at its limit then still leaves
  // room for the spare ID of its client and for the other clients.
  localparam int RdIdBursts = MaxReadsOutstanding - MaxBurstBeats;
  localparam int WrIdBursts = MaxWritesOutstanding / 2;
  localparam int OrderWidth = WrClientWidth + BurstLenWidth + 1;
  localparam logic [RdCountWidth-1:0] RdLimit = RdCountWidth'(unsigned'(MaxReadsOutstanding));
  localparam logic [WrCountWidth-1:0] WrLimit = WrCountWidth'(unsigned'(MaxWritesOutstanding));
  localparam logic [RdCountWidth-1:0] RdSharedLimit = RdLimit - 1'b1;
  localparam logic [WrCountWidth-1:0] WrSharedLimit = WrLimit - 1'b1;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  // Read clients
  logic [NumRdClients-1:0] rd_burst_valid;
  logic [NumRdClients-1:0][BeatAddrWidth-1:0] rd_burst_beat_addr;
  logic [NumRdClients-1:0][BurstLenWidth-1:0] rd_burst_len;
  logic [NumRdClients-1:0] rd_burst_slot;
  logic [NumRdClients-1:0] rd_burst_grant;
  logic [NumRdClients-1:0] rd_beat_valid;

  logic r_valid;
  logic [AxiIdWidth-1:0] r_id;
  logic [AxiDataWidth-1:0] r_data;
  logic r_error;
  logic r_last;

  wk_dma_rd_client #(
      .FifoDepth(ShortFifoDepth),
      .IdBursts (RdIdBursts)
  ) u_rd_desc (
      .clk            (clk),
      .rst_n          (rst_n),
      .client         (rd_desc),
      .burst_valid    (rd_burst_valid[RdDesc]),
      .burst_beat_addr(rd_burst_beat_addr[RdDesc]),
      .burst_len      (rd_burst_len[RdDesc]),
      .burst_slot     (rd_burst_slot[RdDesc]),
      .burst_grant    (rd_burst_grant[RdDesc]),
      .beat_valid     (rd_beat_valid[RdDesc]),
      .beat_slot      (r_id[0]),
      .beat_last      (r_last),
      .beat_error     (r_error),
      .beat_data      (r_data)
  );

  wk_dma_rd_client #(
      .FifoDepth(StreamFifoDepth),
      .IdBursts (RdIdBursts)
  ) u_rd_record (
      .clk            (clk),
      .rst_n          (rst_n),
      .client         (rd_record),
      .burst_valid    (rd_burst_valid[RdRecord]),
      .burst_beat_addr(rd_burst_beat_addr[RdRecord]),
      .burst_len      (rd_burst_len[RdRecord]),
      .burst_slot     (rd_burst_slot[RdRecord]),
      .burst_grant    (rd_burst_grant[RdRecord]),
      .beat_valid     (rd_beat_valid[RdRecord]),
      .beat_slot      (r_id[0]),
      .beat_last      (r_last),
      .beat_error     (r_error),
      .beat_data      (r_data)
  );

  wk_dma_rd_client #(
      .FifoDepth(StreamFifoDepth),
      .IdBursts (RdIdBursts)
  ) u_rd_llr (
      .clk            (clk),
      .rst_n          (rst_n),
      .client         (rd_llr),
      .burst_valid    (rd_burst_valid[RdLlr]),
      .burst_beat_addr(rd_burst_beat_addr[RdLlr]),
      .burst_len      (rd_burst_len[RdLlr]),
      .burst_slot     (rd_burst_slot[RdLlr]),
      .burst_grant    (rd_burst_grant[RdLlr]),
      .beat_valid     (rd_beat_valid[RdLlr]),
      .beat_slot      (r_id[0]),
      .beat_last      (r_last),
      .beat_error     (r_error),
      .beat_data      (r_data)
  );

  wk_dma_rd_client #(
      .FifoDepth(ShortFifoDepth),
      .IdBursts (RdIdBursts)
  ) u_rd_payload (
      .clk            (clk),
      .rst_n          (rst_n),
      .client         (rd_payload),
      .burst_valid    (rd_burst_valid[RdPayload]),
      .burst_beat_addr(rd_burst_beat_addr[RdPayload]),
      .burst_len      (rd_burst_len[RdPayload]),
      .burst_slot     (rd_burst_slot[RdPayload]),
      .burst_grant    (rd_burst_grant[RdPayload]),
      .beat_valid     (rd_beat_valid[RdPayload]),
      .beat_slot      (r_id[0]),
      .beat_last      (r_last),
      .beat_error     (r_error),
      .beat_data      (r_data)
  );

  // AR arbitration, on registered budget flags
  logic [RdCountWidth-1:0] rd_outstanding;
  logic [RdCountWidth-1:0] rd_outstanding_next;
  logic [RdCountWidth-1:0] rd_shared;
  logic [RdCountWidth-1:0] rd_shared_next;
  logic rd_room;
  logic rd_shared_room;
  logic [NumRdClients-1:0] ar_request;
  logic ar_room;
  logic ar_grant_valid;
  logic [ClientWidth-1:0] ar_grant_index;
  logic ar_load;
  logic ar_shared_load;
  logic r_done;
  logic r_shared_done;

  assign ar_room = !axi.arvalid || axi.arready;
  assign ar_load = ar_room && ar_grant_valid;

  always_comb begin
    for (int client = 0; client < NumRdClients; client++) begin
      ar_request[client] = rd_burst_valid[client] && rd_room
          && ((client == RdDesc) || rd_shared_room);
    end
  end

  wk_dma_rr_arb #(
      .Requesters(NumRdClients)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ar_request),
      .advance    (ar_load),
      .grant_valid(ar_grant_valid),
      .grant_index(ar_grant_index)
  );

  always_comb begin
    for (int client = 0; client < NumRdClients; client++) begin
      rd_burst_grant[client] = ar_load && (int'(ar_grant_index) == client);
    end
  end

  // AR channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.arvalid <= 1'b0;
    end else if (ar_load) begin
      axi.arvalid <= 1'b1;
    end else if (axi.arready) begin
      axi.arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      axi.arid   <= AxiIdWidth'({ar_grant_index, rd_burst_slot[ar_grant_index]});
      axi.araddr <= {rd_burst_beat_addr[ar_grant_index], LaneWidth'(0)};
      axi.arlen  <= 8'(rd_burst_len[ar_grant_index]);
    end
  end

  assign axi.arsize = 3'(LaneWidth);
  assign axi.arburst = BurstIncr;
  assign axi.arlock = 1'b0;
  assign axi.arcache = CacheModifiable;
  assign axi.arprot = '0;

  // Bursts on the bus, counted until their last beat, all and shared
  assign r_done = axi.rvalid && axi.rready && axi.rlast;
  assign r_shared_done = r_done && (int'(axi.rid[AxiIdWidth-1:1]) != RdDesc);
  assign ar_shared_load = ar_load && (int'(ar_grant_index) != RdDesc);
  assign rd_outstanding_next = rd_outstanding + RdCountWidth'(ar_load) - RdCountWidth'(r_done);
  assign rd_shared_next = rd_shared + RdCountWidth'(ar_shared_load) - RdCountWidth'(r_shared_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_outstanding <= '0;
      rd_shared <= '0;
      rd_room <= 1'b1;
      rd_shared_room <= 1'b1;
    end else begin
      rd_outstanding <= rd_outstanding_next;
      rd_shared <= rd_shared_next;
      rd_room <= (rd_outstanding_next < RdLimit);
      rd_shared_room <= (rd_shared_next < RdSharedLimit);
    end
  end

  // R channel, always ready, one register stage before the clients
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.rready <= 1'b0;
      r_valid <= 1'b0;
    end else begin
      axi.rready <= 1'b1;
      r_valid <= axi.rvalid && axi.rready;
    end
  end

  always_ff @(posedge clk) begin
    if (axi.rvalid && axi.rready) begin
      r_id <= axi.rid;
      r_data <= axi.rdata;
      r_error <= axi.rresp[1];
      r_last <= axi.rlast;
    end
  end

  always_comb begin
    for (int client = 0; client < NumRdClients; client++) begin
      rd_beat_valid[client] = r_valid && (int'(r_id[AxiIdWidth-1:1]) == client);
    end
  end

  // Write clients
  logic [NumWrClients-1:0] wr_burst_valid;
  logic [WrSlots-1:0] wr_burst_drop;
  logic [WrSlots-1:0][BeatAddrWidth-1:0] wr_burst_beat_addr;
  logic [WrSlots-1:0][BurstLenWidth-1:0] wr_burst_len;
  logic [WrSlots-1:0] wr_burst_slot;
  logic [NumWrClients-1:0] wr_burst_grant;
  logic [NumWrClients-1:0] wr_w_pop;
  logic [WrSlots-1:0] wr_w_valid;
  logic [WrSlots-1:0][AxiDataWidth-1:0] wr_w_data;
  logic [WrSlots-1:0][AxiStrbWidth-1:0] wr_w_strb;
  logic [NumWrClients-1:0] wr_resp_valid;
  logic [NumWrClients-1:0][NumSlots-1:0][WrCountWidth-1:0] wr_slot_count;
  logic [NumWrClients-1:0][NumSlots-1:0] wr_slot_retired;

  logic b_valid;
  logic [AxiIdWidth-1:0] b_id;
  logic b_error;

  wk_dma_wr_client #(
      .FifoDepth(WriteFifoDepth),
      .IdBursts (WrIdBursts)
  ) u_wr_cpl (
      .clk            (clk),
      .rst_n          (rst_n),
      .client         (wr_cpl),
      .burst_valid    (wr_burst_valid[WrCpl]),
      .burst_drop     (wr_burst_drop[WrCpl]),
      .burst_beat_addr(wr_burst_beat_addr[WrCpl]),
      .burst_len      (wr_burst_len[WrCpl]),
      .burst_slot     (wr_burst_slot[WrCpl]),
      .burst_grant    (wr_burst_grant[WrCpl]),
      .w_pop          (wr_w_pop[WrCpl]),
      .w_valid        (wr_w_valid[WrCpl]),
      .w_data         (wr_w_data[WrCpl]),
      .w_strb         (wr_w_strb[WrCpl]),
      .resp_valid     (wr_resp_valid[WrCpl]),
      .resp_slot      (b_id[0]),
      .resp_error     (b_error),
      .slot_count     (wr_slot_count[WrCpl]),
      .slot_retired   (wr_slot_retired[WrCpl])
  );

  wk_dma_wr_client #(
      .FifoDepth(WriteFifoDepth),
      .IdBursts (WrIdBursts)
  ) u_wr_output (
      .clk            (clk),
      .rst_n          (rst_n),
      .client         (wr_output),
      .burst_valid    (wr_burst_valid[WrOutput]),
      .burst_drop     (wr_burst_drop[WrOutput]),
      .burst_beat_addr(wr_burst_beat_addr[WrOutput]),
      .burst_len      (wr_burst_len[WrOutput]),
      .burst_slot     (wr_burst_slot[WrOutput]),
      .burst_grant    (wr_burst_grant[WrOutput]),
      .w_pop          (wr_w_pop[WrOutput]),
      .w_valid        (wr_w_valid[WrOutput]),
      .w_data         (wr_w_data[WrOutput]),
      .w_strb         (wr_w_strb[WrOutput]),
      .resp_valid     (wr_resp_valid[WrOutput]),
      .resp_slot      (b_id[0]),
      .resp_error     (b_error),
      .slot_count     (wr_slot_count[WrOutput]),
      .slot_retired   (wr_slot_retired[WrOutput])
  );

  wk_dma_wr_client #(
      .FifoDepth(WriteFifoDepth),
      .IdBursts (WrIdBursts)
  ) u_wr_record (
      .clk            (clk),
      .rst_n          (rst_n),
      .client         (wr_record),
      .burst_valid    (wr_burst_valid[WrRecord]),
      .burst_drop     (wr_burst_drop[WrRecord]),
      .burst_beat_addr(wr_burst_beat_addr[WrRecord]),
      .burst_len      (wr_burst_len[WrRecord]),
      .burst_slot     (wr_burst_slot[WrRecord]),
      .burst_grant    (wr_burst_grant[WrRecord]),
      .w_pop          (wr_w_pop[WrRecord]),
      .w_valid        (wr_w_valid[WrRecord]),
      .w_data         (wr_w_data[WrRecord]),
      .w_strb         (wr_w_strb[WrRecord]),
      .resp_valid     (wr_resp_valid[WrRecord]),
      .resp_slot      (b_id[0]),
      .resp_error     (b_error),
      .slot_count     (wr_slot_count[WrRecord]),
      .slot_retired   (wr_slot_retired[WrRecord])
  );

  wk_dma_wr_client #(
      .FifoDepth(WriteFifoDepth),
      .IdBursts (WrIdBursts)
  ) u_wr_encoded (
      .clk            (clk),
      .rst_n          (rst_n),
      .client         (wr_encoded),
      .burst_valid    (wr_burst_valid[WrEncoded]),
      .burst_drop     (wr_burst_drop[WrEncoded]),
      .burst_beat_addr(wr_burst_beat_addr[WrEncoded]),
      .burst_len      (wr_burst_len[WrEncoded]),
      .burst_slot     (wr_burst_slot[WrEncoded]),
      .burst_grant    (wr_burst_grant[WrEncoded]),
      .w_pop          (wr_w_pop[WrEncoded]),
      .w_valid        (wr_w_valid[WrEncoded]),
      .w_data         (wr_w_data[WrEncoded]),
      .w_strb         (wr_w_strb[WrEncoded]),
      .resp_valid     (wr_resp_valid[WrEncoded]),
      .resp_slot      (b_id[0]),
      .resp_error     (b_error),
      .slot_count     (wr_slot_count[WrEncoded]),
      .slot_retired   (wr_slot_retired[WrEncoded])
  );

  wk_dma_wr_client #(
      .FifoDepth(WriteFifoDepth),
      .IdBursts (WrIdBursts)
  ) u_wr_soft (
      .clk            (clk),
      .rst_n          (rst_n),
      .client         (wr_soft),
      .burst_valid    (wr_burst_valid[WrSoft]),
      .burst_drop     (wr_burst_drop[WrSoft]),
      .burst_beat_addr(wr_burst_beat_addr[WrSoft]),
      .burst_len      (wr_burst_len[WrSoft]),
      .burst_slot     (wr_burst_slot[WrSoft]),
      .burst_grant    (wr_burst_grant[WrSoft]),
      .w_pop          (wr_w_pop[WrSoft]),
      .w_valid        (wr_w_valid[WrSoft]),
      .w_data         (wr_w_data[WrSoft]),
      .w_strb         (wr_w_strb[WrSoft]),
      .resp_valid     (wr_resp_valid[WrSoft]),
      .resp_slot      (b_id[0]),
      .resp_error     (b_error),
      .slot_count     (wr_slot_count[WrSoft]),
      .slot_retired   (wr_slot_retired[WrSoft])
  );

  // The selects by client index are padded to a power of two, so that every code of the
  // index, the arbiter's idle one included, reads a defined value
  for (genvar client = NumWrClients; client < WrSlots; client++) begin : g_wr_unused
    assign wr_burst_drop[client] = 1'b0;
    assign wr_burst_beat_addr[client] = '0;
    assign wr_burst_len[client] = '0;
    assign wr_burst_slot[client] = 1'b0;
    assign wr_w_valid[client] = 1'b0;
    assign wr_w_data[client] = '0;
    assign wr_w_strb[client] = '0;
  end

  // AW arbitration on registered budget flags, drops need only a place in the W order
  logic [WrCountWidth-1:0] wr_outstanding;
  logic [WrCountWidth-1:0] wr_outstanding_next;
  logic [WrCountWidth-1:0] wr_shared;
  logic [WrCountWidth-1:0] wr_shared_next;
  logic wr_room;
  logic wr_shared_room;
  logic [WrSlots-1:0] aw_request;
  logic aw_room;
  logic aw_grant_valid;
  logic [WrClientWidth-1:0] aw_grant_index;
  logic aw_load;
  logic aw_shared_load;
  logic b_done;
  logic b_shared_done;
  logic order_push_ready;

  assign aw_room = !axi.awvalid || axi.awready;

  always_comb begin
    aw_request = '0;
    for (int client = 0; client < NumWrClients; client++) begin
      aw_request[client] = wr_burst_valid[client] && order_push_ready && (wr_burst_drop[client]
          || (aw_room && wr_room && ((client == WrCpl) || wr_shared_room)));
    end
  end

  wk_dma_rr_arb #(
      .Requesters(WrSlots)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (aw_request),
      .advance    (aw_grant_valid),
      .grant_valid(aw_grant_valid),
      .grant_index(aw_grant_index)
  );

  assign aw_load = aw_grant_valid && !wr_burst_drop[aw_grant_index];

  always_comb begin
    for (int client = 0; client < NumWrClients; client++) begin
      wr_burst_grant[client] = aw_grant_valid && (int'(aw_grant_index) == client);
    end
  end

  // AW channel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.awvalid <= 1'b0;
    end else if (aw_load) begin
      axi.awvalid <= 1'b1;
    end else if (axi.awready) begin
      axi.awvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      axi.awid   <= {aw_grant_index, wr_burst_slot[aw_grant_index]};
      axi.awaddr <= {wr_burst_beat_addr[aw_grant_index], LaneWidth'(0)};
      axi.awlen  <= 8'(wr_burst_len[aw_grant_index]);
    end
  end

  assign axi.awsize = 3'(LaneWidth);
  assign axi.awburst = BurstIncr;
  assign axi.awlock = 1'b0;
  assign axi.awcache = CacheModifiable;
  assign axi.awprot = '0;

  // Bursts on the bus, counted until their response, all and shared
  assign b_done = axi.bvalid && axi.bready;
  assign b_shared_done = b_done && (int'(axi.bid[AxiIdWidth-1:1]) != WrCpl);
  assign aw_shared_load = aw_load && (int'(aw_grant_index) != WrCpl);
  assign wr_outstanding_next = wr_outstanding + WrCountWidth'(aw_load) - WrCountWidth'(b_done);
  assign wr_shared_next = wr_shared + WrCountWidth'(aw_shared_load) - WrCountWidth'(b_shared_done);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_outstanding <= '0;
      wr_shared <= '0;
      wr_room <= 1'b1;
      wr_shared_room <= 1'b1;
    end else begin
      wr_outstanding <= wr_outstanding_next;
      wr_shared <= wr_shared_next;
      wr_room <= (wr_outstanding_next < WrLimit);
      wr_shared_room <= (wr_shared_next < WrSharedLimit);
    end
  end

  // W order, one entry per granted burst
  logic order_valid;
  logic order_pop;
  logic [WrClientWidth-1:0] order_client;
  logic [BurstLenWidth-1:0] order_len;
  logic order_drop;
  logic [BurstLenWidth-1:0] w_beat;
  logic w_room;
  logic w_advance;
  logic w_last;

  /* verilator lint_off PINCONNECTEMPTY */
  wk_fifo #(
      .Width(OrderWidth),
      .Depth(OrderDepth)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(aw_grant_valid),
      .push_ready(order_push_ready),
      .push_data ({aw_grant_index, wr_burst_len[aw_grant_index], wr_burst_drop[aw_grant_index]}),
      .pop_valid (order_valid),
      .pop_ready (order_pop),
      .pop_data  ({order_client, order_len, order_drop}),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // W engine, a drop pops its beats without driving the bus
  assign w_room = !axi.wvalid || axi.wready;
  assign w_advance = order_valid && wr_w_valid[order_client] && (order_drop || w_room);
  assign w_last = (w_beat == order_len);
  assign order_pop = w_advance && w_last;

  always_comb begin
    for (int client = 0; client < NumWrClients; client++) begin
      wr_w_pop[client] = w_advance && (int'(order_client) == client);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat <= '0;
    end else if (w_advance) begin
      w_beat <= w_last ? '0 : w_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.wvalid <= 1'b0;
    end else if (w_advance && !order_drop) begin
      axi.wvalid <= 1'b1;
    end else if (axi.wready) begin
      axi.wvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_advance && !order_drop) begin
      axi.wdata <= wr_w_data[order_client];
      axi.wstrb <= wr_w_strb[order_client];
      axi.wlast <= w_last;
    end
  end

  // B channel, always ready, one register stage before the clients
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      axi.bready <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      axi.bready <= 1'b1;
      b_valid <= axi.bvalid && axi.bready;
    end
  end

  always_ff @(posedge clk) begin
    if (axi.bvalid && axi.bready) begin
      b_id <= axi.bid;
      b_error <= axi.bresp[1];
    end
  end

  always_comb begin
    for (int client = 0; client < NumWrClients; client++) begin
      wr_resp_valid[client] = b_valid && (int'(b_id[AxiIdWidth-1:1]) == client);
    end
  end

  // Abandoned writes, bursts of retired IDs still waiting for a response
  logic [AbandonWidth-1:0] abandoned_sum;

  always_comb begin
    abandoned_sum = '0;
    for (int client = 0; client < NumWrClients; client++) begin
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (wr_slot_retired[client][slot]) begin
          abandoned_sum = abandoned_sum + wr_slot_count[client][slot];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_abandoned <= '0;
    end else begin
      wr_abandoned <= abandoned_sum;
    end
  end
endmodule
