// Checker binding of wk_siso_array
bind wk_siso_array wk_siso_array_chk #(
    .NumSiso  (NumSiso),
    .PairWidth(PairWidth)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (ctl.job_start),
    .hi_start      (ctl.hi_start),
    .code          (ctl.code),
    .seg_len       (ctl.seg_len),
    .hi_done       (ctl.hi_done),
    .abort         (ctl.abort),
    .busy          (ctl.busy),
    .stall         (smem.stall),
    .rd_valid      (smem.rd_valid),
    .rd_pair       (smem.rd_pair),
    .rd_data_valid (smem.rd_data_valid),
    .wr_valid      (smem.wr_valid),
    .wr_pair       (smem.wr_pair),
    .wr_ext        (smem.wr_ext),
    .wr_dec        (smem.wr_dec),
    .wr_oth        (smem.wr_oth),
    .rd_expected   (bwd_q[wk_pkg::SisoRdLatency].valid),
    .bound_rd      (beta_rd),
    .bound_wr      (beta_store_q),
    .rev_write     (bwd_q[wk_siso_pkg::BwdDelay].valid),
    .rev_write_half(bwd_q[wk_siso_pkg::BwdDelay].window[0]),
    .rev_read      (fwd_q[0].valid),
    .rev_read_half (fwd_q[0].window[0])
);
