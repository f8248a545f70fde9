// AXI and client checks bound into every wk_dma
bind wk_dma wk_axi_checker #(
    .IdWidth   (wk_pkg::AxiIdWidth),
    .AddrWidth (wk_pkg::AddrWidth),
    .DataWidth (wk_pkg::AxiDataWidth),
    .BlockBytes(wk_pkg::BurstBytes),
    .MaxBeats  (wk_pkg::MaxBurstBeats),
    .MaxReads  (wk_pkg::MaxReadsOutstanding),
    .MaxWrites (wk_pkg::MaxWritesOutstanding)
) u_axi_check (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid   (axi.awid),
    .awaddr (axi.awaddr),
    .awlen  (axi.awlen),
    .awsize (axi.awsize),
    .awburst(axi.awburst),
    .wvalid (axi.wvalid),
    .wready (axi.wready),
    .wdata  (axi.wdata),
    .wstrb  (axi.wstrb),
    .wlast  (axi.wlast),
    .bvalid (axi.bvalid),
    .bready (axi.bready),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid   (axi.arid),
    .araddr (axi.araddr),
    .arlen  (axi.arlen),
    .arsize (axi.arsize),
    .arburst(axi.arburst),
    .rvalid (axi.rvalid),
    .rready (axi.rready),
    .rlast  (axi.rlast)
);

bind wk_dma wk_dma_client_checker u_client_check_0 (
    .clk  (clk),
    .rst_n(rst_n),
    .rd   (rd_desc),
    .wr   (wr_cpl)
);

bind wk_dma wk_dma_client_checker u_client_check_1 (
    .clk  (clk),
    .rst_n(rst_n),
    .rd   (rd_record),
    .wr   (wr_output)
);

bind wk_dma wk_dma_client_checker u_client_check_2 (
    .clk  (clk),
    .rst_n(rst_n),
    .rd   (rd_llr),
    .wr   (wr_record)
);

bind wk_dma wk_dma_client_checker u_client_check_3 (
    .clk  (clk),
    .rst_n(rst_n),
    .rd   (rd_payload),
    .wr   (wr_encoded)
);

bind wk_dma wk_dma_wr_checker #(
    .Client(wk_pkg::WrCpl)
) u_wr_check_0 (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr     (wr_cpl),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid   (axi.awid),
    .bvalid (axi.bvalid),
    .bready (axi.bready),
    .bid    (axi.bid),
    .bresp  (axi.bresp)
);

bind wk_dma wk_dma_wr_checker #(
    .Client(wk_pkg::WrOutput)
) u_wr_check_1 (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr     (wr_output),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid   (axi.awid),
    .bvalid (axi.bvalid),
    .bready (axi.bready),
    .bid    (axi.bid),
    .bresp  (axi.bresp)
);

bind wk_dma wk_dma_wr_checker #(
    .Client(wk_pkg::WrRecord)
) u_wr_check_2 (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr     (wr_record),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid   (axi.awid),
    .bvalid (axi.bvalid),
    .bready (axi.bready),
    .bid    (axi.bid),
    .bresp  (axi.bresp)
);

bind wk_dma wk_dma_wr_checker #(
    .Client(wk_pkg::WrEncoded)
) u_wr_check_3 (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr     (wr_encoded),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid   (axi.awid),
    .bvalid (axi.bvalid),
    .bready (axi.bready),
    .bid    (axi.bid),
    .bresp  (axi.bresp)
);

bind wk_dma wk_dma_wr_checker #(
    .Client(wk_pkg::WrSoft)
) u_wr_check_4 (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr     (wr_soft),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid   (axi.awid),
    .bvalid (axi.bvalid),
    .bready (axi.bready),
    .bid    (axi.bid),
    .bresp  (axi.bresp)
);

bind wk_dma wk_dma_budget_checker u_budget_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .arvalid       (axi.arvalid),
    .arready       (axi.arready),
    .arid          (axi.arid),
    .rvalid        (axi.rvalid),
    .rready        (axi.rready),
    .rid           (axi.rid),
    .rlast         (axi.rlast),
    .awvalid       (axi.awvalid),
    .awready       (axi.awready),
    .awid          (axi.awid),
    .bvalid        (axi.bvalid),
    .bready        (axi.bready),
    .bid           (axi.bid),
    .rd_burst_valid(rd_burst_valid),
    .rd_burst_grant(rd_burst_grant),
    .wr_burst_valid(wr_burst_valid),
    .wr_burst_drop (wr_burst_drop[wk_pkg::NumWrClients-1:0]),
    .wr_burst_grant(wr_burst_grant),
    .rd_outstanding(rd_outstanding),
    .rd_shared     (rd_shared),
    .rd_room       (rd_room),
    .rd_shared_room(rd_shared_room),
    .wr_outstanding(wr_outstanding),
    .wr_shared     (wr_shared),
    .wr_room       (wr_room),
    .wr_shared_room(wr_shared_room)
);
