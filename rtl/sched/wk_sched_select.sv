// Context selection of the scheduler. From the context table we pick the free context for the
// next fetch, the job each unit starts next, the record to hand over and the decoder abort to
// send. The process interlock holds a job that uses its record while an older job of the same
// process is still in flight. All of it is combinational, so every pick follows the table in
// the same cycle.
module wk_sched_select
  import wk_pkg::*;
(
    input ctx_state_e [    NumCtx-1:0]                 ctx_state,
    input job_t                                        ctx_job          [NumCtx],
    input logic       [    NumCtx-1:0][QueueWidth-1:0] ctx_qid,
    input logic       [    NumCtx-1:0]                 ctx_rec_valid,
    input logic       [    NumCtx-1:0]                 ctx_abort_load,
    input logic       [    NumCtx-1:0]                 ctx_abort_dec,
    input logic       [    NumCtx-1:0]                 ctx_abort_sent,
    input logic       [    NumCtx-1:0]                 ctx_abort_enc,
    input logic       [    NumCtx-1:0]                 ctx_wb_need,
    input logic       [    NumCtx-1:0]                 ctx_wb_busy,
    input logic       [    NumCtx-1:0]                 ctx_wb_record,
    input logic       [    NumCtx-1:0]                 ctx_stopped,
    input logic       [    NumCtx-1:0]                 ctx_rec_hold,
    input logic       [    NumCtx-1:0][    NumCtx-1:0] older,
    input logic       [    NumCtx-1:0]                 enc_start_pending,
    input logic       [ NumQueues-1:0]                 qreset_req,
    input logic                                        cpl_valid,
    input logic       [  CtxWidth-1:0]                 cpl_ctx,
    input logic                                        fetch_idle,
    input logic       [QueueWidth-1:0]                 fetch_qid,

    // Context state
    output logic                 any_free,
    output logic [ CtxWidth-1:0] free_ctx,
    output logic [   NumCtx-1:0] ctx_flush,
    output logic [   NumCtx-1:0] ctx_units,
    output logic [   NumCtx-1:0] cpl_offered,
    output logic [   NumCtx-1:0] wb_cancel,
    output logic [NumQueues-1:0] queue_busy,

    // Picks
    output logic                load_pick_valid,
    output logic [CtxWidth-1:0] load_pick,
    output logic                dec_pick_valid,
    output logic [CtxWidth-1:0] dec_pick,
    output logic                wb_pick_valid,
    output logic [CtxWidth-1:0] wb_pick,
    output logic                enc_pick_valid,
    output logic [CtxWidth-1:0] enc_pick,
    output logic                cpl_pick_valid,
    output logic [CtxWidth-1:0] cpl_pick,
    output logic                dec_abort_pick_valid,
    output logic [CtxWidth-1:0] dec_abort_pick
);
  logic [NumCtx-1:0][PidWidth-1:0] ctx_pid;
  logic [NumCtx-1:0] ctx_uses_record;
  logic [NumCtx-1:0] ctx_live;
  logic [NumCtx-1:0] ctx_readout;
  logic [NumCtx-1:0] ctx_held;
  logic [NumCtx-1:0] load_eligible;
  logic [NumCtx-1:0] ready_eligible;
  logic [NumCtx-1:0] record_waiting;
  logic [NumCtx-1:0] wb_eligible;
  logic [NumCtx-1:0] enc_eligible;

  function automatic logic in_flight(input ctx_state_e state);
    return state inside {CtxStaged, CtxLoad, CtxReady, CtxDecode, CtxOutput, CtxWriteback};
  endfunction

  function automatic logic is_ctx(input logic [CtxWidth-1:0] ctx, input int i);
    return int'(ctx) == i;
  endfunction

  // First free context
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

  // Queue reset: every job of the queue is flushed
  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      ctx_flush[i] = qreset_req[ctx_qid[i]] && (ctx_state[i] != CtxFree) &&
          (ctx_state[i] != CtxFetch);
    end
  end

  // Queues with a job in a context or in the fetch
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

  // Process interlock. Only jobs that read or write their record take part: a job with
  // COMBINE or HARQ stays staged while an older one of its process is in flight, and a
  // stopped job keeps its process held, and its context taken, until its last record write
  // has a response. Once its decode has ended, a job holds its process only through the
  // record part of its read-out, so a soft output alone, or one whose record part has ended,
  // holds nothing.
  //
  // A context stays in CtxWriteback for one cycle after its read-out is done. Counting that
  // cycle as in flight would take a released process back for a cycle, after a load of the
  // next job was already picked, so we leave CtxWriteback out of the in-flight states here.
  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      ctx_pid[i] = ctx_job[i].pid;
      ctx_uses_record[i] = (ctx_job[i].opcode == OpDecode) &&
          (ctx_job[i].combine || ctx_job[i].harq);
      ctx_readout[i] = ctx_wb_need[i] || ctx_wb_busy[i];
      ctx_live[i] = ctx_abort_load[i] || ctx_abort_dec[i] || ctx_rec_hold[i] ||
          (in_flight(ctx_state[i]) && ctx_state[i] != CtxWriteback) ||
          (ctx_readout[i] && ctx_wb_record[i]);
      ctx_units[i] = ctx_abort_load[i] || ctx_abort_dec[i] || ctx_abort_enc[i] ||
          ctx_wb_need[i] || ctx_wb_busy[i] || ctx_rec_hold[i];
    end
  end

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      ctx_held[i] = 1'b0;
      for (int j = 0; j < NumCtx; j++) begin
        if (j != i && older[j][i]) begin
          if (ctx_live[j] && ctx_uses_record[j] && ctx_pid[j] == ctx_pid[i]) begin
            ctx_held[i] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      load_eligible[i] = (ctx_state[i] == CtxStaged) && !ctx_flush[i] &&
          (ctx_job[i].opcode == OpDecode) && !(ctx_uses_record[i] && ctx_held[i]);
      enc_eligible[i] = (ctx_state[i] == CtxStaged) && !ctx_flush[i] &&
          (ctx_job[i].opcode == OpEncode) && !enc_start_pending[i];
      ready_eligible[i] = (ctx_state[i] == CtxReady) && !ctx_flush[i];
      cpl_offered[i] = cpl_valid && is_ctx(cpl_ctx, i);
      record_waiting[i] = ctx_rec_valid[i] && !cpl_offered[i];
      wb_eligible[i] = ctx_wb_need[i] && !ctx_flush[i] && !ctx_stopped[i] && !ctx_abort_dec[i];
      wb_cancel[i] = ctx_wb_need[i] && (ctx_flush[i] || ctx_stopped[i] || ctx_abort_dec[i]);
    end
  end

  // Oldest first in fetch order
  wk_sched_pick u_load_pick (
      .candidates(load_eligible),
      .older     (older),
      .valid     (load_pick_valid),
      .pick      (load_pick)
  );

  wk_sched_pick u_dec_pick (
      .candidates(ready_eligible),
      .older     (older),
      .valid     (dec_pick_valid),
      .pick      (dec_pick)
  );

  wk_sched_pick u_wb_pick (
      .candidates(wb_eligible),
      .older     (older),
      .valid     (wb_pick_valid),
      .pick      (wb_pick)
  );

  wk_sched_pick u_enc_pick (
      .candidates(enc_eligible),
      .older     (older),
      .valid     (enc_pick_valid),
      .pick      (enc_pick)
  );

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
endmodule
