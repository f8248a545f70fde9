rtl/pkg/wk_pkg.sv
rtl/if/wk_axil_if.sv
rtl/if/wk_axi_if.sv
rtl/if/wk_dma_rd_if.sv
rtl/if/wk_dma_wr_if.sv
rtl/if/wk_fetch_if.sv
rtl/if/wk_cpl_if.sv
rtl/if/wk_qctl_if.sv
rtl/if/wk_tbl_if.sv
rtl/if/wk_load_if.sv
rtl/if/wk_dec_if.sv
rtl/if/wk_wb_if.sv
rtl/if/wk_enc_if.sv
rtl/if/wk_sb_if.sv
rtl/if/wk_llr_rb_if.sv
rtl/if/wk_llr_wr_if.sv
rtl/if/wk_siso_ctl_if.sv
rtl/if/wk_siso_mem_if.sv
rtl/if/wk_mem_ctl_if.sv
rtl/if/wk_route_if.sv
rtl/common/wk_fifo.sv
-f rtl/regs/regs.f
-f rtl/dma/dma.f
-f rtl/sched/sched.f
-f rtl/rr/rr.f
-f rtl/sb/sb.f
-f rtl/enc/enc.f
-f rtl/il/il.f
-f rtl/mem/mem.f
-f rtl/siso/siso.f
-f rtl/iter/iter.f
rtl/top/wk_fec.sv
