// Soft-buffer manager: reads the HARQ record of a combining load and writes the record of
// a failed HARQ decode back. The two directions run independently on their own DMA
// clients, so a write-back can drain while the next job reads its own record.
module wk_softbuf
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    wk_wb_if.unit       wb,
    wk_sb_if.sb         sb,
    wk_dma_rd_if.client rec_rd,
    wk_dma_wr_if.client rec_wr
);
  wk_sb_read u_read (
      .clk   (clk),
      .rst_n (rst_n),
      .base  (cfg.sb_base),
      .stride(cfg.sb_stride),
      .sb    (sb),
      .rec_rd(rec_rd)
  );

  wk_sb_write u_write (
      .clk   (clk),
      .rst_n (rst_n),
      .base  (cfg.sb_base),
      .stride(cfg.sb_stride),
      .wb    (wb),
      .sb    (sb),
      .rec_wr(rec_wr)
  );
endmodule
