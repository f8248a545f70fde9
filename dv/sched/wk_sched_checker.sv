// Scheduler invariants: buffer ownership, one record per descriptor, watchdog windows, age order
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
    input logic                      load_waiting,
    input logic                      dec_start_valid,
    input logic                      dec_start_ready,
    input job_t                      dec_job,
    input logic                      dec_buf_sel,
    input logic                      dec_waiting,
    input logic                      cpl_valid,
    input logic                      cpl_ready,
    input logic [    QueueWidth-1:0] cpl_qid,
    input logic [RingIndexWidth-1:0] cpl_index,
    input cpl_t                      cpl_record,
    input logic [     NumQueues-1:0] qreset_req,

    // Scheduler state
    input logic [   NumCtx-1:0][           2:0] ctx_state,
    input logic [   NumCtx-1:0][QueueWidth-1:0] ctx_qid,
    input logic [   NumCtx-1:0]                 ctx_has_buf,
    input logic [   NumCtx-1:0]                 ctx_buf,
    input logic [  NumBufs-1:0][           1:0] buf_state,
    input logic [ CtxWidth-1:0]                 cpl_ctx,
    input logic [WdogWidth-1:0]                 load_wdog,
    input logic [WdogWidth-1:0]                 out_wdog,
    input logic                                 load_busy,
    input logic                                 out_pick_valid,
    input logic [ CtxWidth-1:0]                 out_pick,

    // Contexts that could be picked
    input logic [NumCtx-1:0] load_eligible,
    input logic [NumCtx-1:0] ready_eligible,
    input logic [NumCtx-1:0] output_waiting
);
  localparam logic [2:0] CtxFree = 3'd0;
  localparam logic [1:0] BufFree = 2'd0;
  localparam logic [1:0] BufLoading = 2'd1;
  localparam logic [1:0] BufReady = 2'd2;
  localparam logic [1:0] BufDecoding = 2'd3;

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
  pick_t output_oldest;

  assign output_oldest = oldest(output_waiting);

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

  for (genvar i = 0; i < NumCtx; i++) begin : g_ctx
    a_free_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_state[i] != CtxFree ##1 ctx_state[i] == CtxFree |->
        !owed[i] || qreset_req[ctx_qid[i]]);

    a_no_free_fetch :
    assert property (@(posedge clk) disable iff (!rst_n)
        fetch_take && free_ctx == i |-> ctx_state[i] == CtxFree);
  end

  // Buffers: one owner at a time and the legal state order
  for (genvar b = 0; b < NumBufs; b++) begin : g_buf
    logic [$clog2(NumCtx+1)-1:0] owners;
    always_comb begin
      owners = '0;
      for (int i = 0; i < NumCtx; i++) begin
        if (ctx_has_buf[i] && ctx_buf[i] == 1'(b)) owners++;
      end
    end

    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        (buf_state[b] == BufFree) == (owners == '0) && owners <= 1);

    a_state_order :
    assert property (@(posedge clk) disable iff (!rst_n) buf_state[b] != $past(
        buf_state[b]
    ) |-> ($past(
        buf_state[b]
    ) == BufFree && buf_state[b] == BufLoading) || ($past(
        buf_state[b]
    ) == BufLoading && buf_state[b] inside {BufReady, BufFree}) || ($past(
        buf_state[b]
    ) == BufReady && buf_state[b] inside {BufDecoding, BufFree}) || ($past(
        buf_state[b]
    ) == BufDecoding && buf_state[b] == BufFree));

    a_load_into_loading :
    assert property (@(posedge clk) disable iff (!rst_n)
        load_start_valid && load_buf_sel == 1'(b) |-> buf_state[b] == BufLoading);

    a_decode_from_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_start_valid && dec_buf_sel == 1'(b) |-> buf_state[b] == BufReady);
  end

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

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_record
  ) && $stable(
      cpl_qid
  ) && $stable(
      cpl_index
  ));

  // Loads and decodes start, and output waits are charged, oldest job first in fetch order
  a_load_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      load_start_valid
  ) |-> load_oldest_q.valid && load_job.ctx == load_oldest_q.ctx);

  a_decode_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      dec_start_valid
  ) |-> ready_oldest_q.valid && dec_job.ctx == ready_oldest_q.ctx);

  a_output_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_pick_valid |-> output_oldest.valid && output_oldest.ctx == out_pick);

  // Watchdogs advance only in a wait on the job's own memory responses
  a_load_wdog :
  assert property (@(posedge clk) disable iff (!rst_n) load_wdog != '0 |-> $past(
      load_waiting
  ) && $past(
      load_busy
  ));

  a_out_wdog :
  assert property (@(posedge clk) disable iff (!rst_n) out_wdog != '0 |-> $past(
      dec_waiting
  ) && $past(
      out_pick_valid
  ));
endmodule
