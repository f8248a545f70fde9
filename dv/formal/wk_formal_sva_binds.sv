// Checker bindings of the units under proof, for the SVA harness
bind wk_fifo wk_fifo_sva #(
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
