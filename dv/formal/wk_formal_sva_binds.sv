// Checker bindings of the units under proof, for the SVA harness

// The FIFO checker assumes that its two marked values are each pushed once
// per flush, which only the FIFO harness guarantees, so it is bound there and
// not to the FIFOs inside the DMA.
bind tb_formal_fifo wk_fifo_sva #(
    .Width    (Width),
    .Depth    (Depth),
    .FirstTag (Width'(5)),
    .SecondTag(Width'(10))
) u_fifo_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);

bind wk_cpl_slots wk_cpl_slots_sva #(
    .SlotsPerQueue(SlotsPerQueue)
) u_cpl_slots_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .reserve_valid(reserve_valid),
    .reserve_qid  (reserve_qid),
    .reserve_index(reserve_index),
    .cpl_valid    (cpl.valid),
    .cpl_ready    (cpl.ready),
    .cpl_qid      (cpl.qid),
    .cpl_record   (cpl.record),
    .retire       (retire),
    .drop         (drop),
    .inflight     (inflight),
    .head_full    (head_full),
    .head_record  (head_record)
);

bind wk_queue_arb wk_queue_arb_sva #(
    .MaxWeight(4)
) u_queue_arb_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .eligible     (eligible),
    .strict       (strict),
    .weight       (weight),
    .desc_addr    (desc_addr),
    .dq_head      (dq_head),
    .fetch_valid  (fetch.valid),
    .fetch_ready  (fetch.ready),
    .fetch_qid    (fetch.qid),
    .fetch_addr   (fetch.addr),
    .fetch_index  (fetch.index),
    .pop          (pop),
    .offer_pending(offer_pending)
);

bind wk_dma wk_dma_rd_sva #(
    .Entries(4)
) u_dma_rd_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid({rd_payload.req_valid, rd_llr.req_valid, rd_record.req_valid, rd_desc.req_valid}),
    .req_ready({rd_payload.req_ready, rd_llr.req_ready, rd_record.req_ready, rd_desc.req_ready}),
    .req_addr ({rd_payload.req_addr, rd_llr.req_addr, rd_record.req_addr, rd_desc.req_addr}),
    .req_len  ({rd_payload.req_len, rd_llr.req_len, rd_record.req_len, rd_desc.req_len}),
    .abort    ({rd_payload.abort, rd_llr.abort, rd_record.abort, rd_desc.abort}),
    .dat_valid({rd_payload.dat_valid, rd_llr.dat_valid, rd_record.dat_valid, rd_desc.dat_valid}),
    .dat_ready({rd_payload.dat_ready, rd_llr.dat_ready, rd_record.dat_ready, rd_desc.dat_ready}),
    .dat_data ({rd_payload.dat_data, rd_llr.dat_data, rd_record.dat_data, rd_desc.dat_data}),
    .dat_count({rd_payload.dat_count, rd_llr.dat_count, rd_record.dat_count, rd_desc.dat_count}),
    .dat_last ({rd_payload.dat_last, rd_llr.dat_last, rd_record.dat_last, rd_desc.dat_last}),
    .dat_error({rd_payload.dat_error, rd_llr.dat_error, rd_record.dat_error, rd_desc.dat_error}),
    .arvalid  (axi.arvalid),
    .arready  (axi.arready),
    .arid     (axi.arid),
    .araddr   (axi.araddr),
    .arlen    (axi.arlen),
    .rvalid   (axi.rvalid),
    .rready   (axi.rready),
    .rid      (axi.rid),
    .rresp    (axi.rresp),
    .rlast    (axi.rlast)
);

bind wk_dma wk_dma_wr_sva #(
    .Entries(MaxWritesOutstanding)
) u_dma_wr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid({
      wr_soft.req_valid,
      wr_encoded.req_valid,
      wr_record.req_valid,
      wr_output.req_valid,
      wr_cpl.req_valid
    }),
    .req_ready({
      wr_soft.req_ready,
      wr_encoded.req_ready,
      wr_record.req_ready,
      wr_output.req_ready,
      wr_cpl.req_ready
    }),
    .req_addr({
      wr_soft.req_addr, wr_encoded.req_addr, wr_record.req_addr, wr_output.req_addr, wr_cpl.req_addr
    }),
    .req_len({
      wr_soft.req_len, wr_encoded.req_len, wr_record.req_len, wr_output.req_len, wr_cpl.req_len
    }),
    .abort({wr_soft.abort, wr_encoded.abort, wr_record.abort, wr_output.abort, wr_cpl.abort}),
    .stop({wr_soft.stop, wr_encoded.stop, wr_record.stop, wr_output.stop, wr_cpl.stop}),
    .dat_valid({
      wr_soft.dat_valid,
      wr_encoded.dat_valid,
      wr_record.dat_valid,
      wr_output.dat_valid,
      wr_cpl.dat_valid
    }),
    .dat_ready({
      wr_soft.dat_ready,
      wr_encoded.dat_ready,
      wr_record.dat_ready,
      wr_output.dat_ready,
      wr_cpl.dat_ready
    }),
    .dat_count({
      wr_soft.dat_count,
      wr_encoded.dat_count,
      wr_record.dat_count,
      wr_output.dat_count,
      wr_cpl.dat_count
    }),
    .done({wr_soft.done, wr_encoded.done, wr_record.done, wr_output.done, wr_cpl.done}),
    .done_error({
      wr_soft.done_error,
      wr_encoded.done_error,
      wr_record.done_error,
      wr_output.done_error,
      wr_cpl.done_error
    }),
    .error({wr_soft.error, wr_encoded.error, wr_record.error, wr_output.error, wr_cpl.error}),
    .axi_beat({
      wr_soft.axi_beat, wr_encoded.axi_beat, wr_record.axi_beat, wr_output.axi_beat, wr_cpl.axi_beat
    }),
    .abandoned(wr_abandoned),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid(axi.awid),
    .awaddr(axi.awaddr),
    .awlen(axi.awlen),
    .wvalid(axi.wvalid),
    .wready(axi.wready),
    .wdata(axi.wdata),
    .wstrb(axi.wstrb),
    .wlast(axi.wlast),
    .bvalid(axi.bvalid),
    .bready(axi.bready),
    .bid(axi.bid),
    .bresp(axi.bresp)
);
