// Job scheduler. Each fetched descriptor holds a job context until its record is handed
// to the register block. A decode job owns one of the two input buffers from its load until
// the decode releases it, or, when a HARQ write-back or a soft-output export follows, until
// the buffer has been read out, so the next job loads while the current one decodes. Encode
// jobs go to the encoder straight from staging, and a job that uses a HARQ record waits in
// staging for the older jobs of its process.
module wk_sched
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    wk_fetch_if.sched   fetch,
    wk_dma_rd_if.client desc_rd,
    wk_tbl_if.sched     tbl,
    wk_qctl_if.sched    qctl,
    wk_cpl_if.sched     cpl,
    wk_load_if.sched    load,
    wk_dec_if.sched     dec,
    wk_wb_if.sched      wb,
    wk_enc_if.sched     enc
);
  localparam int NumBufs = 2;
  localparam int NumSlots = 2;
  localparam logic [7:0] SbDiscardedMask = 8'(unsigned'(1 << FlagSbDiscarded));

  typedef enum logic [2:0] {
    BufFree,
    BufLoading,
    BufReady,
    BufDecoding,
    BufWriteback
  } buf_state_e;

  typedef struct packed {
    status_e status;
    logic [7:0] flags;
    logic [7:0] detail;
    logic [HalfIterWidth-1:0] half_iters;
    logic [23:0] crc_rem;
  } result_t;

  // Contexts
  ctx_state_e [NumCtx-1:0] ctx_state;
  job_t ctx_job[NumCtx];
  logic [NumCtx-1:0][QueueWidth-1:0] ctx_qid;
  result_t ctx_result[NumCtx];
  logic [NumCtx-1:0] ctx_rec_valid;
  logic [NumCtx-1:0] ctx_abort_load;
  logic [NumCtx-1:0] ctx_abort_dec;
  logic [NumCtx-1:0] ctx_abort_sent;
  logic [NumCtx-1:0] ctx_abort_enc;
  logic [NumCtx-1:0] ctx_has_buf;
  logic [NumCtx-1:0] ctx_buf;
  logic [NumCtx-1:0] ctx_crc_pass;
  logic [NumCtx-1:0] ctx_wb_need;
  logic [NumCtx-1:0] ctx_wb_busy;
  logic [NumCtx-1:0] ctx_wb_error;
  logic [NumCtx-1:0] ctx_wb_record;
  status_e [NumCtx-1:0] ctx_wb_status;
  phase_e [NumCtx-1:0] ctx_wb_phase;
  logic [NumCtx-1:0] ctx_stopped;
  logic [NumCtx-1:0][NumCtx-1:0] older;

  // Buffers
  buf_state_e [NumBufs-1:0] buf_state;

  // Fetch side
  logic fetch_take;
  logic [CtxWidth-1:0] free_ctx;
  logic any_free;
  logic fetch_idle;
  logic [QueueWidth-1:0] fetch_qid;
  logic fin_valid;
  logic [CtxWidth-1:0] fin_ctx;
  logic fin_drop;
  logic fin_record;
  job_t fin_job;
  status_e fin_status;
  logic [7:0] fin_detail;

  // Loader
  logic load_busy;
  logic [CtxWidth-1:0] load_ctx;
  logic load_pick_valid;
  logic [CtxWidth-1:0] load_pick;
  logic load_buf_free;
  logic load_buf;
  logic load_take;
  logic load_wdog_expire;
  logic load_wdog_hit;

  // Decoder
  logic dec_pick_valid;
  logic [CtxWidth-1:0] dec_pick;
  logic dec_take;
  logic dec_abort_busy;
  logic [CtxWidth-1:0] dec_abort_ctx;
  logic dec_abort_pick_valid;
  logic [CtxWidth-1:0] dec_abort_pick;
  logic [CtxWidth-1:0] out_ctx;
  logic out_live;
  logic out_wdog_expire;
  logic out_wdog_hit;

  // Write-back
  logic wb_pick_valid;
  logic [CtxWidth-1:0] wb_pick;
  logic wb_start;
  logic wb_active;
  logic [CtxWidth-1:0] wb_ctx;
  logic wb_abort_sent;
  logic wb_dec_result;
  logic wb_wdog_hit;
  logic wb_wdog_pending;
  logic [NumCtx-1:0] ctx_rec_hold;
  logic released_record;
  logic released_readout;

  // Encoder
  logic enc_pick_valid;
  logic [CtxWidth-1:0] enc_pick;
  logic enc_start_take;
  logic [CtxWidth-1:0] enc_start_ctx;
  logic [NumCtx-1:0] enc_start_pending;
  logic enc_result_valid;
  logic [CtxWidth-1:0] enc_result_ctx;
  status_e enc_result_status;
  logic [7:0] enc_result_detail;
  logic enc_abort_done;
  logic [CtxWidth-1:0] enc_abort_done_ctx;
  logic [NumSlots-1:0] enc_timeout;
  logic [NumSlots-1:0][CtxWidth-1:0] enc_timeout_ctx;
  phase_e [NumSlots-1:0] enc_timeout_phase;

  // Completion
  logic cpl_pick_valid;
  logic [CtxWidth-1:0] cpl_pick;
  logic [CtxWidth-1:0] cpl_ctx;
  logic cpl_take;

  // Queue reset
  logic [NumCtx-1:0] ctx_flush;
  logic [NumQueues-1:0] queue_busy;

  // Selection
  logic [NumCtx-1:0] ctx_units;
  logic [NumCtx-1:0] cpl_offered;
  logic [NumCtx-1:0] wb_cancel;

  function automatic logic is_ctx(input logic [CtxWidth-1:0] ctx, input int i);
    return int'(ctx) == i;
  endfunction

  wk_sched_select u_select (
      .ctx_state           (ctx_state),
      .ctx_job             (ctx_job),
      .ctx_qid             (ctx_qid),
      .ctx_rec_valid       (ctx_rec_valid),
      .ctx_abort_load      (ctx_abort_load),
      .ctx_abort_dec       (ctx_abort_dec),
      .ctx_abort_sent      (ctx_abort_sent),
      .ctx_abort_enc       (ctx_abort_enc),
      .ctx_wb_need         (ctx_wb_need),
      .ctx_wb_busy         (ctx_wb_busy),
      .ctx_wb_record       (ctx_wb_record),
      .ctx_stopped         (ctx_stopped),
      .ctx_rec_hold        (ctx_rec_hold),
      .older               (older),
      .enc_start_pending   (enc_start_pending),
      .qreset_req          (qctl.qreset_req),
      .cpl_valid           (cpl.valid),
      .cpl_ctx             (cpl_ctx),
      .fetch_idle          (fetch_idle),
      .fetch_qid           (fetch_qid),
      .any_free            (any_free),
      .free_ctx            (free_ctx),
      .ctx_flush           (ctx_flush),
      .ctx_units           (ctx_units),
      .cpl_offered         (cpl_offered),
      .wb_cancel           (wb_cancel),
      .queue_busy          (queue_busy),
      .load_pick_valid     (load_pick_valid),
      .load_pick           (load_pick),
      .dec_pick_valid      (dec_pick_valid),
      .dec_pick            (dec_pick),
      .wb_pick_valid       (wb_pick_valid),
      .wb_pick             (wb_pick),
      .enc_pick_valid      (enc_pick_valid),
      .enc_pick            (enc_pick),
      .cpl_pick_valid      (cpl_pick_valid),
      .cpl_pick            (cpl_pick),
      .dec_abort_pick_valid(dec_abort_pick_valid),
      .dec_abort_pick      (dec_abort_pick)
  );

  assign load_buf_free = (buf_state[0] == BufFree) || (buf_state[1] == BufFree);
  assign load_buf = (buf_state[0] == BufFree) ? 1'b0 : 1'b1;

  // Handshakes
  assign fetch.ready = fetch_idle && any_free;
  assign fetch.done_qid = fetch_qid;
  assign fetch_take = fetch.valid && fetch.ready;
  assign load_take = load.start_valid && load.start_ready;
  assign dec_take = dec.start_valid && dec.start_ready;
  assign cpl_take = cpl.valid && cpl.ready;
  assign dec.result_ready = 1'b1;

  wk_sched_fetch u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (fetch_take),
      .start_ctx  (free_ctx),
      .start_qid  (fetch.qid),
      .start_addr (fetch.addr),
      .start_index(fetch.index),
      .idle       (fetch_idle),
      .cur_qid    (fetch_qid),
      .read_done  (fetch.done),
      .wdog_limit (qctl.cfg.wdog_limit),
      .sb_stride  (qctl.cfg.sb_stride),
      .qreset_req (qctl.qreset_req),
      .desc_rd    (desc_rd),
      .tbl        (tbl),
      .fin_valid  (fin_valid),
      .fin_ctx    (fin_ctx),
      .fin_drop   (fin_drop),
      .fin_record (fin_record),
      .fin_job    (fin_job),
      .fin_status (fin_status),
      .fin_detail (fin_detail)
  );

  wk_sched_enc u_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .wdog_limit    (qctl.cfg.wdog_limit),
      .pick_valid    (enc_pick_valid),
      .pick_job      (ctx_job[enc_pick]),
      .start_take    (enc_start_take),
      .start_ctx     (enc_start_ctx),
      .start_pending (enc_start_pending),
      .result_valid  (enc_result_valid),
      .result_ctx    (enc_result_ctx),
      .result_status (enc_result_status),
      .result_detail (enc_result_detail),
      .abort_req     (ctx_abort_enc),
      .abort_done    (enc_abort_done),
      .abort_done_ctx(enc_abort_done_ctx),
      .timeout       (enc_timeout),
      .timeout_ctx   (enc_timeout_ctx),
      .timeout_phase (enc_timeout_phase),
      .enc           (enc)
  );

  wk_sched_wb u_wb (
      .clk          (clk),
      .rst_n        (rst_n),
      .wdog_limit   (qctl.cfg.wdog_limit),
      .pick_valid   (wb_pick_valid),
      .pick         (wb_pick),
      .pick_job     (ctx_job[wb_pick]),
      .pick_buf     (ctx_buf[wb_pick]),
      .pick_record  (ctx_wb_record[wb_pick]),
      .start        (wb_start),
      .ctx_flush    (ctx_flush),
      .ctx_stopped  (ctx_stopped),
      .ctx_abort_dec(ctx_abort_dec),
      .ctx_wb_record(ctx_wb_record),
      .active       (wb_active),
      .ctx          (wb_ctx),
      .abort_sent   (wb_abort_sent),
      .wdog_hit     (wb_wdog_hit),
      .ctx_rec_hold (ctx_rec_hold),
      .wb           (wb)
  );

  // Watchdogs: the loader on its record and LLR bursts and the output drain on the job it
  // holds. The read-out keeps its own.
  assign out_ctx  = dec.waiting_ctx;
  assign out_live = (ctx_state[out_ctx] == CtxOutput) && !ctx_abort_dec[out_ctx];

  wk_sched_wdog u_load_wdog (
      .clk    (clk),
      .rst_n  (rst_n),
      .waiting(load_busy && load.waiting && !ctx_abort_load[load_ctx]),
      .limit  (qctl.cfg.wdog_limit),
      .expire (load_wdog_expire)
  );

  wk_sched_wdog u_out_wdog (
      .clk    (clk),
      .rst_n  (rst_n),
      .waiting(dec.waiting && out_live),
      .limit  (qctl.cfg.wdog_limit),
      .expire (out_wdog_expire)
  );

  assign load_wdog_hit = load_wdog_expire && !load.done;
  assign out_wdog_hit = out_wdog_expire && !(dec.result_valid && dec.result_ctx == out_ctx);
  assign wb_dec_result = dec.result_valid && dec.result_ctx == wb_ctx;

  // A read-out timeout may leave soft-output writes on AXI once an export's read-out began
  assign wb_wdog_pending = (wb.waiting_phase == PhaseSoftOutput) ||
      (wb.pending && (wb.waiting_phase inside {PhaseLlrRead, PhaseRecordWrite}));

  // Read-out after the output pass: the record of a failed HARQ decode, the soft output, or both
  assign released_record = ctx_job[dec.released_ctx].harq && !dec.released_crc_pass;
  assign released_readout = (released_record || ctx_job[dec.released_ctx].export_soft) &&
      !ctx_abort_dec[dec.released_ctx] && !ctx_flush[dec.released_ctx];

  // Context and buffer state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NumCtx; i++) begin
        ctx_state[i] <= CtxFree;
      end
      ctx_rec_valid <= '0;
      ctx_abort_load <= '0;
      ctx_abort_dec <= '0;
      ctx_abort_sent <= '0;
      ctx_abort_enc <= '0;
      ctx_has_buf <= '0;
      ctx_buf <= '0;
      ctx_crc_pass <= '0;
      ctx_wb_need <= '0;
      ctx_wb_busy <= '0;
      ctx_wb_error <= '0;
      ctx_wb_record <= '0;
      ctx_stopped <= '0;
      older <= '0;
      ctx_qid <= '0;
      for (int b = 0; b < NumBufs; b++) begin
        buf_state[b] <= BufFree;
      end
      load_busy <= 1'b0;
      load_ctx <= '0;
      load.start_valid <= 1'b0;
      load.abort <= 1'b0;
      dec.start_valid <= 1'b0;
      dec.abort_valid <= 1'b0;
      dec_abort_busy <= 1'b0;
      dec_abort_ctx <= '0;
      cpl.valid <= 1'b0;
      cpl_ctx <= '0;
    end else begin
      load.abort <= 1'b0;
      dec.abort_valid <= 1'b0;

      // Fetch transfer reserves a context, the youngest of all
      if (fetch_take) begin
        ctx_state[free_ctx] <= CtxFetch;
        ctx_qid[free_ctx] <= fetch.qid;
        ctx_wb_error[free_ctx] <= 1'b0;
        ctx_wb_record[free_ctx] <= 1'b0;
        ctx_stopped[free_ctx] <= 1'b0;
        for (int j = 0; j < NumCtx; j++) begin
          older[free_ctx][j] <= 1'b0;
          older[j][free_ctx] <= (j != int'(free_ctx));
        end
      end

      // Fetch outcome
      if (fin_valid) begin
        if (fin_drop) begin
          ctx_state[fin_ctx] <= CtxFree;
        end else if (fin_record) begin
          ctx_state[fin_ctx] <= CtxRecord;
          ctx_rec_valid[fin_ctx] <= 1'b1;
        end else begin
          ctx_state[fin_ctx] <= CtxStaged;
        end
        ctx_result[fin_ctx].status <= fin_status;
        ctx_result[fin_ctx].detail <= fin_detail;
        ctx_result[fin_ctx].half_iters <= '0;
        ctx_result[fin_ctx].crc_rem <= '0;
        ctx_result[fin_ctx].flags <= '0;
      end

      // Load start
      if (load.start_valid) begin
        if (load_take) begin
          load.start_valid <= 1'b0;
          load_busy <= 1'b1;
          load_ctx <= load.job.ctx;
        end
      end else if (load_pick_valid && load_buf_free && !load_busy) begin
        load.start_valid <= 1'b1;
        ctx_state[load_pick] <= CtxLoad;
        ctx_has_buf[load_pick] <= 1'b1;
        ctx_buf[load_pick] <= load_buf;
        buf_state[load_buf] <= BufLoading;
      end

      // Load end
      if (load_busy && load.done) begin
        load_busy <= 1'b0;
        if (ctx_abort_load[load_ctx]) begin
          ctx_abort_load[load_ctx] <= 1'b0;
          ctx_has_buf[load_ctx] <= 1'b0;
          buf_state[ctx_buf[load_ctx]] <= BufFree;
          ctx_state[load_ctx] <= CtxRecord;
        end else if (load.done_status == StatusOk) begin
          ctx_state[load_ctx] <= CtxReady;
          buf_state[ctx_buf[load_ctx]] <= BufReady;
          if (load.done_discarded) begin
            ctx_result[load_ctx].flags[FlagSbDiscarded] <= 1'b1;
          end
        end else begin
          ctx_has_buf[load_ctx] <= 1'b0;
          buf_state[ctx_buf[load_ctx]] <= BufFree;
          ctx_state[load_ctx] <= CtxRecord;
          ctx_rec_valid[load_ctx] <= 1'b1;
          ctx_result[load_ctx].status <= StatusDmaReadError;
          ctx_result[load_ctx].detail <= load.done_phase;
        end
      end else if (load_wdog_hit) begin
        load.abort <= 1'b1;
        ctx_abort_load[load_ctx] <= 1'b1;
        ctx_rec_valid[load_ctx] <= 1'b1;
        ctx_result[load_ctx].status <= StatusTimeout;
        ctx_result[load_ctx].detail <= load.waiting_phase;
      end

      // Decode start
      if (dec.start_valid) begin
        if (dec_take) begin
          dec.start_valid <= 1'b0;
          ctx_state[dec.job.ctx] <= CtxDecode;
          buf_state[dec.buf_sel] <= BufDecoding;
        end
      end else if (dec_pick_valid) begin
        dec.start_valid <= 1'b1;
      end

      // Buffer released by the decoder, or kept for its read-out
      if (dec.released && ctx_has_buf[dec.released_ctx]) begin
        ctx_crc_pass[dec.released_ctx] <= dec.released_crc_pass;
        ctx_result[dec.released_ctx].half_iters <= dec.released_half_iters;
        ctx_result[dec.released_ctx].crc_rem <= dec.released_crc_rem;
        if (released_readout) begin
          ctx_wb_need[dec.released_ctx] <= 1'b1;
          ctx_wb_record[dec.released_ctx] <= released_record;
          buf_state[ctx_buf[dec.released_ctx]] <= BufWriteback;
        end else begin
          ctx_has_buf[dec.released_ctx] <= 1'b0;
          buf_state[ctx_buf[dec.released_ctx]] <= BufFree;
        end
        if (ctx_state[dec.released_ctx] == CtxDecode && !ctx_abort_dec[dec.released_ctx]) begin
          ctx_state[dec.released_ctx] <= CtxOutput;
        end
      end

      // Decode result. The record waits for a read-out that is pending or running. The
      // decoder releases the buffer before it sends the result, so the buffer is already free
      // or kept for the read-out here.
      if (dec.result_valid && !ctx_abort_dec[dec.result_ctx] &&
          (ctx_state[dec.result_ctx] inside {CtxDecode, CtxOutput})) begin
        ctx_state[dec.result_ctx] <= CtxWriteback;
        ctx_result[dec.result_ctx].status <= dec.result_status;
        ctx_result[dec.result_ctx].flags <= dec.result_flags |
            (ctx_result[dec.result_ctx].flags & SbDiscardedMask);
        ctx_result[dec.result_ctx].detail <= dec.result_detail;
        ctx_result[dec.result_ctx].half_iters <= dec.result_half_iters;
        ctx_result[dec.result_ctx].crc_rem <= dec.result_crc_rem;
        if (!(dec.result_status inside {StatusOk, StatusCrcFail})) begin
          ctx_stopped[dec.result_ctx] <= 1'b1;
        end
      end

      // Output drain timeout. The record keeps HALF_ITERS and CRC_REM from the release, and
      // sets WRITES_PENDING whenever output was cut, since the job's own count is not kept.
      if (out_wdog_hit) begin
        ctx_abort_dec[out_ctx] <= 1'b1;
        ctx_stopped[out_ctx] <= 1'b1;
        ctx_rec_valid[out_ctx] <= 1'b1;
        ctx_result[out_ctx].status <= StatusTimeout;
        ctx_result[out_ctx].detail <= PhaseOutputWrite;
        ctx_result[out_ctx].flags[FlagWritesPending] <= 1'b1;
        ctx_result[out_ctx].flags[FlagCrcPass] <= ctx_crc_pass[out_ctx];
        ctx_result[out_ctx].flags[FlagIlConflict] <= !ctx_job[out_ctx].entry_cf;
      end

      // Decoder aborts go out one at a time because abort_done names no context
      if (!dec_abort_busy && dec_abort_pick_valid) begin
        dec.abort_valid <= 1'b1;
        dec.abort_ctx <= dec_abort_pick;
        dec_abort_busy <= 1'b1;
        dec_abort_ctx <= dec_abort_pick;
        ctx_abort_sent[dec_abort_pick] <= 1'b1;
      end else if (dec_abort_busy && dec.abort_done) begin
        dec_abort_busy <= 1'b0;
        ctx_abort_dec[dec_abort_ctx] <= 1'b0;
        ctx_abort_sent[dec_abort_ctx] <= 1'b0;
        if (ctx_has_buf[dec_abort_ctx] && buf_state[ctx_buf[dec_abort_ctx]] != BufWriteback) begin
          ctx_has_buf[dec_abort_ctx] <= 1'b0;
          buf_state[ctx_buf[dec_abort_ctx]] <= BufFree;
        end
        ctx_state[dec_abort_ctx] <= CtxRecord;
      end

      // Read-out start, one at a time, from the buffer the job decoded
      if (wb_start) begin
        ctx_wb_need[wb_pick] <= 1'b0;
        ctx_wb_busy[wb_pick] <= 1'b1;
      end

      // A stopped or reset job skips a read-out that has not started
      for (int i = 0; i < NumCtx; i++) begin
        if (wb_cancel[i]) begin
          ctx_wb_need[i] <= 1'b0;
          ctx_has_buf[i] <= 1'b0;
          buf_state[ctx_buf[i]] <= BufFree;
        end
      end

      // Read-out ended
      if (wb_active && wb.released && ctx_has_buf[wb_ctx]) begin
        ctx_has_buf[wb_ctx] <= 1'b0;
        buf_state[ctx_buf[wb_ctx]] <= BufFree;
      end

      // Record part of the read-out over. The interlock is released here rather than at
      // wb.done, because the soft output's responses must not hold the next job of the
      // process. A stopped one may leave retired record writes, which hold it through
      // ctx_rec_hold.
      if (wb_active && wb.record_done) begin
        ctx_wb_record[wb_ctx] <= 1'b0;
      end

      // Read-out over
      if (wb_active && wb.done) begin
        ctx_wb_busy[wb_ctx] <= 1'b0;
        if (ctx_has_buf[wb_ctx]) begin
          ctx_has_buf[wb_ctx] <= 1'b0;
          buf_state[ctx_buf[wb_ctx]] <= BufFree;
        end
        if (!wb_abort_sent && wb.done_status != StatusOk) begin
          ctx_wb_error[wb_ctx]  <= 1'b1;
          ctx_wb_status[wb_ctx] <= wb.done_status;
          ctx_wb_phase[wb_ctx]  <= wb.done_phase;
        end
      end

      // Read-out timeout. The job ends at once and the interlock stays held until the
      // aborted record writes have their responses. A decode still draining output is cut too.
      if (wb_wdog_hit) begin
        ctx_stopped[wb_ctx] <= 1'b1;
        ctx_rec_valid[wb_ctx] <= 1'b1;
        ctx_result[wb_ctx].status <= StatusTimeout;
        ctx_result[wb_ctx].detail <= wb.waiting_phase;
        if (ctx_state[wb_ctx] == CtxOutput && !ctx_abort_dec[wb_ctx] && !wb_dec_result) begin
          ctx_abort_dec[wb_ctx] <= 1'b1;
          ctx_result[wb_ctx].flags[FlagWritesPending] <= 1'b1;
          ctx_result[wb_ctx].flags[FlagCrcPass] <= ctx_crc_pass[wb_ctx];
          ctx_result[wb_ctx].flags[FlagIlConflict] <= !ctx_job[wb_ctx].entry_cf;
        end else begin
          if (!ctx_abort_dec[wb_ctx]) begin
            ctx_state[wb_ctx] <= CtxRecord;
          end
          if (wb_wdog_pending) begin
            ctx_result[wb_ctx].flags[FlagWritesPending] <= 1'b1;
          end
        end
      end

      // Record of a decode once its read-out is over or skipped. An error of the decoded
      // output stops the job and keeps its phase 5.
      for (int i = 0; i < NumCtx; i++) begin
        if (ctx_state[i] == CtxWriteback && !ctx_wb_need[i] && !ctx_wb_busy[i]) begin
          ctx_state[i] <= CtxRecord;
          ctx_rec_valid[i] <= 1'b1;
          if (ctx_wb_error[i] && !ctx_stopped[i]) begin
            ctx_result[i].status <= ctx_wb_status[i];
            ctx_result[i].detail <= ctx_wb_phase[i];
          end
        end
      end

      // Encode start and result
      if (enc_start_take) begin
        ctx_state[enc_start_ctx] <= CtxEncode;
      end

      if (enc_result_valid && ctx_state[enc_result_ctx] == CtxEncode &&
          !ctx_abort_enc[enc_result_ctx]) begin
        ctx_state[enc_result_ctx] <= CtxRecord;
        ctx_rec_valid[enc_result_ctx] <= 1'b1;
        ctx_result[enc_result_ctx].status <= enc_result_status;
        ctx_result[enc_result_ctx].detail <= enc_result_detail;
      end

      // Encode timeout. Output writes may be outstanding once the encoded output has begun.
      for (int s = 0; s < NumSlots; s++) begin
        if (enc_timeout[s] && ctx_state[enc_timeout_ctx[s]] == CtxEncode &&
            !ctx_abort_enc[enc_timeout_ctx[s]]) begin
          ctx_abort_enc[enc_timeout_ctx[s]] <= 1'b1;
          ctx_rec_valid[enc_timeout_ctx[s]] <= 1'b1;
          ctx_result[enc_timeout_ctx[s]].status <= StatusTimeout;
          ctx_result[enc_timeout_ctx[s]].detail <= enc_timeout_phase[s];
          ctx_result[enc_timeout_ctx[s]].flags[FlagWritesPending] <=
              (enc_timeout_phase[s] == PhaseEncodedWrite);
        end
      end

      if (enc_abort_done) begin
        ctx_abort_enc[enc_abort_done_ctx] <= 1'b0;
        ctx_state[enc_abort_done_ctx] <= CtxRecord;
      end

      // Queue reset of staged, loaded and running jobs
      for (int i = 0; i < NumCtx; i++) begin
        if (ctx_flush[i]) begin
          if (!cpl_offered[i]) begin
            ctx_rec_valid[i] <= 1'b0;
          end
          case (ctx_state[i])
            CtxStaged: begin
              if (!enc_start_pending[i]) begin
                ctx_state[i] <= CtxFree;
              end
            end
            CtxReady: begin
              if (!(dec.start_valid && is_ctx(dec.job.ctx, i))) begin
                ctx_state[i] <= CtxFree;
                ctx_has_buf[i] <= 1'b0;
                buf_state[ctx_buf[i]] <= BufFree;
              end
            end
            CtxLoad: begin
              if (load_busy && is_ctx(load_ctx, i) && !ctx_abort_load[i] && !load.done) begin
                load.abort <= 1'b1;
                ctx_abort_load[i] <= 1'b1;
              end
            end
            CtxDecode, CtxOutput: begin
              if (!ctx_abort_dec[i]) begin
                ctx_abort_dec[i] <= 1'b1;
              end
            end
            CtxWriteback: ctx_state[i] <= CtxRecord;
            CtxEncode: begin
              if (!ctx_abort_enc[i] && !(enc_result_valid && is_ctx(enc_result_ctx, i))) begin
                ctx_abort_enc[i] <= 1'b1;
              end
            end
            CtxRecord, CtxFree, CtxFetch: ;
            default: ;
          endcase
        end
      end

      // A finished context is freed once its record is handed over and no unit holds it
      for (int i = 0; i < NumCtx; i++) begin
        if (ctx_state[i] == CtxRecord && !ctx_rec_valid[i] && !ctx_units[i] &&
            !cpl_offered[i]) begin
          ctx_state[i] <= CtxFree;
        end
      end

      // Completion hand-over
      if (cpl_take) begin
        cpl.valid <= 1'b0;
        ctx_rec_valid[cpl_ctx] <= 1'b0;
      end else if (!cpl.valid && cpl_pick_valid && !ctx_flush[cpl_pick]) begin
        cpl.valid <= 1'b1;
        cpl_ctx   <= cpl_pick;
      end
    end
  end

  // Job fields
  always_ff @(posedge clk) begin
    if (fin_valid && !fin_drop) begin
      ctx_job[fin_ctx] <= fin_job;
    end
  end

  always_ff @(posedge clk) begin
    if (load_pick_valid && load_buf_free && !load_busy && !load.start_valid) begin
      load.job <= ctx_job[load_pick];
      load.buf_sel <= load_buf;
    end
    if (!dec.start_valid) begin
      dec.job <= ctx_job[dec_pick];
      dec.buf_sel <= ctx_buf[dec_pick];
    end
  end

  // Completion record
  always_ff @(posedge clk) begin
    if (!cpl.valid) begin
      cpl.qid <= ctx_job[cpl_pick].qid;
      cpl.index <= ctx_job[cpl_pick].index;
      cpl.record <= '{
          reserved: '0,
          w2_rsvd: '0,
          crc_rem: ctx_result[cpl_pick].crc_rem,
          w1_rsvd: '0,
          index: ctx_job[cpl_pick].index,
          tag: ctx_job[cpl_pick].tag,
          half_iters: 8'(ctx_result[cpl_pick].half_iters),
          detail: ctx_result[cpl_pick].detail,
          flags: ctx_result[cpl_pick].flags,
          status: ctx_result[cpl_pick].status
      };
    end
  end

  // Queue reset done once nothing of the queue is left
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qctl.qreset_done <= '0;
      qctl.idle <= 1'b0;
    end else begin
      qctl.qreset_done <= qctl.qreset_req & ~queue_busy;
      qctl.idle <= (ctx_state == '0) && fetch_idle && !cpl.valid;
    end
  end
endmodule
