// Job scheduler. Each fetched descriptor holds a job context until its record is handed
// to the register block, and a decode job holds one of the two input buffers from its load
// until iteration control releases it, so the next job loads while the current one
// decodes. Watchdogs count only while a job waits on its own memory responses, and a
// queue reset flushes that queue's jobs through their units without a record.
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
    wk_dec_if.sched     dec
);
  localparam int NumBufs = 2;

  typedef enum logic [2:0] {
    CtxFree,
    CtxFetch,
    CtxStaged,
    CtxLoad,
    CtxReady,
    CtxDecode,
    CtxOutput,
    CtxRecord
  } ctx_state_e;

  typedef enum logic [1:0] {
    BufFree,
    BufLoading,
    BufReady,
    BufDecoding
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
  logic [NumCtx-1:0] ctx_has_buf;
  logic [NumCtx-1:0] ctx_buf;
  logic [NumCtx-1:0] ctx_crc_pass;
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
  logic [WdogWidth-1:0] load_wdog;
  logic load_wdog_count;
  logic load_wdog_expire;

  // Decoder
  logic dec_pick_valid;
  logic [CtxWidth-1:0] dec_pick;
  logic dec_take;
  logic dec_abort_busy;
  logic [CtxWidth-1:0] dec_abort_ctx;
  logic dec_abort_pick_valid;
  logic [CtxWidth-1:0] dec_abort_pick;
  logic out_pick_valid;
  logic [CtxWidth-1:0] out_pick;
  logic [WdogWidth-1:0] out_wdog;
  logic out_wdog_count;
  logic out_wdog_expire;

  // Completion
  logic cpl_pick_valid;
  logic [CtxWidth-1:0] cpl_pick;
  logic [CtxWidth-1:0] cpl_ctx;
  logic cpl_take;

  // Queue reset
  logic [NumCtx-1:0] ctx_flush;
  logic [NumQueues-1:0] queue_busy;

  function automatic logic in_flight(input ctx_state_e state);
    return state inside {CtxStaged, CtxLoad, CtxReady, CtxDecode, CtxOutput};
  endfunction

  // Picks
  always_comb begin
    any_free = 1'b0;
    free_ctx = '0;
    for (int i = 0; i < NumCtx; i++) begin
      if (ctx_state[i] == CtxFree && !any_free) begin
        any_free = 1'b1;
        free_ctx = CtxWidth'(unsigned'(i));
      end
    end
  end

  // Oldest staged decode job whose process is not held by an older job
  logic [NumCtx-1:0] load_eligible;
  logic [NumCtx-1:0] ready_eligible;
  logic [NumCtx-1:0] output_waiting;
  logic [NumCtx-1:0] record_waiting;

  logic [NumCtx-1:0] ctx_live;

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      ctx_live[i] = in_flight(ctx_state[i]) || ctx_abort_load[i] || ctx_abort_dec[i];
    end
  end

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      logic held;
      held = 1'b0;
      for (int j = 0; j < NumCtx; j++) begin
        if (j != i && older[j][i] && ctx_live[j] && ctx_job[j].opcode == OpDecode &&
            ctx_job[j].pid == ctx_job[i].pid) begin
          held = 1'b1;
        end
      end
      load_eligible[i] = (ctx_state[i] == CtxStaged) && !ctx_flush[i] &&
          !((ctx_job[i].combine || ctx_job[i].harq) && held);
      ready_eligible[i] = (ctx_state[i] == CtxReady) && !ctx_flush[i];
      output_waiting[i] = (ctx_state[i] == CtxOutput) && !ctx_abort_dec[i];
      record_waiting[i] = ctx_rec_valid[i] && !(cpl.valid && cpl_ctx == CtxWidth'(unsigned'(i)));
    end
  end

  always_comb begin
    load_pick_valid = 1'b0;
    load_pick = '0;
    dec_pick_valid = 1'b0;
    dec_pick = '0;
    out_pick_valid = 1'b0;
    out_pick = '0;
    for (int i = 0; i < NumCtx; i++) begin
      logic load_oldest;
      logic ready_oldest;
      logic output_oldest;
      load_oldest   = load_eligible[i];
      ready_oldest  = ready_eligible[i];
      output_oldest = output_waiting[i];
      for (int j = 0; j < NumCtx; j++) begin
        if (j != i && older[j][i]) begin
          if (load_eligible[j]) load_oldest = 1'b0;
          if (ready_eligible[j]) ready_oldest = 1'b0;
          if (output_waiting[j]) output_oldest = 1'b0;
        end
      end
      if (load_oldest) begin
        load_pick_valid = 1'b1;
        load_pick = CtxWidth'(unsigned'(i));
      end
      if (ready_oldest) begin
        dec_pick_valid = 1'b1;
        dec_pick = CtxWidth'(unsigned'(i));
      end
      if (output_oldest) begin
        out_pick_valid = 1'b1;
        out_pick = CtxWidth'(unsigned'(i));
      end
    end
  end

  always_comb begin
    cpl_pick_valid = 1'b0;
    cpl_pick = '0;
    dec_abort_pick_valid = 1'b0;
    dec_abort_pick = '0;
    for (int i = 0; i < NumCtx; i++) begin
      if (record_waiting[i] && !cpl_pick_valid) begin
        cpl_pick_valid = 1'b1;
        cpl_pick = CtxWidth'(unsigned'(i));
      end
      if (ctx_abort_dec[i] && !ctx_abort_sent[i] && !dec_abort_pick_valid) begin
        dec_abort_pick_valid = 1'b1;
        dec_abort_pick = CtxWidth'(unsigned'(i));
      end
    end
  end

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

  // Queue reset: every job of the queue is flushed
  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      ctx_flush[i] = qctl.qreset_req[ctx_qid[i]] && (ctx_state[i] != CtxFree) &&
          (ctx_state[i] != CtxFetch);
    end
  end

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

  // Watchdog of the load: the loader waits on its channel LLR bursts
  assign load_wdog_count = load_busy && load.waiting && !ctx_abort_load[load_ctx] &&
      (qctl.cfg.wdog_limit != '0);
  assign load_wdog_expire = load_wdog_count && (load_wdog == qctl.cfg.wdog_limit - 1'b1) &&
      !load.done;

  // Watchdog of the output drain, charged to the oldest job whose buffer was released
  assign out_wdog_count = out_pick_valid && dec.waiting && (qctl.cfg.wdog_limit != '0);
  assign out_wdog_expire = out_wdog_count && (out_wdog == qctl.cfg.wdog_limit - 1'b1) &&
      !(dec.result_valid && dec.result_ctx == out_pick);

  always_ff @(posedge clk) begin
    if (!rst_n || !load_wdog_count) begin
      load_wdog <= '0;
    end else begin
      load_wdog <= load_wdog + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !out_wdog_count) begin
      out_wdog <= '0;
    end else begin
      out_wdog <= out_wdog + 1'b1;
    end
  end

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
      ctx_has_buf <= '0;
      ctx_buf <= '0;
      ctx_crc_pass <= '0;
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
        ctx_qid[free_ctx]   <= fetch.qid;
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
        // The record store is not built yet: a combining job decodes from the burst alone
        ctx_result[fin_ctx].flags <= (fin_job.combine && !fin_record) ?
            8'(unsigned'(1 << FlagSbDiscarded)) : 8'd0;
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
          ctx_state[load_ctx] <= ctx_rec_valid[load_ctx] ? CtxRecord : CtxFree;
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
      end else if (load_wdog_expire) begin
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

      // Buffer released by the decoder
      if (dec.released && ctx_has_buf[dec.released_ctx]) begin
        ctx_has_buf[dec.released_ctx] <= 1'b0;
        buf_state[ctx_buf[dec.released_ctx]] <= BufFree;
        ctx_crc_pass[dec.released_ctx] <= dec.released_crc_pass;
        ctx_result[dec.released_ctx].half_iters <= dec.released_half_iters;
        ctx_result[dec.released_ctx].crc_rem <= dec.released_crc_rem;
        if (ctx_state[dec.released_ctx] == CtxDecode && !ctx_abort_dec[dec.released_ctx]) begin
          ctx_state[dec.released_ctx] <= CtxOutput;
        end
      end

      // Decode result
      if (dec.result_valid && !ctx_abort_dec[dec.result_ctx] &&
          (ctx_state[dec.result_ctx] inside {CtxDecode, CtxOutput})) begin
        ctx_state[dec.result_ctx] <= CtxRecord;
        ctx_rec_valid[dec.result_ctx] <= 1'b1;
        ctx_result[dec.result_ctx].status <= dec.result_status;
        ctx_result[dec.result_ctx].flags <= dec.result_flags |
            (ctx_result[dec.result_ctx].flags & 8'(unsigned'(1 << FlagSbDiscarded)));
        ctx_result[dec.result_ctx].detail <= dec.result_detail;
        ctx_result[dec.result_ctx].half_iters <= dec.result_half_iters;
        ctx_result[dec.result_ctx].crc_rem <= dec.result_crc_rem;
        if (ctx_has_buf[dec.result_ctx]) begin
          ctx_has_buf[dec.result_ctx] <= 1'b0;
          buf_state[ctx_buf[dec.result_ctx]] <= BufFree;
        end
      end

      // Output drain timeout. The record keeps HALF_ITERS and CRC_REM from the release, and
      // sets WRITES_PENDING whenever output was cut, since the job's own count is not kept.
      if (out_wdog_expire) begin
        ctx_abort_dec[out_pick] <= 1'b1;
        ctx_rec_valid[out_pick] <= 1'b1;
        ctx_result[out_pick].status <= StatusTimeout;
        ctx_result[out_pick].detail <= PhaseOutputWrite;
        ctx_result[out_pick].flags[FlagWritesPending] <= 1'b1;
        ctx_result[out_pick].flags[FlagCrcPass] <= ctx_crc_pass[out_pick];
        ctx_result[out_pick].flags[FlagIlConflict] <= !ctx_job[out_pick].entry_cf;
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
        if (ctx_has_buf[dec_abort_ctx]) begin
          ctx_has_buf[dec_abort_ctx] <= 1'b0;
          buf_state[ctx_buf[dec_abort_ctx]] <= BufFree;
        end
        ctx_state[dec_abort_ctx] <= ctx_rec_valid[dec_abort_ctx] ? CtxRecord : CtxFree;
      end

      // Queue reset of staged, loaded and running jobs
      for (int i = 0; i < NumCtx; i++) begin
        if (ctx_flush[i]) begin
          if (!(cpl.valid && cpl_ctx == CtxWidth'(unsigned'(i)))) begin
            ctx_rec_valid[i] <= 1'b0;
          end
          case (ctx_state[i])
            CtxStaged: ctx_state[i] <= CtxFree;
            CtxReady: begin
              if (!(dec.start_valid && dec.job.ctx == CtxWidth'(unsigned'(i)))) begin
                ctx_state[i] <= CtxFree;
                ctx_has_buf[i] <= 1'b0;
                buf_state[ctx_buf[i]] <= BufFree;
              end
            end
            CtxLoad: begin
              if (load_busy && load_ctx == CtxWidth'(unsigned'(i)) && !ctx_abort_load[i] &&
                  !load.done) begin
                load.abort <= 1'b1;
                ctx_abort_load[i] <= 1'b1;
              end
            end
            CtxDecode, CtxOutput: begin
              if (!ctx_abort_dec[i]) begin
                ctx_abort_dec[i] <= 1'b1;
              end
            end
            CtxRecord: begin
              if (!(cpl.valid && cpl_ctx == CtxWidth'(unsigned'(i))) && !ctx_abort_load[i] &&
                  !ctx_abort_dec[i]) begin
                ctx_state[i] <= CtxFree;
              end
            end
            CtxFree, CtxFetch: ;
            default: ;
          endcase
        end
      end

      // Completion hand-over
      if (cpl_take) begin
        cpl.valid <= 1'b0;
        ctx_rec_valid[cpl_ctx] <= 1'b0;
        if (!ctx_abort_load[cpl_ctx] && !ctx_abort_dec[cpl_ctx]) begin
          ctx_state[cpl_ctx] <= CtxFree;
        end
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
  always_comb begin
    queue_busy = '0;
    for (int i = 0; i < NumCtx; i++) begin
      if (ctx_state[i] != CtxFree) begin
        queue_busy[ctx_qid[i]] = 1'b1;
      end
    end
    if (!fetch_idle) begin
      queue_busy[fetch_qid] = 1'b1;
    end
  end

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
