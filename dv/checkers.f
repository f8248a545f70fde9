dv/checkers/wk_llr_mem_chk.sv
dv/checkers/wk_il_agen_chk.sv
dv/checkers/wk_mem_binds.sv
dv/regs/wk_regs_queues_checker.sv
dv/regs/wk_regs_queues_bind.sv
dv/dma/wk_axi_checker.sv
dv/dma/wk_dma_client_checker.sv
dv/dma/wk_dma_budget_checker.sv
dv/dma/wk_dma_wr_checker.sv
dv/dma/wk_dma_bind.sv
dv/sched/wk_sched_checker.sv
dv/sched/wk_sched_fetch_checker.sv
dv/sched/wk_sched_wdog_checker.sv
dv/formal/wk_sched_own_track.sv
dv/formal/wk_sched_own_sva.sv
dv/sched/wk_sched_bind.sv
dv/sched/wk_rr_checker.sv
dv/sched/wk_rr_combine_checker.sv
dv/sched/wk_rr_soft_checker.sv
dv/sched/wk_rr_bind.sv
dv/sb/wk_softbuf_checker.sv
dv/sb/wk_softbuf_bind.sv
dv/enc/wk_enc_checker.sv
dv/enc/wk_enc_bind.sv
dv/deccore/wk_iter_ctrl_checker.sv
dv/deccore/wk_iter_ctrl_bind.sv
dv/checkers/wk_iter_drain_chk.sv
dv/checkers/wk_iter_drain_bind.sv
dv/siso/wk_siso_array_chk.sv
dv/siso/wk_siso_array_bind.sv
dv/top/wk_top_probe_bind.sv
