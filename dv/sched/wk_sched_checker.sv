// Scheduler invariants: buffer ownership, one record per descriptor, process interlock, age and
// encode result order
module wk_sched_checker
  import wk_pkg::*;
#(
    localparam int NumBufs = 2
) (
    input logic clk,
    input logic rst_n,

    // Handshakes
    input logic                      fetch_take,
    input logic [      CtxWidth-1:0] free_ctx,
    input logic                      load_start_valid,
    input logic                      load_start_ready,
    input job_t                      load_job,
    input logic                      load_buf_sel,
    input logic                      dec_start_valid,
    input logic                      dec_start_ready,
    input job_t                      dec_job,
    input logic                      dec_buf_sel,
    input logic                      wb_start_valid,
    input logic                      wb_start_ready,
    input job_t                      wb_job,
    input logic                      wb_buf_sel,
    input logic                      wb_record,
    input logic                      wb_released,
    input logic                      wb_record_done,
    input logic                      wb_done,
    input logic                      wb_issued,
    input logic                      enc_start_valid,
    input logic                      enc_start_ready,
    input job_t                      enc_job,
    input logic                      enc_result_valid,
    input logic [      CtxWidth-1:0] enc_result_ctx,
    input logic                      cpl_valid,
    input logic                      cpl_ready,
    input logic [    QueueWidth-1:0] cpl_qid,
    input logic [RingIndexWidth-1:0] cpl_index,
    input cpl_t                      cpl_record,
    input logic [     NumQueues-1:0] qreset_req,
    input logic                      dec_released,
    input logic [      CtxWidth-1:0] dec_released_ctx,
    input logic                      dec_released_crc_pass,

    // Scheduler state
    input logic [  NumCtx-1:0][           3:0] ctx_state,
    input logic [  NumCtx-1:0][QueueWidth-1:0] ctx_qid,
    input logic [  NumCtx-1:0][  PidWidth-1:0] ctx_pid,
    input logic [  NumCtx-1:0]                 ctx_uses_record,
    input logic [  NumCtx-1:0]                 ctx_has_buf,
    input logic [  NumCtx-1:0]                 ctx_buf,
    input logic [  NumCtx-1:0]                 ctx_abort_load,
    input logic [  NumCtx-1:0]                 ctx_abort_dec,
    input logic [  NumCtx-1:0]                 ctx_abort_enc,
    input logic [  NumCtx-1:0]                 ctx_wb_need,
    input logic [  NumCtx-1:0]                 ctx_wb_busy,
    input logic [  NumCtx-1:0]                 ctx_wb_record,
    input job_t                                ctx_job        [NumCtx],
    input logic [  NumCtx-1:0]                 ctx_rec_hold,
    input logic [  NumCtx-1:0][    NumCtx-1:0] older,
    input logic [ NumBufs-1:0][           2:0] buf_state,
    input logic [CtxWidth-1:0]                 cpl_ctx,
    input logic                                wb_active,
    input logic [CtxWidth-1:0]                 wb_ctx,
    input logic                                out_counting,
    input logic [CtxWidth-1:0]                 out_ctx,

    // Contexts that could be picked
    input logic [NumCtx-1:0] load_eligible,
    input logic [NumCtx-1:0] ready_eligible
);
  localparam logic [3:0] CtxFree = 4'd0;
  localparam logic [3:0] CtxStaged = 4'd2;
  localparam logic [3:0] CtxOutput = 4'd6;
  localparam logic [3:0] CtxEncode = 4'd8;
  localparam logic [2:0] BufFree = 3'd0;
  localparam logic [2:0] BufLoading = 3'd1;
  localparam logic [2:0] BufReady = 3'd2;
  localparam logic [2:0] BufDecoding = 3'd3;
  localparam logic [2:0] BufWriteback = 3'd4;

  // Age of every context, as the count of fetches before the one that reserved it
  logic [31:0] fetch_count;
  logic [NumCtx-1:0][31:0] fetched_at;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_count <= '0;
    end else if (fetch_take) begin
      fetch_count <= fetch_count + 1'b1;
      fetched_at[free_ctx] <= fetch_count;
    end
  end

  typedef struct packed {
    logic valid;
    logic [CtxWidth-1:0] ctx;
  } pick_t;

  function automatic pick_t oldest(input logic [NumCtx-1:0] candidates);
    pick_t pick;
    pick = '0;
    for (int i = 0; i < NumCtx; i++) begin
      if (candidates[i] && (!pick.valid || fetched_at[i] < fetched_at[pick.ctx])) begin
        pick.valid = 1'b1;
        pick.ctx   = CtxWidth'(unsigned'(i));
      end
    end
    return pick;
  endfunction

  // The oldest candidates of the cycle in which a start is picked
  pick_t load_oldest_q;
  pick_t ready_oldest_q;

  always_ff @(posedge clk) begin
    load_oldest_q  <= oldest(load_eligible);
    ready_oldest_q <= oldest(ready_eligible);
  end

  // Shadow: a fetched descriptor is owed one record until its record or its queue reset
  logic [NumCtx-1:0] owed;
  logic [NumCtx-1:0][QueueWidth-1:0] owed_qid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else begin
      if (cpl_valid && cpl_ready) begin
        owed[cpl_ctx] <= 1'b0;
      end
      for (int i = 0; i < NumCtx; i++) begin
        if (ctx_state[i] == CtxFree && qreset_req[owed_qid[i]]) begin
          owed[i] <= 1'b0;
        end
      end
      if (fetch_take) begin
        owed[free_ctx] <= 1'b1;
        owed_qid[free_ctx] <= ctx_qid[free_ctx];
      end
    end
  end

  // One record per descriptor, and a context is freed only by its record or a reset
  a_record_owed :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && cpl_ready |-> owed[cpl_ctx]);

  a_record_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> cpl_qid == ctx_qid[cpl_ctx] && cpl_record.index == cpl_index);

  // A record waits for its write-back, except a TIMEOUT record
  a_record_after_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl_record.status != StatusTimeout |->
      !ctx_wb_need[cpl_ctx] && !ctx_wb_busy[cpl_ctx]);

  for (genvar i = 0; i < NumCtx; i++) begin : g_ctx
    a_free_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_state[i] != CtxFree ##1 ctx_state[i] == CtxFree |->
        !owed[i] || qreset_req[ctx_qid[i]]);

    a_no_free_fetch :
    assert property (@(posedge clk) disable iff (!rst_n)
        fetch_take && free_ctx == i |-> ctx_state[i] == CtxFree);

    a_free_holds_nothing :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_state[i] == CtxFree |-> !ctx_has_buf[i] && !ctx_abort_load[i] && !ctx_abort_dec[i] &&
        !ctx_abort_enc[i] && !ctx_wb_need[i] && !ctx_wb_busy[i]);
  end

  // Buffers: one owner at a time and the legal state order
  for (genvar b = 0; b < NumBufs; b++) begin : g_buf
    logic [$clog2(NumCtx+1)-1:0] owners;
    logic [CtxWidth-1:0] owner;
    always_comb begin
      owners = '0;
      owner  = '0;
      for (int i = 0; i < NumCtx; i++) begin
        if (ctx_has_buf[i] && ctx_buf[i] == 1'(b)) begin
          owners++;
          owner = CtxWidth'(unsigned'(i));
        end
      end
    end

    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        (buf_state[b] == BufFree) == (owners == '0) && owners <= 1);

    // In the first cycle after a reset of one cycle, $past still holds the state from before
    // the reset, so that cycle is left out here and wherever a past sample is compared
    a_state_order :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && buf_state[b] != $past(
        buf_state[b]
    ) |-> ($past(
        buf_state[b]
    ) == BufFree && buf_state[b] == BufLoading) || ($past(
        buf_state[b]
    ) == BufLoading && buf_state[b] inside {BufReady, BufFree}) || ($past(
        buf_state[b]
    ) == BufReady && buf_state[b] inside {BufDecoding, BufFree}) || ($past(
        buf_state[b]
    ) == BufDecoding && buf_state[b] inside {BufWriteback, BufFree}) || ($past(
        buf_state[b]
    ) == BufWriteback && buf_state[b] == BufFree));

    // A buffer in write-back belongs to a job whose write-back is due or running
    a_writeback_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_state[b] == BufWriteback |-> ctx_wb_need[owner] || ctx_wb_busy[owner]);

    a_load_into_loading :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_start_valid && load_buf_sel == 1'(b) |-> buf_state[b] == BufLoading);

    a_decode_from_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_start_valid && dec_buf_sel == 1'(b) |-> buf_state[b] == BufReady);

    a_writeback_from_own :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_start_valid && wb_buf_sel == 1'(b) |->
        buf_state[b] == BufWriteback && owners == 1 && owner == wb_job.ctx);
  end

  // Read-out of the buffer after the output pass: a failed HARQ decode or an export keeps its
  // buffer, a job with neither frees it at once
  logic released_keep;
  logic released_checked;
  logic [NumCtx-1:0] ctx_harq;
  logic [NumCtx-1:0] ctx_export;

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      ctx_harq[i]   = ctx_job[i].harq;
      ctx_export[i] = ctx_job[i].export_soft;
    end
  end

  assign released_keep = (ctx_harq[dec_released_ctx] && !dec_released_crc_pass) ||
      ctx_export[dec_released_ctx];
  assign released_checked = dec_released && ctx_has_buf[dec_released_ctx] &&
      !ctx_abort_dec[dec_released_ctx] && !qreset_req[ctx_qid[dec_released_ctx]];

  logic released_buf;
  logic released_record;
  logic [CtxWidth-1:0] released_ctx_q;
  logic released_buf_q;
  logic released_keep_q;
  logic released_record_q;

  assign released_buf = ctx_buf[dec_released_ctx];
  assign released_record = ctx_harq[dec_released_ctx] && !dec_released_crc_pass;

  always_ff @(posedge clk) begin
    released_ctx_q <= dec_released_ctx;
    released_buf_q <= released_buf;
    released_keep_q <= released_keep;
    released_record_q <= released_record;
  end

  a_readout_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      released_checked |=> buf_state[released_buf_q] == (released_keep_q ? BufWriteback : BufFree));

  a_readout_record_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      released_checked && released_keep |=> ctx_wb_record[released_ctx_q] == released_record_q);

  // A read-out writes the record, the soft output or both, from the owner's buffer
  a_readout_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_start_valid |-> (wb_record || wb_job.export_soft) && wb_record == ctx_wb_record[wb_job.ctx] &&
      (!wb_record || wb_job.harq));

  // One owner through the read-out, which ends holding no buffer. A buffer leaves the
  // read-out only to FREE (a_state_order).
  for (genvar i = 0; i < NumCtx; i++) begin : g_readout
    a_readout_ends_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_wb_busy[i] ##1 !ctx_wb_busy[i] |-> !ctx_has_buf[i]);

    a_readout_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ctx_wb_need[i] || ctx_wb_busy[i]) && ctx_has_buf[i] |->
        buf_state[ctx_buf[i]] == BufWriteback);

    // Only a read-out that writes the record can hold the process after a stop. The hold
    // is taken in the cycle that closes the record part.
    a_soft_no_hold :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $rose(
        ctx_rec_hold[i]
    ) |-> $past(
        ctx_wb_record[i]
    ));

    // The record part stays open through the read-out until its end is reported
    a_record_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_wb_busy[i] && ctx_wb_record[i] && !(wb_record_done && wb_ctx == CtxWidth'(i)) |=>
        ctx_wb_record[i]);
  end

  // Interlock release at the end of the record part, not at wb.done: the soft output's
  // responses may still be out. The record part ends once per read-out, no later than done.
  logic record_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || (wb_active && wb_done)) begin
      record_seen <= 1'b0;
    end else if (wb_record_done) begin
      record_seen <= 1'b1;
    end
  end

  a_record_done_active :
  assert property (@(posedge clk) disable iff (!rst_n) wb_record_done |-> wb_active && !record_seen);

  a_record_done_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_active && wb_done |-> wb_record_done || record_seen);

  a_record_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_active && wb_record_done |=> !ctx_wb_record[$past(
      wb_ctx
  )]);

  // Process interlock: a job that uses its record loads only when no older job of its
  // process is in flight or still has record writes out. Once its decode result is in, a job
  // holds its process only while the record part of its read-out is open, so neither a soft
  // output nor the cycle between the end of the read-out and the record holds it.
  logic [NumCtx-1:0] live;
  logic load_held;

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      live[i] = (ctx_state[i] inside {[CtxStaged : CtxOutput]}) || ctx_abort_load[i] ||
          ctx_abort_dec[i] || ((ctx_wb_need[i] || ctx_wb_busy[i]) && ctx_wb_record[i]);
    end
    load_held = 1'b0;
    for (int j = 0; j < NumCtx; j++) begin
      if (older[j][load_job.ctx] && live[j] && ctx_uses_record[j] &&
          ctx_pid[j] == ctx_pid[load_job.ctx]) begin
        load_held = 1'b1;
      end
    end
  end

  a_interlock :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $rose(
      load_start_valid
  ) && ctx_uses_record[load_job.ctx] |-> !load_held);

  // Write-back unit: one job at a time, and events only while it runs
  a_wb_released :
  assert property (@(posedge clk) disable iff (!rst_n) wb_released |-> wb_active);

  a_wb_done :
  assert property (@(posedge clk) disable iff (!rst_n) wb_done |-> wb_active);

  a_wb_busy_one :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      ctx_wb_busy
  ) <= 1 && (ctx_wb_busy != '0) == wb_active);

  a_wb_busy_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) wb_active |-> ctx_wb_busy[wb_ctx]);

  // A write-back that had no record write taken by the client leaves its process free
  a_rec_hold_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_active && wb_done && !wb_issued |=> !ctx_rec_hold[$past(
      wb_ctx
  )]);

  // Encode results, in any order between the encoder's two payload buffers
  a_enc_result_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_result_valid |-> ctx_state[enc_result_ctx] == CtxEncode);

  a_enc_from_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_start_valid |-> ctx_state[enc_job.ctx] == CtxStaged && enc_job.opcode == OpEncode);

  // Handshake rules of the starts and the record
  a_load_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_start_valid && !load_start_ready |=> load_start_valid && $stable(
      load_job
  ) && $stable(
      load_buf_sel
  ));

  a_dec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_start_valid && !dec_start_ready |=> dec_start_valid && $stable(
      dec_job
  ) && $stable(
      dec_buf_sel
  ));

  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_start_valid && !wb_start_ready |=> wb_start_valid && $stable(
      wb_job
  ) && $stable(
      wb_buf_sel
  ));

  a_enc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_start_valid && !enc_start_ready |=> enc_start_valid && $stable(
      enc_job
  ));

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_record
  ) && $stable(
      cpl_qid
  ) && $stable(
      cpl_index
  ));

  // Loads and decodes start oldest job first in fetch order
  a_load_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $rose(
      load_start_valid
  ) |-> load_oldest_q.valid && load_job.ctx == load_oldest_q.ctx);

  a_decode_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $rose(
      dec_start_valid
  ) |-> ready_oldest_q.valid && dec_job.ctx == ready_oldest_q.ctx);

  // The output window counts only for the live job that the drain holds, so a job queued
  // behind it is paused, and a window never passes from one job to the next
  a_out_wdog_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_counting |-> ctx_state[out_ctx] == CtxOutput && !ctx_abort_dec[out_ctx]);

  a_out_wdog_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && out_counting && $past(
      out_counting
  ) |-> $stable(
      out_ctx
  ));
endmodule
