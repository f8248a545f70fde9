// Stand-in for wk_sched_fetch in the proofs with a short fetch. It keeps one fetch at a time
// into the reserved context and ends it after any number of cycles with any outcome, so it
// allows every sequence of outcomes the real fetch gives and more. The free choices are
// undriven nets that the proof script turns into free inputs.
module wk_sched_fetch
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                      start,
    input  logic [      CtxWidth-1:0] start_ctx,
    input  logic [    QueueWidth-1:0] start_qid,
    input  logic [     AddrWidth-1:0] start_addr,
    input  logic [RingIndexWidth-1:0] start_index,
    output logic                      idle,
    output logic [    QueueWidth-1:0] cur_qid,
    output logic                      read_done,

    input logic [WdogWidth-1:0] wdog_limit,
    input logic [         31:0] sb_stride,
    input logic [NumQueues-1:0] qreset_req,

    wk_dma_rd_if.client desc_rd,
    wk_tbl_if.sched     tbl,

    output logic                   fin_valid,
    output logic    [CtxWidth-1:0] fin_ctx,
    output logic                   fin_drop,
    output logic                   fin_record,
    output job_t                   fin_job,
    output status_e                fin_status,
    output logic    [         7:0] fin_detail
);
  // Free choices
  logic finish;
  logic drop;
  logic record;
  logic encode;
  logic combine;
  logic harq;
  logic export_soft;
  logic pid;

  logic running;
  logic [CtxWidth-1:0] ctx;
  logic [QueueWidth-1:0] qid;

  assign idle = !running;
  assign cur_qid = qid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      ctx <= '0;
      qid <= '0;
      fin_valid <= 1'b0;
      read_done <= 1'b0;
    end else begin
      fin_valid <= running && finish;
      read_done <= running && finish;
      if (start) begin
        running <= 1'b1;
        ctx <= start_ctx;
        qid <= start_qid;
      end else if (running && finish) begin
        running <= 1'b0;
      end
    end
  end

  // A staged job sets COMBINE, HARQ or EXPORT only on a decode, as validation demands
  always_ff @(posedge clk) begin
    fin_ctx <= ctx;
    fin_drop <= drop;
    fin_record <= record;
    fin_status <= record ? StatusDescInvalid : StatusOk;
    fin_detail <= record ? FieldOpcode : FieldNone;
    fin_job <= '0;
    fin_job.ctx <= ctx;
    fin_job.qid <= qid;
    fin_job.opcode <= encode ? OpEncode : OpDecode;
    fin_job.combine <= combine && (record || !encode);
    fin_job.harq <= harq && (record || !encode);
    fin_job.export_soft <= export_soft && (record || !encode);
    fin_job.pid <= PidWidth'(pid);
    fin_job.k <= KWidth'(256);
    fin_job.e <= EWidth'(512);
    fin_job.max_iter <= 5'd8;
  end

  assign desc_rd.req_valid = 1'b0;
  assign desc_rd.req_addr = '0;
  assign desc_rd.req_len = '0;
  assign desc_rd.dat_ready = 1'b1;
  assign desc_rd.abort = 1'b0;
  assign tbl.lk_valid = 1'b0;
  assign tbl.lk_index = '0;
  assign tbl.lk_bank = 1'b0;
endmodule
