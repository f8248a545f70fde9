// Buffer ownership, read-out hold, encode contexts and the process interlock of wk_sched,
// bound to it. The bounded proofs in dv/formal/sched check the same properties.
module wk_sched_own_sva
  import wk_pkg::*;
#(
    localparam int NumBufs  = 2,
    localparam int NumSlots = 2
) (
    input logic clk,
    input logic rst_n,

    input logic load_start_valid,
    input logic load_start_ready,
    input job_t load_job,
    input logic load_buf_sel,
    input logic load_done,

    input logic                dec_start_valid,
    input logic                dec_start_ready,
    input job_t                dec_job,
    input logic                dec_buf_sel,
    input logic                dec_released,
    input logic [CtxWidth-1:0] dec_released_ctx,
    input logic                dec_result_valid,
    input logic                dec_result_ready,
    input logic [CtxWidth-1:0] dec_result_ctx,
    input logic                dec_abort_valid,
    input logic [CtxWidth-1:0] dec_abort_ctx,
    input logic                dec_abort_done,

    input logic wb_start_valid,
    input logic wb_start_ready,
    input job_t wb_job,
    input logic wb_buf_sel,
    input logic wb_record,
    input logic wb_released,
    input logic wb_record_done,
    input logic wb_done,

    input logic                              enc_start_valid,
    input logic                              enc_start_ready,
    input job_t                              enc_job,
    input logic                              enc_result_valid,
    input logic                              enc_result_ready,
    input logic [CtxWidth-1:0]               enc_result_ctx,
    input logic                              enc_abort_valid,
    input logic [CtxWidth-1:0]               enc_abort_ctx,
    input logic                              enc_abort_done,
    input logic [NumSlots-1:0]               enc_slot_busy,
    input logic [NumSlots-1:0][CtxWidth-1:0] enc_slot_ctx,

    input logic [ NumCtx-1:0][3:0] ctx_state,
    input job_t                    ctx_job       [NumCtx],
    input logic [ NumCtx-1:0]      ctx_has_buf,
    input logic [ NumCtx-1:0]      ctx_buf,
    input logic [ NumCtx-1:0]      ctx_abort_load,
    input logic [ NumCtx-1:0]      ctx_abort_dec,
    input logic [ NumCtx-1:0]      ctx_wb_need,
    input logic [ NumCtx-1:0]      ctx_wb_busy,
    input logic [ NumCtx-1:0]      ctx_wb_record,
    input logic [ NumCtx-1:0]      ctx_rec_hold,
    input logic [NumBufs-1:0][2:0] buf_state
);
  localparam logic [3:0] CtxFree = 4'd0;
  localparam logic [3:0] CtxFetch = 4'd1;
  localparam logic [3:0] CtxStaged = 4'd2;
  localparam logic [3:0] CtxLoad = 4'd3;
  localparam logic [3:0] CtxDecode = 4'd5;
  localparam logic [3:0] CtxOutput = 4'd6;
  localparam logic [3:0] CtxWriteback = 4'd7;
  localparam logic [3:0] CtxEncode = 4'd8;
  localparam logic [2:0] BufFree = 3'd0;
  localparam logic [2:0] BufLoading = 3'd1;
  localparam logic [2:0] BufReady = 3'd2;
  localparam logic [2:0] BufDecoding = 3'd3;
  localparam logic [2:0] BufWriteback = 3'd4;

  logic load_run;
  logic load_run_buf;
  logic [CtxWidth-1:0] load_run_ctx;
  logic [NumBufs-1:0] dec_reading;
  logic [NumBufs-1:0][CtxWidth-1:0] dec_reader;
  logic [NumCtx-1:0] dec_holds;
  logic wb_run;
  logic wb_run_buf;
  logic [CtxWidth-1:0] wb_run_ctx;
  logic wb_reading;
  logic [NumBufs-1:0] grant;
  logic [NumBufs-1:0] own_valid;
  logic [NumBufs-1:0][CtxWidth-1:0] own_ctx;
  logic [NumCtx-1:0] enc_holds;

  wk_sched_own_track u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_start_valid(load_start_valid),
      .load_start_ready(load_start_ready),
      .load_ctx        (load_job.ctx),
      .load_buf_sel    (load_buf_sel),
      .load_done       (load_done),
      .dec_start_valid (dec_start_valid),
      .dec_start_ready (dec_start_ready),
      .dec_ctx         (dec_job.ctx),
      .dec_buf_sel     (dec_buf_sel),
      .dec_released    (dec_released),
      .dec_released_ctx(dec_released_ctx),
      .dec_result_valid(dec_result_valid),
      .dec_result_ready(dec_result_ready),
      .dec_result_ctx  (dec_result_ctx),
      .dec_abort_valid (dec_abort_valid),
      .dec_abort_ctx   (dec_abort_ctx),
      .dec_abort_done  (dec_abort_done),
      .wb_start_valid  (wb_start_valid),
      .wb_start_ready  (wb_start_ready),
      .wb_ctx          (wb_job.ctx),
      .wb_buf_sel      (wb_buf_sel),
      .wb_released     (wb_released),
      .wb_done         (wb_done),
      .enc_start_valid (enc_start_valid),
      .enc_start_ready (enc_start_ready),
      .enc_ctx         (enc_job.ctx),
      .enc_result_valid(enc_result_valid),
      .enc_result_ready(enc_result_ready),
      .enc_result_ctx  (enc_result_ctx),
      .enc_abort_valid (enc_abort_valid),
      .enc_abort_ctx   (enc_abort_ctx),
      .enc_abort_done  (enc_abort_done),
      .buf_state       (buf_state),
      .load_run        (load_run),
      .load_run_buf    (load_run_buf),
      .load_run_ctx    (load_run_ctx),
      .dec_reading     (dec_reading),
      .dec_reader      (dec_reader),
      .dec_holds       (dec_holds),
      .wb_run          (wb_run),
      .wb_run_buf      (wb_run_buf),
      .wb_run_ctx      (wb_run_ctx),
      .wb_reading      (wb_reading),
      .grant           (grant),
      .own_valid       (own_valid),
      .own_ctx         (own_ctx),
      .enc_holds       (enc_holds)
  );

  function automatic logic unit_state(input logic [3:0] state);
    return state inside {[CtxLoad : CtxWriteback]};
  endfunction

  function automatic logic job_state(input logic [3:0] state);
    return state != CtxFree && state != CtxFetch && state != CtxStaged;
  endfunction

  // Input buffers
  for (genvar b = 0; b < NumBufs; b++) begin : g_buf
    logic [$clog2(NumCtx+1)-1:0] holders;
    logic loading;
    logic write_back;

    always_comb begin
      holders = '0;
      for (int i = 0; i < NumCtx; i++) begin
        if (ctx_has_buf[i] && ctx_buf[i] == 1'(b)) holders++;
      end
    end

    assign loading = load_run && load_run_buf == 1'(b);
    assign write_back = buf_state[b] == BufWriteback || (wb_reading && wb_run_buf == 1'(b));

    // At most one owner, and a free buffer has none
    a_own_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        holders <= 1 && (buf_state[b] == BufFree) == (holders == '0))
    else $error("buffer %0d: %0d holders in state %0d", b, holders, buf_state[b]);

    a_own_holder :
    assert property (@(posedge clk) disable iff (!rst_n)
        own_valid[b] && buf_state[b] != BufFree |->
        ctx_has_buf[own_ctx[b]] && ctx_buf[own_ctx[b]] == 1'(b) && job_state(
        ctx_state[own_ctx[b]]
    ))
    else $error("buffer %0d: owner context %0d lost it", b, own_ctx[b]);

    a_own_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant[b] |-> buf_state[b] == BufLoading && ctx_has_buf[load_job.ctx] &&
        ctx_buf[load_job.ctx] == 1'(b) && ctx_state[load_job.ctx] == CtxLoad)
    else $error("buffer %0d: load offered to context %0d without the buffer", b, load_job.ctx);

    // Free exactly once per owner: no new owner before the free, no free without a new owner
    a_free_before_grant :
    assert property (@(posedge clk) disable iff (!rst_n) grant[b] |-> !own_valid[b])
    else
      $error(
          "buffer %0d: given to context %0d before context %0d freed it",
          b,
          load_job.ctx,
          own_ctx[b]
      );

    a_taken_by_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_state[b] != BufFree |-> own_valid[b] || grant[b])
    else $error("buffer %0d: left free without a load", b);

    // No unit works on a buffer that is free or that another job owns
    a_free_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_state[b] == BufFree |-> !loading && !dec_reading[b] &&
        !(wb_reading && wb_run_buf == 1'(b)))
    else $error("buffer %0d: freed while a unit still uses it", b);

    a_load_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        loading |-> buf_state[b] == BufLoading && own_valid[b] && own_ctx[b] == load_run_ctx)
    else $error("buffer %0d: loaded for context %0d in state %0d", b, load_run_ctx, buf_state[b]);

    a_decode_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_reading[b] |-> buf_state[b] == BufDecoding && own_valid[b] &&
        own_ctx[b] == dec_reader[b])
    else $error("buffer %0d: decoded for context %0d in state %0d", b, dec_reader[b], buf_state[b]);

    a_decode_offer :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_start_valid && dec_buf_sel == 1'(b) |->
        buf_state[b] == BufReady && own_valid[b] && own_ctx[b] == dec_job.ctx)
    else
      $error(
          "buffer %0d: decode offered for context %0d in state %0d", b, dec_job.ctx, buf_state[b]
      );

    // Write-back: neither loaded nor decoded until the read-out ends
    a_wb_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_back |-> !loading && !(load_start_valid && load_buf_sel == 1'(b)) &&
        !dec_reading[b] && !(dec_start_valid && dec_buf_sel == 1'(b)))
    else $error("buffer %0d: loaded or decoded during its write-back", b);

    a_wb_readout :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_reading && wb_run_buf == 1'(b) |->
        buf_state[b] == BufWriteback && own_valid[b] && own_ctx[b] == wb_run_ctx)
    else $error("buffer %0d: read out for context %0d in state %0d", b, wb_run_ctx, buf_state[b]);

    a_wb_offer :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_start_valid && wb_buf_sel == 1'(b) |->
        buf_state[b] == BufWriteback && own_valid[b] && own_ctx[b] == wb_job.ctx)
    else
      $error(
          "buffer %0d: write-back offered for context %0d in state %0d", b, wb_job.ctx, buf_state[b]
      );
  end

  // A read-out writes the record, the soft output or both
  a_readout_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_start_valid |-> (wb_record || wb_job.export_soft) && (!wb_record || wb_job.harq))
  else $error("read-out offered for context %0d with nothing to write", wb_job.ctx);

  // A context stays in use while a unit holds its job
  for (genvar i = 0; i < NumCtx; i++) begin : g_ctx
    logic held;
    logic past_staging;
    logic uses_record;
    logic soft_only;
    logic record_closed;

    assign held = (load_run && int'(load_run_ctx) == i) || dec_holds[i] ||
        (wb_run && int'(wb_run_ctx) == i);
    assign soft_only = (ctx_wb_need[i] || ctx_wb_busy[i]) && !ctx_wb_record[i];

    // End of the record part of the context's read-out, kept until the context is free
    always_ff @(posedge clk) begin
      if (!rst_n || ctx_state[i] == CtxFree) begin
        record_closed <= 1'b0;
      end else if (wb_record_done && wb_run && int'(wb_run_ctx) == i) begin
        record_closed <= 1'b1;
      end
    end

    // One owner through the read-out, which ends holding no buffer
    a_readout_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ctx_wb_need[i] || ctx_wb_busy[i]) && ctx_has_buf[i] |->
        buf_state[ctx_buf[i]] == BufWriteback)
    else $error("context %0d: read-out pending on a buffer in state %0d", i, buf_state[ctx_buf[i]]);

    a_readout_ends_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_wb_busy[i] ##1 !ctx_wb_busy[i] |-> !ctx_has_buf[i])
    else $error("context %0d: read-out ended holding its buffer", i);

    // Only a read-out that writes the record holds the process after a stop
    a_soft_no_hold :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $rose(
        ctx_rec_hold[i]
    ) |-> $past(
        ctx_wb_record[i]
    ))
    else $error("context %0d: a soft output holds the process", i);

    // The record part is open from the read-out's start to its reported end
    a_record_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_wb_busy[i] && ctx_wb_record[i] && !(wb_record_done && wb_run && int'(wb_run_ctx) == i)
        |=> ctx_wb_record[i])
    else $error("context %0d: record part closed before its end", i);

    a_record_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_record_done && wb_run && int'(wb_run_ctx) == i |=> !ctx_wb_record[i])
    else $error("context %0d: record part still open after its end", i);

    a_ctx_held :
    assert property (@(posedge clk) disable iff (!rst_n) held |-> job_state(ctx_state[i]))
    else $error("context %0d: reused while a unit holds its job", i);

    a_enc_held :
    assert property (@(posedge clk) disable iff (!rst_n) enc_holds[i] |-> ctx_state[i] == CtxEncode)
    else $error("context %0d: held by the encoder in state %0d", i, ctx_state[i]);

    // Process interlock among the jobs that read or write their record. A job whose decode
    // result is in and whose read-out writes the soft output alone, or has ended its record
    // part, no longer takes part.
    assign uses_record = ctx_job[i].opcode == OpDecode && (ctx_job[i].combine || ctx_job[i].harq);
    assign past_staging = (unit_state(
        ctx_state[i]
    ) && !(ctx_state[i] == CtxWriteback && (ctx_job[i].export_soft || record_closed) &&
           !ctx_wb_record[i])) || (load_run && int'(load_run_ctx) == i) || dec_holds[i] ||
        (wb_run && int'(wb_run_ctx) == i && !soft_only) || ctx_abort_load[i] || ctx_abort_dec[i] ||
        ((ctx_wb_need[i] || ctx_wb_busy[i]) && !soft_only) || ctx_rec_hold[i];

    for (genvar j = i + 1; j < NumCtx; j++) begin : g_other
      a_interlock_pair :
      assert property (@(posedge clk) disable iff (!rst_n)
          past_staging && g_ctx[j].past_staging && uses_record && g_ctx[j].uses_record |->
          ctx_job[i].pid != ctx_job[j].pid)
      else $error("contexts %0d and %0d of PID %0d both past staging", i, j, ctx_job[i].pid);
    end
  end

  // Encoder payload buffers: one context each, never handed twice
  a_enc_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_start_valid |-> !enc_holds[enc_job.ctx] && ctx_state[enc_job.ctx] == CtxStaged)
  else $error("encode offered for context %0d that the encoder holds", enc_job.ctx);

  a_enc_two :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(enc_holds) <= NumSlots)
  else $error("encoder holds %0d contexts", $countones(enc_holds));

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    a_slot_ctx :
    assert property (@(posedge clk) disable iff (!rst_n)
        enc_slot_busy[s] |-> enc_holds[enc_slot_ctx[s]] && ctx_state[enc_slot_ctx[s]] == CtxEncode)
    else $error("payload buffer %0d: context %0d is not encoding", s, enc_slot_ctx[s]);

    for (genvar t = s + 1; t < NumSlots; t++) begin : g_other
      a_slot_one :
      assert property (@(posedge clk) disable iff (!rst_n)
          enc_slot_busy[s] && enc_slot_busy[t] |-> enc_slot_ctx[s] != enc_slot_ctx[t])
      else $error("payload buffers %0d and %0d both hold context %0d", s, t, enc_slot_ctx[s]);
    end
  end

  // The decoder releases a job's buffer before its result, so a result never meets a context
  // that still holds a buffer other than for its write-back
  a_result_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_result_valid && !ctx_abort_dec[dec_result_ctx] &&
      ctx_state[dec_result_ctx] inside {CtxDecode, CtxOutput} |->
      !ctx_has_buf[dec_result_ctx] || buf_state[ctx_buf[dec_result_ctx]] == BufWriteback)
  else $error("decode result for context %0d before its buffer was released", dec_result_ctx);
endmodule
