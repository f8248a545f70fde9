// Read-out dispatch of the scheduler. We start the oldest pending read-out (record
// write-back, soft output or both), one at a time. A job stopped by an error stops its
// read-out, which still waits for the writes it issued. A watchdog expiry, a queue reset or a
// decoder abort aborts it instead, and then we keep the process interlock held past its
// record part while its record writes wait on a retired AXI ID. A read-out that had no record
// write taken by the client sets no hold, nor does a soft output. The client only shows
// whether any of its IDs is retired, so every hold clears together once none is.
module wk_sched_wb
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [WdogWidth-1:0] wdog_limit,

    // Oldest pending write-back
    input  logic                pick_valid,
    input  logic [CtxWidth-1:0] pick,
    input  job_t                pick_job,
    input  logic                pick_buf,
    input  logic                pick_record,
    output logic                start,

    // Contexts that stop a running write-back
    input logic [NumCtx-1:0] ctx_flush,
    input logic [NumCtx-1:0] ctx_stopped,
    input logic [NumCtx-1:0] ctx_abort_dec,
    input logic [NumCtx-1:0] ctx_wb_record,

    // Running write-back
    output logic                active,
    output logic [CtxWidth-1:0] ctx,
    output logic                abort_sent,
    output logic                wdog_hit,
    output logic [  NumCtx-1:0] ctx_rec_hold,

    wk_wb_if.sched wb
);
  logic abort_now;
  logic stop_now;
  logic stop_sent;
  logic wdog_expire;

  assign start = !wb.start_valid && pick_valid && !active;

  // Read-out watchdog
  wk_sched_wdog u_wdog (
      .clk    (clk),
      .rst_n  (rst_n),
      .waiting(active && !wb.start_valid && wb.waiting && !abort_sent),
      .limit  (wdog_limit),
      .expire (wdog_expire)
  );

  assign wdog_hit = wdog_expire && !wb.done;

  // An error of the job stops the read-out. A reset of its queue or a decoder abort, which
  // also marks the job stopped, aborts it.
  assign abort_now = active && !wb.start_valid && !abort_sent && !wb.done &&
      (ctx_flush[ctx] || ctx_abort_dec[ctx]);
  assign stop_now = active && !wb.start_valid && !abort_sent && !stop_sent && !wb.done &&
      ctx_stopped[ctx] && !ctx_flush[ctx] && !ctx_abort_dec[ctx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb.start_valid <= 1'b0;
      wb.stop <= 1'b0;
      wb.abort <= 1'b0;
      active <= 1'b0;
      ctx <= '0;
      abort_sent <= 1'b0;
      stop_sent <= 1'b0;
    end else begin
      wb.stop <= 1'b0;
      wb.abort <= 1'b0;

      if (wb.start_valid) begin
        if (wb.start_ready) begin
          wb.start_valid <= 1'b0;
        end
      end else if (start) begin
        wb.start_valid <= 1'b1;
        active <= 1'b1;
        ctx <= pick;
        abort_sent <= 1'b0;
        stop_sent <= 1'b0;
      end

      if (stop_now && !wdog_hit) begin
        wb.stop   <= 1'b1;
        stop_sent <= 1'b1;
      end

      if (abort_now || wdog_hit) begin
        wb.abort   <= 1'b1;
        abort_sent <= 1'b1;
      end

      if (active && wb.done) begin
        active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!wb.start_valid) begin
      wb.job <= pick_job;
      wb.buf_sel <= pick_buf;
      wb.record <= pick_record;
    end
  end

  // Retired record writes of stopped read-outs
  always_ff @(posedge clk) begin
    if (!rst_n || !wb.retired) begin
      ctx_rec_hold <= '0;
    end else if (active && wb.record_done && abort_sent && wb.issued && ctx_wb_record[ctx]) begin
      ctx_rec_hold[ctx] <= 1'b1;
    end
  end
endmodule
