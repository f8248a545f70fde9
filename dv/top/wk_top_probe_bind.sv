// Connects the state probe of the top-level tests to wk_fec. Internal names only exist in the
// RTL, so this file stays out of the gate-level build.
module wk_top_probe
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NumQueues-1:0] qreset_req,
    input logic [NumCtx-1:0][3:0] ctx_state,
    input logic [NumCtx-1:0][QueueWidth-1:0] ctx_qid,
    input logic [NumCtx-1:0] ctx_flush,
    input logic load_start_valid,
    input logic load_start_ready,
    input logic load_done,
    input logic dec_start_valid,
    input logic [CtxWidth-1:0] dec_start_ctx,
    input logic dec_start_ready,
    input logic dec_released,
    input logic wb_start_valid,
    input logic wb_start_ready,
    input logic wb_wdog_hit,
    input logic [3:0] wb_ctx_state,
    input logic [CtxWidth-1:0] wb_ctx,
    input logic [NumCtx-1:0] ctx_abort_dec,
    input logic dec_result_valid,
    input logic [CtxWidth-1:0] dec_result_ctx,
    input logic out_busy,
    input logic out_pending,
    input logic [3:0] fetch_state,
    input logic [QueueWidth-1:0] fetch_qid,
    input logic desc_req_ready,
    input logic desc_beat,
    input logic desc_last,
    input logic [2:0] rd_state,
    input logic rd_abort,
    input logic rec_req_ready,
    input logic rec_beat,
    input logic rec_last,
    input logic [3:0] rr_state,
    input logic rr_abort_seen,
    input logic llr_beat,
    input logic [3:0] wb_state,
    input logic wb_stopping,
    input logic wb_ro_valid,
    input logic wb_ro_ready,
    input logic wb_ro_accepted,
    input logic wb_req_valid,
    input logic wb_req_ready
);
  wk_top_probe_if u_if (.clk(clk));

  assign u_if.rst_n = rst_n;
  assign u_if.qreset_req = qreset_req;
  assign u_if.ctx_state = ctx_state;
  assign u_if.ctx_qid = ctx_qid;
  assign u_if.ctx_flush = ctx_flush;
  assign u_if.load_start_valid = load_start_valid;
  assign u_if.load_start_ready = load_start_ready;
  assign u_if.load_done = load_done;
  assign u_if.dec_start_valid = dec_start_valid;
  assign u_if.dec_start_ctx = dec_start_ctx;
  assign u_if.dec_start_ready = dec_start_ready;
  assign u_if.dec_released = dec_released;
  assign u_if.wb_start_valid = wb_start_valid;
  assign u_if.wb_start_ready = wb_start_ready;
  assign u_if.wb_wdog_hit = wb_wdog_hit;
  assign u_if.wb_ctx_state = wb_ctx_state;
  assign u_if.wb_ctx = wb_ctx;
  assign u_if.ctx_abort_dec = ctx_abort_dec;
  assign u_if.dec_result_valid = dec_result_valid;
  assign u_if.dec_result_ctx = dec_result_ctx;
  assign u_if.out_busy = out_busy;
  assign u_if.out_pending = out_pending;
  assign u_if.fetch_state = fetch_state;
  assign u_if.fetch_qid = fetch_qid;
  assign u_if.desc_req_ready = desc_req_ready;
  assign u_if.desc_beat = desc_beat;
  assign u_if.desc_last = desc_last;
  assign u_if.rd_state = rd_state;
  assign u_if.rd_abort = rd_abort;
  assign u_if.rec_req_ready = rec_req_ready;
  assign u_if.rec_beat = rec_beat;
  assign u_if.rec_last = rec_last;
  assign u_if.rr_state = rr_state;
  assign u_if.rr_abort_seen = rr_abort_seen;
  assign u_if.llr_beat = llr_beat;
  assign u_if.wb_state = wb_state;
  assign u_if.wb_stopping = wb_stopping;
  assign u_if.wb_ro_valid = wb_ro_valid;
  assign u_if.wb_ro_ready = wb_ro_ready;
  assign u_if.wb_ro_accepted = wb_ro_accepted;
  assign u_if.wb_req_valid = wb_req_valid;
  assign u_if.wb_req_ready = wb_req_ready;

  // The environment picks the handle up when a test starts
  initial wk_top_env_pkg::top_probe = u_if;
endmodule

bind wk_fec wk_top_probe u_top_probe (
    .clk(clk),
    .rst_n(rst_n),
    .qreset_req(qctl.qreset_req),
    .ctx_state(u_sched.ctx_state),
    .ctx_qid(u_sched.ctx_qid),
    .ctx_flush(u_sched.ctx_flush),
    .load_start_valid(load.start_valid),
    .load_start_ready(load.start_ready),
    .load_done(load.done),
    .dec_start_valid(dec.start_valid),
    .dec_start_ctx(dec.job.ctx),
    .dec_start_ready(dec.start_ready),
    .dec_released(dec.released),
    .wb_start_valid(wb.start_valid),
    .wb_start_ready(wb.start_ready),
    .wb_wdog_hit(u_sched.wb_wdog_hit),
    .wb_ctx_state(u_sched.ctx_state[u_sched.wb_ctx]),
    .wb_ctx(u_sched.wb_ctx),
    .ctx_abort_dec(u_sched.ctx_abort_dec),
    .dec_result_valid(dec.result_valid),
    .dec_result_ctx(dec.result_ctx),
    .out_busy(wr_output.busy),
    .out_pending(wr_output.axi_pending),
    .fetch_state(u_sched.u_fetch.state),
    .fetch_qid(u_sched.u_fetch.qid),
    .desc_req_ready(rd_desc.req_ready),
    .desc_beat(rd_desc.dat_valid && rd_desc.dat_ready),
    .desc_last(rd_desc.dat_last),
    .rd_state(u_softbuf.u_read.state),
    .rd_abort(sb.rd_abort),
    .rec_req_ready(rd_record.req_ready),
    .rec_beat(rd_record.dat_valid && rd_record.dat_ready),
    .rec_last(rd_record.dat_last),
    .rr_state(u_rate_recovery.state),
    .rr_abort_seen(u_rate_recovery.abort_seen),
    .llr_beat(rd_llr.dat_valid && rd_llr.dat_ready),
    .wb_state(u_softbuf.u_write.state),
    .wb_stopping(u_softbuf.u_write.stopping),
    .wb_ro_valid(sb.ro_valid),
    .wb_ro_ready(sb.ro_ready),
    .wb_ro_accepted(u_softbuf.u_write.ro_accepted),
    .wb_req_valid(wr_record.req_valid),
    .wb_req_ready(wr_record.req_ready)
);
