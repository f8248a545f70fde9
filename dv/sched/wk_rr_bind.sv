// Checker bind of the rate recovery unit
bind wk_rate_recovery wk_rr_checker #(
    .QueueBytes     (QueueBytes),
    .QueueCountWidth(QueueCountWidth),
    .CountWidth     (CountWidth)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .idle            (state == StIdle),
    .queue_count     (queue_count),
    .chunk_valid     (chunk_valid),
    .chunk_take      (chunk_take),
    .chunk_group_last(chunk_group_last),
    .chunk_buf       (chunk_buf),
    .walk_advance    (!walk_hold && walk_active),
    .walk_in_tail    (walk_in_tail),
    .walk_fill_buf   (walk_fill_buf),
    .buf_claimed     (buf_claimed),
    .req_valid       (llr_rd.req_valid),
    .req_ready       (llr_rd.req_ready),
    .req_addr        (llr_rd.req_addr),
    .req_len         (llr_rd.req_len),
    .load_done       (load.done),
    .llr_valid       (llr_wr.valid),
    .tail_valid      (llr_wr.tail_valid)
);
