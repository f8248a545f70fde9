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
rtl/regs/wk_axil_slave.sv
rtl/regs/wk_regs_global.sv
rtl/regs/wk_irq_coal.sv
rtl/regs/wk_queue_state.sv
rtl/regs/wk_queue_arb.sv
rtl/regs/wk_cpl_slots.sv
rtl/regs/wk_cpl_writer.sv
rtl/regs/wk_regs_queues.sv
rtl/dma/wk_dma_rr_arb.sv
rtl/dma/wk_dma_rd_fifo.sv
rtl/dma/wk_dma_rd_client.sv
rtl/dma/wk_dma_wr_client.sv
rtl/dma/wk_dma.sv
rtl/sched/wk_sched_pick.sv
rtl/sched/wk_sched_wdog.sv
rtl/sched/wk_sched_fetch.sv
rtl/sched/wk_sched_enc.sv
rtl/sched/wk_sched_wb.sv
rtl/sched/wk_sched_select.sv
rtl/sched/wk_sched.sv
rtl/rr/wk_rr_walk.sv
rtl/rr/wk_rr_store.sv
rtl/rr/wk_rr_bytes.sv
rtl/rr/wk_rr_pack.sv
rtl/rr/wk_rr_soft.sv
rtl/rr/wk_rr_combine.sv
rtl/rr/wk_rate_recovery.sv
rtl/sb/wk_sb_crc.sv
rtl/sb/wk_sb_addr.sv
rtl/sb/wk_sb_read.sv
rtl/sb/wk_sb_write.sv
rtl/sb/wk_softbuf.sv
rtl/enc/wk_enc_pkg.sv
rtl/enc/wk_enc_rows.sv
rtl/enc/wk_enc_store.sv
rtl/enc/wk_enc_load.sv
rtl/enc/wk_enc_perm.sv
rtl/enc/wk_enc_match.sv
rtl/enc/wk_encoder.sv
rtl/il/wk_il_default_pkg.sv
rtl/il/wk_il_table.sv
rtl/il/wk_il_setup.sv
rtl/il/wk_il_walk.sv
rtl/il/wk_il_agen.sv
rtl/mem/wk_xbar.sv
rtl/mem/wk_llr_mem.sv
rtl/siso/wk_siso_pkg.sv
rtl/siso/wk_siso_acs4.sv
rtl/siso/wk_siso_branch.sv
rtl/siso/wk_siso_llr.sv
rtl/siso/wk_siso.sv
rtl/siso/wk_siso_tail.sv
rtl/siso/wk_siso_bound.sv
rtl/siso/wk_siso_array.sv
rtl/iter/wk_iter_pkg.sv
rtl/iter/wk_iter_crc_weights.sv
rtl/iter/wk_iter_crc_lanes.sv
rtl/iter/wk_iter_store.sv
rtl/iter/wk_iter_drain.sv
rtl/iter/wk_iter_ctrl.sv
rtl/top/wk_fec.sv
rtl/common/wk_ram_1p.sv
rtl/common/wk_ram_1r1w.sv
