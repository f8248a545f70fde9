// Checker bind of the output drain
bind wk_iter_drain wk_iter_drain_chk u_drain_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .drain_valid(drain_valid),
    .req_sent   (req_sent),
    .waiting    (waiting),
    .waiting_ctx(waiting_ctx),
    .drain_ctx  (drain_job.ctx),
    .req_valid  (out_wr.req_valid),
    .req_ready  (out_wr.req_ready),
    .req_abort  (drain_hit),
    .busy       (out_wr.busy)
);
