// Checker bind of the soft-buffer manager
bind wk_softbuf wk_softbuf_checker u_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .wb     (wb),
    .sb     (sb),
    .rec_rd (rec_rd),
    .rec_wr (rec_wr),
    .wb_idle(!wb.busy),
    .rd_idle(!sb.rd_busy)
);
