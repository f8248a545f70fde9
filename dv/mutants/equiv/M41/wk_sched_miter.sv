// Scheduler against its copy with row M41 applied, both driven by the same inputs
module wk_sched_miter
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fetch
    input logic                      fetch_valid,
    input logic [    QueueWidth-1:0] fetch_qid,
    input logic [     AddrWidth-1:0] fetch_addr,
    input logic [RingIndexWidth-1:0] fetch_index,

    // Descriptor reads
    input logic                      desc_req_ready,
    input logic                      desc_dat_valid,
    input logic [  AxiDataWidth-1:0] desc_dat_data,
    input logic [BeatCountWidth-1:0] desc_dat_count,
    input logic                      desc_dat_last,
    input logic                      desc_dat_error,
    input logic                      desc_busy,
    input logic                      desc_axi_pending,
    input logic                      desc_axi_beat,

    // Interleaver table lookup
    input logic      tbl_lk_done,
    input il_entry_t tbl_lk_entry,
    input logic      tbl_lk_ok,
    input logic      tbl_lk_cf,

    // Queue control and completion
    input cfg_t                 qctl_cfg,
    input logic [NumQueues-1:0] qctl_qreset_req,
    input logic                 cpl_ready,

    // Loader
    input logic    load_start_ready,
    input logic    load_done,
    input status_e load_done_status,
    input phase_e  load_done_phase,
    input logic    load_done_discarded,
    input logic    load_busy,
    input logic    load_waiting,
    input phase_e  load_waiting_phase,

    // Decoder
    input logic                     dec_start_ready,
    input logic                     dec_released,
    input logic    [  CtxWidth-1:0] dec_released_ctx,
    input logic                     dec_released_crc_pass,
    input logic [HalfIterWidth-1:0] dec_released_half_iters,
    input logic    [          23:0] dec_released_crc_rem,
    input logic                     dec_result_valid,
    input logic    [  CtxWidth-1:0] dec_result_ctx,
    input status_e                  dec_result_status,
    input logic    [           7:0] dec_result_flags,
    input logic    [           7:0] dec_result_detail,
    input logic [HalfIterWidth-1:0] dec_result_half_iters,
    input logic    [          23:0] dec_result_crc_rem,
    input logic                     dec_abort_done,
    input logic                     dec_busy,
    input logic                     dec_waiting,
    input logic    [  CtxWidth-1:0] dec_waiting_ctx,

    // Write-back
    input logic    wb_start_ready,
    input logic    wb_released,
    input logic    wb_record_done,
    input logic    wb_done,
    input status_e wb_done_status,
    input phase_e  wb_done_phase,
    input logic    wb_pending,
    input logic    wb_busy,
    input logic    wb_waiting,
    input phase_e  wb_waiting_phase,
    input logic    wb_issued,
    input logic    wb_retired,

    // Encoder
    input logic                                 enc_start_ready,
    input logic                                 enc_result_valid,
    input logic    [CtxWidth-1:0]               enc_result_ctx,
    input status_e                              enc_result_status,
    input logic    [         7:0]               enc_result_detail,
    input logic                                 enc_abort_done,
    input logic    [         1:0]               enc_slot_busy,
    input logic    [         1:0][CtxWidth-1:0] enc_slot_ctx,
    input logic    [         1:0]               enc_slot_waiting,
    input phase_e  [         1:0]               enc_slot_phase
);
  // Every output but the three start payloads
  typedef struct packed {
    logic fetch_ready;
    logic fetch_done;
    logic [QueueWidth-1:0] fetch_done_qid;
    logic desc_req_valid;
    logic [AddrWidth-1:0] desc_req_addr;
    logic [XferLenWidth-1:0] desc_req_len;
    logic desc_dat_ready;
    logic desc_abort;
    logic tbl_lk_valid;
    logic [TableIndexWidth-1:0] tbl_lk_index;
    logic tbl_lk_bank;
    logic [NumQueues-1:0] qctl_qreset_done;
    logic qctl_idle;
    logic cpl_valid;
    logic [QueueWidth-1:0] cpl_qid;
    logic [RingIndexWidth-1:0] cpl_index;
    cpl_t cpl_record;
    logic load_start_valid;
    job_t load_job;
    logic load_buf_sel;
    logic load_abort;
    logic dec_start_valid;
    logic dec_result_ready;
    logic dec_abort_valid;
    logic [CtxWidth-1:0] dec_abort_ctx;
    logic wb_start_valid;
    logic wb_stop;
    logic wb_abort;
    logic enc_start_valid;
    logic enc_result_ready;
    logic enc_abort_valid;
    logic [CtxWidth-1:0] enc_abort_ctx;
  } outputs_t;

  wk_fetch_if fetch_gold ();
  wk_dma_rd_if desc_gold ();
  wk_tbl_if tbl_gold ();
  wk_qctl_if qctl_gold ();
  wk_cpl_if cpl_gold ();
  wk_load_if load_gold ();
  wk_dec_if dec_gold ();
  wk_wb_if wb_gold ();
  wk_enc_if enc_gold ();

  wk_fetch_if fetch_mutant ();
  wk_dma_rd_if desc_mutant ();
  wk_tbl_if tbl_mutant ();
  wk_qctl_if qctl_mutant ();
  wk_cpl_if cpl_mutant ();
  wk_load_if load_mutant ();
  wk_dec_if dec_mutant ();
  wk_wb_if wb_mutant ();
  wk_enc_if enc_mutant ();

  outputs_t gold;
  outputs_t mutant;

  wk_sched u_gold (
      .clk    (clk),
      .rst_n  (rst_n),
      .fetch  (fetch_gold.sched),
      .desc_rd(desc_gold.client),
      .tbl    (tbl_gold.sched),
      .qctl   (qctl_gold.sched),
      .cpl    (cpl_gold.sched),
      .load   (load_gold.sched),
      .dec    (dec_gold.sched),
      .wb     (wb_gold.sched),
      .enc    (enc_gold.sched)
  );

  wk_sched_mutant u_mutant (
      .clk    (clk),
      .rst_n  (rst_n),
      .fetch  (fetch_mutant.sched),
      .desc_rd(desc_mutant.client),
      .tbl    (tbl_mutant.sched),
      .qctl   (qctl_mutant.sched),
      .cpl    (cpl_mutant.sched),
      .load   (load_mutant.sched),
      .dec    (dec_mutant.sched),
      .wb     (wb_mutant.sched),
      .enc    (enc_mutant.sched)
  );

  // Shared inputs
  assign fetch_gold.valid = fetch_valid;
  assign fetch_gold.qid = fetch_qid;
  assign fetch_gold.addr = fetch_addr;
  assign fetch_gold.index = fetch_index;

  assign desc_gold.req_ready = desc_req_ready;
  assign desc_gold.dat_valid = desc_dat_valid;
  assign desc_gold.dat_data = desc_dat_data;
  assign desc_gold.dat_count = desc_dat_count;
  assign desc_gold.dat_last = desc_dat_last;
  assign desc_gold.dat_error = desc_dat_error;
  assign desc_gold.busy = desc_busy;
  assign desc_gold.axi_pending = desc_axi_pending;
  assign desc_gold.axi_beat = desc_axi_beat;

  assign tbl_gold.lk_done = tbl_lk_done;
  assign tbl_gold.lk_entry = tbl_lk_entry;
  assign tbl_gold.lk_ok = tbl_lk_ok;
  assign tbl_gold.lk_cf = tbl_lk_cf;

  assign qctl_gold.cfg = qctl_cfg;
  assign qctl_gold.qreset_req = qctl_qreset_req;
  assign cpl_gold.ready = cpl_ready;

  assign load_gold.start_ready = load_start_ready;
  assign load_gold.done = load_done;
  assign load_gold.done_status = load_done_status;
  assign load_gold.done_phase = load_done_phase;
  assign load_gold.done_discarded = load_done_discarded;
  assign load_gold.busy = load_busy;
  assign load_gold.waiting = load_waiting;
  assign load_gold.waiting_phase = load_waiting_phase;

  assign dec_gold.start_ready = dec_start_ready;
  assign dec_gold.released = dec_released;
  assign dec_gold.released_ctx = dec_released_ctx;
  assign dec_gold.released_crc_pass = dec_released_crc_pass;
  assign dec_gold.released_half_iters = dec_released_half_iters;
  assign dec_gold.released_crc_rem = dec_released_crc_rem;
  assign dec_gold.result_valid = dec_result_valid;
  assign dec_gold.result_ctx = dec_result_ctx;
  assign dec_gold.result_status = dec_result_status;
  assign dec_gold.result_flags = dec_result_flags;
  assign dec_gold.result_detail = dec_result_detail;
  assign dec_gold.result_half_iters = dec_result_half_iters;
  assign dec_gold.result_crc_rem = dec_result_crc_rem;
  assign dec_gold.abort_done = dec_abort_done;
  assign dec_gold.busy = dec_busy;
  assign dec_gold.waiting = dec_waiting;
  assign dec_gold.waiting_ctx = dec_waiting_ctx;

  assign wb_gold.start_ready = wb_start_ready;
  assign wb_gold.released = wb_released;
  assign wb_gold.record_done = wb_record_done;
  assign wb_gold.done = wb_done;
  assign wb_gold.done_status = wb_done_status;
  assign wb_gold.done_phase = wb_done_phase;
  assign wb_gold.pending = wb_pending;
  assign wb_gold.waiting_phase = wb_waiting_phase;
  assign wb_gold.busy = wb_busy;
  assign wb_gold.waiting = wb_waiting;
  assign wb_gold.issued = wb_issued;
  assign wb_gold.retired = wb_retired;

  assign enc_gold.start_ready = enc_start_ready;
  assign enc_gold.result_valid = enc_result_valid;
  assign enc_gold.result_ctx = enc_result_ctx;
  assign enc_gold.result_status = enc_result_status;
  assign enc_gold.result_detail = enc_result_detail;
  assign enc_gold.abort_done = enc_abort_done;
  assign enc_gold.slot_busy = enc_slot_busy;
  assign enc_gold.slot_ctx = enc_slot_ctx;
  assign enc_gold.slot_waiting = enc_slot_waiting;
  assign enc_gold.slot_phase = enc_slot_phase;

  assign fetch_mutant.valid = fetch_valid;
  assign fetch_mutant.qid = fetch_qid;
  assign fetch_mutant.addr = fetch_addr;
  assign fetch_mutant.index = fetch_index;

  assign desc_mutant.req_ready = desc_req_ready;
  assign desc_mutant.dat_valid = desc_dat_valid;
  assign desc_mutant.dat_data = desc_dat_data;
  assign desc_mutant.dat_count = desc_dat_count;
  assign desc_mutant.dat_last = desc_dat_last;
  assign desc_mutant.dat_error = desc_dat_error;
  assign desc_mutant.busy = desc_busy;
  assign desc_mutant.axi_pending = desc_axi_pending;
  assign desc_mutant.axi_beat = desc_axi_beat;

  assign tbl_mutant.lk_done = tbl_lk_done;
  assign tbl_mutant.lk_entry = tbl_lk_entry;
  assign tbl_mutant.lk_ok = tbl_lk_ok;
  assign tbl_mutant.lk_cf = tbl_lk_cf;

  assign qctl_mutant.cfg = qctl_cfg;
  assign qctl_mutant.qreset_req = qctl_qreset_req;
  assign cpl_mutant.ready = cpl_ready;

  assign load_mutant.start_ready = load_start_ready;
  assign load_mutant.done = load_done;
  assign load_mutant.done_status = load_done_status;
  assign load_mutant.done_phase = load_done_phase;
  assign load_mutant.done_discarded = load_done_discarded;
  assign load_mutant.busy = load_busy;
  assign load_mutant.waiting = load_waiting;
  assign load_mutant.waiting_phase = load_waiting_phase;

  assign dec_mutant.start_ready = dec_start_ready;
  assign dec_mutant.released = dec_released;
  assign dec_mutant.released_ctx = dec_released_ctx;
  assign dec_mutant.released_crc_pass = dec_released_crc_pass;
  assign dec_mutant.released_half_iters = dec_released_half_iters;
  assign dec_mutant.released_crc_rem = dec_released_crc_rem;
  assign dec_mutant.result_valid = dec_result_valid;
  assign dec_mutant.result_ctx = dec_result_ctx;
  assign dec_mutant.result_status = dec_result_status;
  assign dec_mutant.result_flags = dec_result_flags;
  assign dec_mutant.result_detail = dec_result_detail;
  assign dec_mutant.result_half_iters = dec_result_half_iters;
  assign dec_mutant.result_crc_rem = dec_result_crc_rem;
  assign dec_mutant.abort_done = dec_abort_done;
  assign dec_mutant.busy = dec_busy;
  assign dec_mutant.waiting = dec_waiting;
  assign dec_mutant.waiting_ctx = dec_waiting_ctx;

  assign wb_mutant.start_ready = wb_start_ready;
  assign wb_mutant.released = wb_released;
  assign wb_mutant.record_done = wb_record_done;
  assign wb_mutant.done = wb_done;
  assign wb_mutant.done_status = wb_done_status;
  assign wb_mutant.done_phase = wb_done_phase;
  assign wb_mutant.pending = wb_pending;
  assign wb_mutant.waiting_phase = wb_waiting_phase;
  assign wb_mutant.busy = wb_busy;
  assign wb_mutant.waiting = wb_waiting;
  assign wb_mutant.issued = wb_issued;
  assign wb_mutant.retired = wb_retired;

  assign enc_mutant.start_ready = enc_start_ready;
  assign enc_mutant.result_valid = enc_result_valid;
  assign enc_mutant.result_ctx = enc_result_ctx;
  assign enc_mutant.result_status = enc_result_status;
  assign enc_mutant.result_detail = enc_result_detail;
  assign enc_mutant.abort_done = enc_abort_done;
  assign enc_mutant.slot_busy = enc_slot_busy;
  assign enc_mutant.slot_ctx = enc_slot_ctx;
  assign enc_mutant.slot_waiting = enc_slot_waiting;
  assign enc_mutant.slot_phase = enc_slot_phase;

  // Outputs on the interfaces
  assign gold = '{
      fetch_ready: fetch_gold.ready,
      fetch_done: fetch_gold.done,
      fetch_done_qid: fetch_gold.done_qid,
      desc_req_valid: desc_gold.req_valid,
      desc_req_addr: desc_gold.req_addr,
      desc_req_len: desc_gold.req_len,
      desc_dat_ready: desc_gold.dat_ready,
      desc_abort: desc_gold.abort,
      tbl_lk_valid: tbl_gold.lk_valid,
      tbl_lk_index: tbl_gold.lk_index,
      tbl_lk_bank: tbl_gold.lk_bank,
      qctl_qreset_done: qctl_gold.qreset_done,
      qctl_idle: qctl_gold.idle,
      cpl_valid: cpl_gold.valid,
      cpl_qid: cpl_gold.qid,
      cpl_index: cpl_gold.index,
      cpl_record: cpl_gold.record,
      load_start_valid: load_gold.start_valid,
      load_job: load_gold.job,
      load_buf_sel: load_gold.buf_sel,
      load_abort: load_gold.abort,
      dec_start_valid: dec_gold.start_valid,
      dec_result_ready: dec_gold.result_ready,
      dec_abort_valid: dec_gold.abort_valid,
      dec_abort_ctx: dec_gold.abort_ctx,
      wb_start_valid: wb_gold.start_valid,
      wb_stop: wb_gold.stop,
      wb_abort: wb_gold.abort,
      enc_start_valid: enc_gold.start_valid,
      enc_result_ready: enc_gold.result_ready,
      enc_abort_valid: enc_gold.abort_valid,
      enc_abort_ctx: enc_gold.abort_ctx
  };

  assign mutant = '{
      fetch_ready: fetch_mutant.ready,
      fetch_done: fetch_mutant.done,
      fetch_done_qid: fetch_mutant.done_qid,
      desc_req_valid: desc_mutant.req_valid,
      desc_req_addr: desc_mutant.req_addr,
      desc_req_len: desc_mutant.req_len,
      desc_dat_ready: desc_mutant.dat_ready,
      desc_abort: desc_mutant.abort,
      tbl_lk_valid: tbl_mutant.lk_valid,
      tbl_lk_index: tbl_mutant.lk_index,
      tbl_lk_bank: tbl_mutant.lk_bank,
      qctl_qreset_done: qctl_mutant.qreset_done,
      qctl_idle: qctl_mutant.idle,
      cpl_valid: cpl_mutant.valid,
      cpl_qid: cpl_mutant.qid,
      cpl_index: cpl_mutant.index,
      cpl_record: cpl_mutant.record,
      load_start_valid: load_mutant.start_valid,
      load_job: load_mutant.job,
      load_buf_sel: load_mutant.buf_sel,
      load_abort: load_mutant.abort,
      dec_start_valid: dec_mutant.start_valid,
      dec_result_ready: dec_mutant.result_ready,
      dec_abort_valid: dec_mutant.abort_valid,
      dec_abort_ctx: dec_mutant.abort_ctx,
      wb_start_valid: wb_mutant.start_valid,
      wb_stop: wb_mutant.stop,
      wb_abort: wb_mutant.abort,
      enc_start_valid: enc_mutant.start_valid,
      enc_result_ready: enc_mutant.result_ready,
      enc_abort_valid: enc_mutant.abort_valid,
      enc_abort_ctx: enc_mutant.abort_ctx
  };

  // Start payloads, each compared while its start_valid is high
  logic dec_payload_same;
  logic wb_payload_same;
  logic enc_payload_same;
  logic payloads_same;

  assign dec_payload_same = (dec_gold.job == dec_mutant.job) &&
      (dec_gold.buf_sel == dec_mutant.buf_sel);
  assign wb_payload_same = (wb_gold.job == wb_mutant.job) &&
      (wb_gold.buf_sel == wb_mutant.buf_sel) && (wb_gold.record == wb_mutant.record);
  assign enc_payload_same = (enc_gold.job == enc_mutant.job);
  assign payloads_same = dec_payload_same && wb_payload_same && enc_payload_same;

  // Every register of the two copies. The start payloads are registers too, and are left out
  // here because the mutant loads them from a different context while start_valid is low.
  logic ctx_same;
  logic fetch_same;
  logic units_same;
  logic same_state;

  always_comb begin
    ctx_same = (u_gold.ctx_state == u_mutant.ctx_state) && (u_gold.ctx_qid == u_mutant.ctx_qid) &&
        (u_gold.ctx_rec_valid == u_mutant.ctx_rec_valid) &&
        (u_gold.ctx_abort_load == u_mutant.ctx_abort_load) &&
        (u_gold.ctx_abort_dec == u_mutant.ctx_abort_dec) &&
        (u_gold.ctx_abort_sent == u_mutant.ctx_abort_sent) &&
        (u_gold.ctx_abort_enc == u_mutant.ctx_abort_enc) &&
        (u_gold.ctx_has_buf == u_mutant.ctx_has_buf) && (u_gold.ctx_buf == u_mutant.ctx_buf) &&
        (u_gold.ctx_crc_pass == u_mutant.ctx_crc_pass) &&
        (u_gold.ctx_wb_need == u_mutant.ctx_wb_need) &&
        (u_gold.ctx_wb_busy == u_mutant.ctx_wb_busy) &&
        (u_gold.ctx_wb_error == u_mutant.ctx_wb_error) &&
        (u_gold.ctx_wb_record == u_mutant.ctx_wb_record) &&
        (u_gold.ctx_wb_status == u_mutant.ctx_wb_status) &&
        (u_gold.ctx_wb_phase == u_mutant.ctx_wb_phase) &&
        (u_gold.ctx_stopped == u_mutant.ctx_stopped) && (u_gold.older == u_mutant.older) &&
        (u_gold.buf_state == u_mutant.buf_state);
    for (int i = 0; i < NumCtx; i++) begin
      if (u_gold.ctx_job[i] != u_mutant.ctx_job[i]) ctx_same = 1'b0;
      if (u_gold.ctx_result[i] != u_mutant.ctx_result[i]) ctx_same = 1'b0;
    end
  end

  assign fetch_same = (u_gold.u_fetch.state == u_mutant.u_fetch.state) &&
      (u_gold.u_fetch.ctx == u_mutant.u_fetch.ctx) &&
      (u_gold.u_fetch.qid == u_mutant.u_fetch.qid) &&
      (u_gold.u_fetch.index == u_mutant.u_fetch.index) &&
      (u_gold.u_fetch.raw == u_mutant.u_fetch.raw) &&
      (u_gold.u_fetch.beats == u_mutant.u_fetch.beats) &&
      (u_gold.u_fetch.read_error == u_mutant.u_fetch.read_error) &&
      (u_gold.u_fetch.timed_out == u_mutant.u_fetch.timed_out) &&
      (u_gold.u_fetch.drop == u_mutant.u_fetch.drop) &&
      (u_gold.u_fetch.wdog == u_mutant.u_fetch.wdog) &&
      (u_gold.u_fetch.is_decode == u_mutant.u_fetch.is_decode) &&
      (u_gold.u_fetch.e_times5 == u_mutant.u_fetch.e_times5) &&
      (u_gold.u_fetch.k_times6 == u_mutant.u_fetch.k_times6) &&
      (u_gold.u_fetch.ncb == u_mutant.u_fetch.ncb) &&
      (u_gold.u_fetch.in_end == u_mutant.u_fetch.in_end) &&
      (u_gold.u_fetch.out_end == u_mutant.u_fetch.out_end) &&
      (u_gold.u_fetch.bad == u_mutant.u_fetch.bad) &&
      (u_gold.u_fetch.entry == u_mutant.u_fetch.entry) &&
      (u_gold.u_fetch.entry_ok == u_mutant.u_fetch.entry_ok) &&
      (u_gold.u_fetch.entry_cf == u_mutant.u_fetch.entry_cf) &&
      (u_gold.u_fetch.no_circulation == u_mutant.u_fetch.no_circulation) &&
      (u_gold.u_fetch.soft_end == u_mutant.u_fetch.soft_end) &&
      (u_gold.u_fetch.fin_valid == u_mutant.u_fetch.fin_valid) &&
      (u_gold.u_fetch.fin_ctx == u_mutant.u_fetch.fin_ctx) &&
      (u_gold.u_fetch.fin_drop == u_mutant.u_fetch.fin_drop) &&
      (u_gold.u_fetch.fin_record == u_mutant.u_fetch.fin_record) &&
      (u_gold.u_fetch.fin_job == u_mutant.u_fetch.fin_job) &&
      (u_gold.u_fetch.fin_status == u_mutant.u_fetch.fin_status) &&
      (u_gold.u_fetch.fin_detail == u_mutant.u_fetch.fin_detail);

  assign units_same = (u_gold.load_busy == u_mutant.load_busy) &&
      (u_gold.load_ctx == u_mutant.load_ctx) &&
      (u_gold.dec_abort_busy == u_mutant.dec_abort_busy) &&
      (u_gold.dec_abort_ctx == u_mutant.dec_abort_ctx) && (u_gold.cpl_ctx == u_mutant.cpl_ctx) &&
      (u_gold.u_load_wdog.count == u_mutant.u_load_wdog.count) &&
      (u_gold.u_out_wdog.count == u_mutant.u_out_wdog.count) &&
      (u_gold.u_enc.abort_busy == u_mutant.u_enc.abort_busy) &&
      (u_gold.u_enc.abort_ctx == u_mutant.u_enc.abort_ctx) &&
      (u_gold.u_enc.g_slot[0].u_wdog.count == u_mutant.u_enc.g_slot[0].u_wdog.count) &&
      (u_gold.u_enc.g_slot[1].u_wdog.count == u_mutant.u_enc.g_slot[1].u_wdog.count) &&
      (u_gold.u_wb.active == u_mutant.u_wb.active) && (u_gold.u_wb.ctx == u_mutant.u_wb.ctx) &&
      (u_gold.u_wb.abort_sent == u_mutant.u_wb.abort_sent) &&
      (u_gold.u_wb.stop_sent == u_mutant.u_wb.stop_sent) &&
      (u_gold.u_wb.ctx_rec_hold == u_mutant.u_wb.ctx_rec_hold) &&
      (u_gold.u_wb.u_wdog.count == u_mutant.u_wb.u_wdog.count);

  assign same_state = ctx_same && fetch_same && units_same;

  // Both copies power up alike, the registers on the interfaces included, and start in reset.
  // The assumption binds only the first cycle. The fault changes logic and no flop, so the
  // two copies hold the same registers and any power-up state of one is also one of the other.
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n && same_state && gold == mutant && payloads_same);
    end
    assert (same_state);
    assert (gold == mutant);
    if (dec_gold.start_valid) assert (dec_payload_same);
    if (wb_gold.start_valid) assert (wb_payload_same);
    if (enc_gold.start_valid) assert (enc_payload_same);
  end

  // The fault's case: a payload that differs while its start_valid is low, once the unit has
  // taken a job since reset
  logic dec_taken;
  logic wb_taken;
  logic enc_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_taken <= 1'b0;
      wb_taken  <= 1'b0;
      enc_taken <= 1'b0;
    end else begin
      if (dec_gold.start_valid && dec_start_ready) dec_taken <= 1'b1;
      if (wb_gold.start_valid && wb_start_ready) wb_taken <= 1'b1;
      if (enc_gold.start_valid && enc_start_ready) enc_taken <= 1'b1;
    end
  end

  always_comb begin
    if (!init && rst_n) begin
      cover (dec_taken && !dec_gold.start_valid && !dec_payload_same);
      cover (wb_taken && !wb_gold.start_valid && !wb_payload_same);
      cover (enc_taken && !enc_gold.start_valid && !enc_payload_same);
    end
  end
endmodule
