// Checker binds of the rate recovery unit and its LLR source
bind wk_rate_recovery wk_rr_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .idle            (state == StIdle),
    .chunk_valid     (chunk_valid),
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
    .req_busy        (llr_rd.busy),
    .req_beat        (llr_rd.axi_beat || (combine && sb.rd_beat)),
    .req_abort       (abort_pending),
    .load_stopped    (abort_seen || failed || ro_halt),
    .waiting         (load.waiting),
    .load_done       (load.done),
    .llr_valid       (llr_wr.valid),
    .tail_valid      (llr_wr.tail_valid),
    .no_tail         (job_db),
    .readout         (readout),
    .running         (state == StRun),
    .half_full       (half_full),
    .load_start_ready(load.start_ready),
    .ro_valid        (sb.ro_valid),
    .ro_ready        (sb.ro_ready),
    .ro_done         (sb.ro_done),
    .wb_valid        (sb.wb_valid),
    .wb_ready        (sb.wb_ready),
    .wb_last         (sb.wb_last),
    .rb_valid        (llr_rb.valid)
);

bind wk_rr_combine wk_rr_combine_checker #(
    .QueueBytes     (QueueBytes),
    .QueueCountWidth(QueueCountWidth),
    .CountWidth     (CountWidth)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .queue_count(queue_count),
    .chunk_valid(chunk_valid && burst_on),
    .chunk_take (chunk_take),
    .readout    (readout),
    .combine    (combine),
    .running    (run),
    .rec_count  (rec_count),
    .rec_take   (rec_take),
    .chunk_npos (chunk_npos),
    .rec_valid  (rec_valid),
    .rec_ready  (rec_ready)
);

bind wk_rr_soft wk_rr_soft_checker #(
    .QueueBytes(QueueBytes),
    .FillWidth (FillWidth)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .pending   (pending),
    .stopping  (stopping),
    .abort     (abort),
    .fill      (fill),
    .pop       (pop),
    .word_bytes(word_bytes),
    .dma       (dma),
    .req_addr  (dma.req_addr),
    .req_len   (dma.req_len),
    .dat_count (dma.dat_count)
);
