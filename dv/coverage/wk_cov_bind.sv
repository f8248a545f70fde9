// Cover points bound into the top level of the coverage build
bind wk_fec wk_cov_points #(
    .NumSiso(NumSiso)
) u_cov_points (
    .clk(clk),
    .rst_n(rst_n),
    .cpl_valid(cpl.valid),
    .cpl_ready(cpl.ready),
    .cpl_record(cpl.record),
    .fetch_valid(fetch.valid),
    .fetch_ready(fetch.ready),
    .fetch_qid(fetch.qid),
    .eligible(u_regs_queues.eligible),
    .strict(u_regs_queues.strict),
    .ctx_all_busy(!u_sched.any_free),
    .cq_no_room({
      u_regs_queues.g_queue[3].u_queue.cq_prod_next == u_regs_queues.g_queue[3].u_queue.cq_cons,
      u_regs_queues.g_queue[2].u_queue.cq_prod_next == u_regs_queues.g_queue[2].u_queue.cq_cons,
      u_regs_queues.g_queue[1].u_queue.cq_prod_next == u_regs_queues.g_queue[1].u_queue.cq_cons,
      u_regs_queues.g_queue[0].u_queue.cq_prod_next == u_regs_queues.g_queue[0].u_queue.cq_cons
    }),
    .head_full(u_regs_queues.head_full),
    .reset_start_busy({
      u_regs_queues.g_queue[3].u_queue.reset_start && (u_regs_queues.inflight[3] != '0),
      u_regs_queues.g_queue[2].u_queue.reset_start && (u_regs_queues.inflight[2] != '0),
      u_regs_queues.g_queue[1].u_queue.reset_start && (u_regs_queues.inflight[1] != '0),
      u_regs_queues.g_queue[0].u_queue.reset_start && (u_regs_queues.inflight[0] != '0)
    }),
    .qreset_req(qctl.qreset_req),
    .cause_set({
      u_regs_queues.g_queue[3].u_queue.cause_set,
      u_regs_queues.g_queue[2].u_queue.cause_set,
      u_regs_queues.g_queue[1].u_queue.cause_set,
      u_regs_queues.g_queue[0].u_queue.cause_set
    }),
    .block_idle(qctl.idle),
    .load_start_valid(load.start_valid),
    .load_start_ready(load.start_ready),
    .load_job(load.job),
    .load_abort(load.abort),
    .load_busy(load.busy),
    .dec_start_valid(dec.start_valid),
    .dec_start_ready(dec.start_ready),
    .dec_job(dec.job),
    .dec_abort_valid(dec.abort_valid),
    .dec_busy(dec.busy),
    .pass_start(u_iter_ctrl.pass_start),
    .odd_stop(u_iter_ctrl.odd_stop),
    .even_stop(u_iter_ctrl.even_stop),
    .hi_start(mem_ctl.hi_start),
    .serialize(mem_ctl.serialize),
    .interleaved(mem_ctl.interleaved),
    .conflict(mem_ctl.conflict),
    .commit_write(u_il_agen.u_table.commit_write),
    .commit_ok(u_il_agen.u_table.commit_record.ok),
    .commit_cf(u_il_agen.u_table.commit_record.cf),
    .rvalid(m_axi_rvalid),
    .rresp(m_axi_rresp),
    .bvalid(m_axi_bvalid),
    .bresp(m_axi_bresp),
    .desc_abort(rd_desc.abort),
    .llr_abort(rd_llr.abort),
    .output_abort(wr_output.abort),
    .llr_spare_id(rd_llr.req_valid && rd_llr.req_ready && (u_dma.u_rd_llr.slot_retired != '0)),
    .desc_spare_id(rd_desc.req_valid && rd_desc.req_ready && (u_dma.u_rd_desc.slot_retired != '0)),
    .wr_abandoned(wr_abandoned),
    .fetch_index(fetch.index),
    .fetch_done(fetch.done),
    .fetch_done_qid(fetch.done_qid),
    .cpl_qid(cpl.qid),
    .cpl_index(cpl.index),
    .load_done(load.done),
    .load_done_status(load.done_status),
    .load_done_discarded(load.done_discarded),
    .record_beat(rd_record.dat_valid && rd_record.dat_ready && !rd_record.dat_error),
    .record_beat_bytes(rd_record.dat_count),
    .wb_start_valid(wb.start_valid),
    .wb_start_ready(wb.start_ready),
    .wb_abort(wb.abort),
    .wb_done(wb.done),
    .wb_done_status(wb.done_status),
    .enc_result_valid(enc.result_valid),
    .enc_result_ready(enc.result_ready),
    .enc_result_status(enc.result_status),
    .enc_busy(enc.slot_busy != '0),
    .rd_state(u_softbuf.u_read.state),
    .rd_abort(sb.rd_abort),
    .rec_req_ready(rd_record.req_ready),
    .rr_state(u_rate_recovery.state),
    .rr_abort_seen(u_rate_recovery.abort_seen),
    .wb_state(u_softbuf.u_write.state),
    .wb_stopping(u_softbuf.u_write.stopping),
    .ro_valid(sb.ro_valid),
    .ro_ready(sb.ro_ready),
    .ro_accepted(u_softbuf.u_write.ro_accepted),
    .wb_req_valid(wr_record.req_valid),
    .wb_req_ready(wr_record.req_ready),
    // A loaded job (CtxReady, code 4) flushed before the decoder is offered it
    .ready_flushed(|(u_sched.ctx_flush & {
      u_sched.ctx_state[7] == 4'd4 && !(dec.start_valid && dec.job.ctx == 3'd7),
      u_sched.ctx_state[6] == 4'd4 && !(dec.start_valid && dec.job.ctx == 3'd6),
      u_sched.ctx_state[5] == 4'd4 && !(dec.start_valid && dec.job.ctx == 3'd5),
      u_sched.ctx_state[4] == 4'd4 && !(dec.start_valid && dec.job.ctx == 3'd4),
      u_sched.ctx_state[3] == 4'd4 && !(dec.start_valid && dec.job.ctx == 3'd3),
      u_sched.ctx_state[2] == 4'd4 && !(dec.start_valid && dec.job.ctx == 3'd2),
      u_sched.ctx_state[1] == 4'd4 && !(dec.start_valid && dec.job.ctx == 3'd1),
      u_sched.ctx_state[0] == 4'd4 && !(dec.start_valid && dec.job.ctx == 3'd0)
    })),
    // Record-write timeout of a job still in CtxOutput (code 6)
    .wb_timeout_draining(u_sched.wb_wdog_hit && u_sched.ctx_state[u_sched.wb_ctx] == 4'd6 &&
                         !u_sched.ctx_abort_dec[u_sched.wb_ctx] && !u_sched.wb_dec_result),
    .fetch_state(u_sched.u_fetch.state),
    .fetch_qreset(qctl.qreset_req[u_sched.u_fetch.qid]),
    .enc_start_valid(enc.start_valid),
    .enc_start_ready(enc.start_ready),
    .enc_job(enc.job),
    // Code of the decoder's job, held from its start to the next job's
    .dec_code(mem_ctl.code),
    .siso_hi_start(siso_ctl.hi_start),
    .siso_code(siso_ctl.code),
    .siso_seg_len(siso_ctl.seg_len),
    // Decoder 0 takes its start alpha, and the last decoder the start beta of its last
    // sub-window, from the ring of the previous iteration
    .db_ring_alpha(u_siso_array.adv && u_siso_array.db_q && !u_siso_array.first_iter_q &&
                   u_siso_array.fwd_q[wk_siso_pkg::FwdAcsStage].valid &&
                   u_siso_array.fwd_q[wk_siso_pkg::FwdAcsStage].first),
    .db_ring_beta(u_siso_array.adv && u_siso_array.db_q && !u_siso_array.first_iter_q &&
                  u_siso_array.beta_take && u_siso_array.bwd_q[1].last_window),
    // Read data that the decoders take, with the a-priori values of 10, 01 and 11
    .apr_read(siso_mem.rd_data_valid && !siso_mem.stall && u_siso_array.db_q),
    .apr(siso_mem.rd_apr),
    .apr11(siso_mem.rd_apr11),
    .walk_issue(u_il_agen.u_rd_walk.issue),
    .walk_db(u_il_agen.u_rd_walk.db),
    .walk_interleaved(u_il_agen.u_rd_walk.interleaved),
    .walk_odd(u_il_agen.u_rd_walk.pair[0]),
    // A record header that matches the job in all but its CODE flag
    .hdr_code_only(u_softbuf.u_read.header_take && !rd_record.dat_error &&
                   u_softbuf.u_read.hdr_magic == wk_pkg::SbMagic &&
                   u_softbuf.u_read.hdr_pid == u_softbuf.u_read.job_pid &&
                   u_softbuf.u_read.hdr_flags == (u_softbuf.u_read.job_flags ^ 2'b10) &&
                   u_softbuf.u_read.hdr_k == 16'(u_softbuf.u_read.job_k) &&
                   u_softbuf.u_read.hdr_seq == u_softbuf.u_read.job_seq),
    .commit_bank(u_il_agen.u_table.commit_db),
    .siso_job_start(siso_ctl.job_start),
    .siso_log_map(siso_ctl.log_map)
);
