// Scheduler with its interfaces as plain ports, for the equivalence proof of row M41.
// The start payloads of the decoder, write-back and encoder are passed on only while their
// start_valid is asserted, because every unit samples them on start_valid && start_ready.
module wk_sched_ports
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fetch
    input  logic                      fetch_valid,
    output logic                      fetch_ready,
    input  logic [    QueueWidth-1:0] fetch_qid,
    input  logic [     AddrWidth-1:0] fetch_addr,
    input  logic [RingIndexWidth-1:0] fetch_index,
    output logic                      fetch_done,
    output logic [    QueueWidth-1:0] fetch_done_qid,

    // Descriptor reads
    output logic                      desc_req_valid,
    input  logic                      desc_req_ready,
    output logic [     AddrWidth-1:0] desc_req_addr,
    output logic [  XferLenWidth-1:0] desc_req_len,
    input  logic                      desc_dat_valid,
    output logic                      desc_dat_ready,
    input  logic [  AxiDataWidth-1:0] desc_dat_data,
    input  logic [BeatCountWidth-1:0] desc_dat_count,
    input  logic                      desc_dat_last,
    input  logic                      desc_dat_error,
    output logic                      desc_abort,
    input  logic                      desc_busy,
    input  logic                      desc_axi_pending,
    input  logic                      desc_axi_beat,

    // Interleaver table lookup
    output logic                            tbl_lk_valid,
    output logic      [TableIndexWidth-1:0] tbl_lk_index,
    output logic                            tbl_lk_bank,
    input  logic                            tbl_lk_done,
    input  il_entry_t                       tbl_lk_entry,
    input  logic                            tbl_lk_ok,
    input  logic                            tbl_lk_cf,

    // Queue control
    input  cfg_t                 qctl_cfg,
    input  logic [NumQueues-1:0] qctl_qreset_req,
    output logic [NumQueues-1:0] qctl_qreset_done,
    output logic                 qctl_idle,

    // Completion
    output logic                      cpl_valid,
    input  logic                      cpl_ready,
    output logic [    QueueWidth-1:0] cpl_qid,
    output logic [RingIndexWidth-1:0] cpl_index,
    output cpl_t                      cpl_record,

    // Loader
    output logic    load_start_valid,
    input  logic    load_start_ready,
    output job_t    load_job,
    output logic    load_buf_sel,
    input  logic    load_done,
    input  status_e load_done_status,
    input  phase_e  load_done_phase,
    input  logic    load_done_discarded,
    output logic    load_abort,
    input  logic    load_busy,
    input  logic    load_waiting,
    input  phase_e  load_waiting_phase,

    // Decoder
    output logic                        dec_start_valid,
    input  logic                        dec_start_ready,
    output job_t                        dec_job,
    output logic                        dec_buf_sel,
    input  logic                        dec_released,
    input  logic    [     CtxWidth-1:0] dec_released_ctx,
    input  logic                        dec_released_crc_pass,
    input  logic    [HalfIterWidth-1:0] dec_released_half_iters,
    input  logic    [             23:0] dec_released_crc_rem,
    input  logic                        dec_result_valid,
    output logic                        dec_result_ready,
    input  logic    [     CtxWidth-1:0] dec_result_ctx,
    input  status_e                     dec_result_status,
    input  logic    [              7:0] dec_result_flags,
    input  logic    [              7:0] dec_result_detail,
    input  logic    [HalfIterWidth-1:0] dec_result_half_iters,
    input  logic    [             23:0] dec_result_crc_rem,
    output logic                        dec_abort_valid,
    output logic    [     CtxWidth-1:0] dec_abort_ctx,
    input  logic                        dec_abort_done,
    input  logic                        dec_busy,
    input  logic                        dec_waiting,
    input  logic    [     CtxWidth-1:0] dec_waiting_ctx,

    // Write-back
    output logic    wb_start_valid,
    input  logic    wb_start_ready,
    output job_t    wb_job,
    output logic    wb_buf_sel,
    input  logic    wb_released,
    input  logic    wb_done,
    input  status_e wb_done_status,
    output logic    wb_abort,
    input  logic    wb_busy,
    input  logic    wb_waiting,
    input  logic    wb_retired,

    // Encoder
    output logic                                 enc_start_valid,
    input  logic                                 enc_start_ready,
    output job_t                                 enc_job,
    input  logic                                 enc_result_valid,
    output logic                                 enc_result_ready,
    input  logic    [CtxWidth-1:0]               enc_result_ctx,
    input  status_e                              enc_result_status,
    input  logic    [         7:0]               enc_result_detail,
    output logic                                 enc_abort_valid,
    output logic    [CtxWidth-1:0]               enc_abort_ctx,
    input  logic                                 enc_abort_done,
    input  logic    [         1:0]               enc_slot_busy,
    input  logic    [         1:0][CtxWidth-1:0] enc_slot_ctx,
    input  logic    [         1:0]               enc_slot_waiting,
    input  phase_e  [         1:0]               enc_slot_phase
);
  wk_fetch_if fetch ();
  wk_dma_rd_if desc_rd ();
  wk_tbl_if tbl ();
  wk_qctl_if qctl ();
  wk_cpl_if cpl ();
  wk_load_if load ();
  wk_dec_if dec ();
  wk_wb_if wb ();
  wk_enc_if enc ();

  wk_sched u_sched (
      .clk    (clk),
      .rst_n  (rst_n),
      .fetch  (fetch.sched),
      .desc_rd(desc_rd.client),
      .tbl    (tbl.sched),
      .qctl   (qctl.sched),
      .cpl    (cpl.sched),
      .load   (load.sched),
      .dec    (dec.sched),
      .wb     (wb.sched),
      .enc    (enc.sched)
  );

  // Fetch
  assign fetch.valid = fetch_valid;
  assign fetch.qid = fetch_qid;
  assign fetch.addr = fetch_addr;
  assign fetch.index = fetch_index;
  assign fetch_ready = fetch.ready;
  assign fetch_done = fetch.done;
  assign fetch_done_qid = fetch.done_qid;

  // Descriptor reads
  assign desc_rd.req_ready = desc_req_ready;
  assign desc_rd.dat_valid = desc_dat_valid;
  assign desc_rd.dat_data = desc_dat_data;
  assign desc_rd.dat_count = desc_dat_count;
  assign desc_rd.dat_last = desc_dat_last;
  assign desc_rd.dat_error = desc_dat_error;
  assign desc_rd.busy = desc_busy;
  assign desc_rd.axi_pending = desc_axi_pending;
  assign desc_rd.axi_beat = desc_axi_beat;
  assign desc_req_valid = desc_rd.req_valid;
  assign desc_req_addr = desc_rd.req_addr;
  assign desc_req_len = desc_rd.req_len;
  assign desc_dat_ready = desc_rd.dat_ready;
  assign desc_abort = desc_rd.abort;

  // Interleaver table lookup
  assign tbl.lk_done = tbl_lk_done;
  assign tbl.lk_entry = tbl_lk_entry;
  assign tbl.lk_ok = tbl_lk_ok;
  assign tbl.lk_cf = tbl_lk_cf;
  assign tbl_lk_valid = tbl.lk_valid;
  assign tbl_lk_index = tbl.lk_index;
  assign tbl_lk_bank = tbl.lk_bank;

  // Queue control
  assign qctl.cfg = qctl_cfg;
  assign qctl.qreset_req = qctl_qreset_req;
  assign qctl_qreset_done = qctl.qreset_done;
  assign qctl_idle = qctl.idle;

  // Completion
  assign cpl.ready = cpl_ready;
  assign cpl_valid = cpl.valid;
  assign cpl_qid = cpl.qid;
  assign cpl_index = cpl.index;
  assign cpl_record = cpl.record;

  // Loader
  assign load.start_ready = load_start_ready;
  assign load.done = load_done;
  assign load.done_status = load_done_status;
  assign load.done_phase = load_done_phase;
  assign load.done_discarded = load_done_discarded;
  assign load.busy = load_busy;
  assign load.waiting = load_waiting;
  assign load.waiting_phase = load_waiting_phase;
  assign load_start_valid = load.start_valid;
  assign load_job = load.job;
  assign load_buf_sel = load.buf_sel;
  assign load_abort = load.abort;

  // Decoder
  assign dec.start_ready = dec_start_ready;
  assign dec.released = dec_released;
  assign dec.released_ctx = dec_released_ctx;
  assign dec.released_crc_pass = dec_released_crc_pass;
  assign dec.released_half_iters = dec_released_half_iters;
  assign dec.released_crc_rem = dec_released_crc_rem;
  assign dec.result_valid = dec_result_valid;
  assign dec.result_ctx = dec_result_ctx;
  assign dec.result_status = dec_result_status;
  assign dec.result_flags = dec_result_flags;
  assign dec.result_detail = dec_result_detail;
  assign dec.result_half_iters = dec_result_half_iters;
  assign dec.result_crc_rem = dec_result_crc_rem;
  assign dec.abort_done = dec_abort_done;
  assign dec.busy = dec_busy;
  assign dec.waiting = dec_waiting;
  assign dec.waiting_ctx = dec_waiting_ctx;
  assign dec_start_valid = dec.start_valid;
  assign dec_job = dec.start_valid ? dec.job : '0;
  assign dec_buf_sel = dec.start_valid && dec.buf_sel;
  assign dec_result_ready = dec.result_ready;
  assign dec_abort_valid = dec.abort_valid;
  assign dec_abort_ctx = dec.abort_ctx;

  // Write-back
  assign wb.start_ready = wb_start_ready;
  assign wb.released = wb_released;
  assign wb.done = wb_done;
  assign wb.done_status = wb_done_status;
  assign wb.busy = wb_busy;
  assign wb.waiting = wb_waiting;
  assign wb.retired = wb_retired;
  assign wb_start_valid = wb.start_valid;
  assign wb_job = wb.start_valid ? wb.job : '0;
  assign wb_buf_sel = wb.start_valid && wb.buf_sel;
  assign wb_abort = wb.abort;

  // Encoder
  assign enc.start_ready = enc_start_ready;
  assign enc.result_valid = enc_result_valid;
  assign enc.result_ctx = enc_result_ctx;
  assign enc.result_status = enc_result_status;
  assign enc.result_detail = enc_result_detail;
  assign enc.abort_done = enc_abort_done;
  assign enc.slot_busy = enc_slot_busy;
  assign enc.slot_ctx = enc_slot_ctx;
  assign enc.slot_waiting = enc_slot_waiting;
  assign enc.slot_phase = enc_slot_phase;
  assign enc_start_valid = enc.start_valid;
  assign enc_job = enc.start_valid ? enc.job : '0;
  assign enc_result_ready = enc.result_ready;
  assign enc_abort_valid = enc.abort_valid;
  assign enc_abort_ctx = enc.abort_ctx;
endmodule
