// Encode dispatch of the scheduler. We offer the oldest staged encode job to the encoder,
// pass its results and abort completions back to the context logic, and run one watchdog per
// payload buffer of the encoder, so each of its two jobs is timed on its own waits. Aborts
// go out one at a time because abort_done names no context.
module wk_sched_enc
  import wk_pkg::*;
#(
    localparam int NumSlots = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [WdogWidth-1:0] wdog_limit,

    // Oldest staged encode job
    input  logic                pick_valid,
    input  job_t                pick_job,
    output logic                start_take,
    output logic [CtxWidth-1:0] start_ctx,
    output logic [  NumCtx-1:0] start_pending,

    // Result of either payload buffer, as its job ends
    output logic                   result_valid,
    output logic    [CtxWidth-1:0] result_ctx,
    output status_e                result_status,
    output logic    [         7:0] result_detail,

    // Aborts requested by the contexts, and their completion
    input  logic [  NumCtx-1:0] abort_req,
    output logic                abort_done,
    output logic [CtxWidth-1:0] abort_done_ctx,

    // Watchdog expiry per payload buffer
    output logic   [NumSlots-1:0]               timeout,
    output logic   [NumSlots-1:0][CtxWidth-1:0] timeout_ctx,
    output phase_e [NumSlots-1:0]               timeout_phase,

    wk_enc_if.sched enc
);
  logic abort_busy;
  logic [CtxWidth-1:0] abort_ctx;
  logic abort_pick_valid;
  logic [CtxWidth-1:0] abort_pick;

  // Start
  assign start_take = enc.start_valid && enc.start_ready;
  assign start_ctx  = enc.job.ctx;

  always_comb begin
    start_pending = '0;
    if (enc.start_valid) start_pending[enc.job.ctx] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc.start_valid <= 1'b0;
    end else if (enc.start_valid) begin
      if (enc.start_ready) enc.start_valid <= 1'b0;
    end else if (pick_valid) begin
      enc.start_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!enc.start_valid) begin
      enc.job <= pick_job;
    end
  end

  // Results
  assign enc.result_ready = 1'b1;
  assign result_valid = enc.result_valid;
  assign result_ctx = enc.result_ctx;
  assign result_status = enc.result_status;
  assign result_detail = enc.result_detail;

  // Aborts
  always_comb begin
    abort_pick_valid = 1'b0;
    abort_pick = '0;
    for (int i = 0; i < NumCtx; i++) begin
      if (abort_req[i] && !abort_pick_valid) begin
        abort_pick_valid = 1'b1;
        abort_pick = CtxWidth'(unsigned'(i));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc.abort_valid <= 1'b0;
      abort_busy <= 1'b0;
      abort_ctx <= '0;
    end else begin
      enc.abort_valid <= 1'b0;
      if (!abort_busy && abort_pick_valid) begin
        enc.abort_valid <= 1'b1;
        abort_busy <= 1'b1;
        abort_ctx <= abort_pick;
      end else if (abort_busy && enc.abort_done) begin
        abort_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!abort_busy) begin
      enc.abort_ctx <= abort_pick;
    end
  end

  assign abort_done = abort_busy && enc.abort_done;
  assign abort_done_ctx = abort_ctx;

  // Watchdog of each payload buffer's job
  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    logic waiting;
    logic expire;

    assign waiting = enc.slot_busy[s] && enc.slot_waiting[s] && !abort_req[enc.slot_ctx[s]];

    wk_sched_wdog u_wdog (
        .clk    (clk),
        .rst_n  (rst_n),
        .waiting(waiting),
        .limit  (wdog_limit),
        .expire (expire)
    );

    assign timeout[s] = expire && !(enc.result_valid && enc.result_ctx == enc.slot_ctx[s]);
    assign timeout_ctx[s] = enc.slot_ctx[s];
    assign timeout_phase[s] = enc.slot_phase[s];
  end
endmodule
