// Checker binds of the memories and the interleaver address generator
bind wk_llr_mem wk_llr_mem_chk u_llr_mem_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .advance      (advance),
    .rd_xfer      (rd_xfer),
    .rd_data_valid(d_valid),
    .rd_buf       (rd_buf),
    .rd_copy      (rd_copy),
    .a_valid      (a_valid),
    .a_buf        (a_buf),
    .a_half2      (a_half2),
    .w_valid      (w_valid),
    .w_split      (w_split),
    .w_copy       (w_copy),
    .rd_count     (rd_count),
    .wq_count     (wq_count),
    .chan_wr_req  (chan_wr_req),
    .chan_rd_req  (chan_rd_req),
    .soft_rd_req  (soft_rd_req),
    .soft_wr_req  (soft_wr_req),
    .soft_pl_req  (soft_pl_req),
    .code_db      (code_db),
    .w_db         (w_db),
    .ext11_rd_req (ext11_rd_req),
    .ext11_wr_req (ext11_wr_req)
);

bind wk_il_agen wk_il_agen_chk #(
    .NumSiso(NumSiso)
) u_il_agen_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .stall         (stall),
    .hi_interleaved(hi_interleaved),
    .hi_serialize  (hi_serialize),
    .hi_k          (hi_k),
    .hi_db         (hi_db),
    .entry         (cache_entry),
    .siso_rd_valid (smem.rd_valid),
    .siso_rd_pair  (smem.rd_pair),
    .siso_wr_valid (smem.wr_valid),
    .siso_wr_pair  (smem.wr_pair),
    .rd_valid      (route.rd_valid),
    .rd_addr       (route.rd_addr),
    .rd_odd        (route.rd_odd),
    .rd_split      (route.rd_split),
    .rd_sel        (route.rd_sel),
    .wr_valid      (route.wr_valid),
    .wr_addr       (route.wr_addr),
    .wr_odd        (route.wr_odd),
    .wr_split      (route.wr_split),
    .wr_sel        (route.wr_sel)
);
