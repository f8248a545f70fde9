// Descriptor fetch against its copy with row M47 applied, both driven by the same inputs
module wk_sched_fetch_miter
  import wk_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            start,
    input logic      [       CtxWidth-1:0] start_ctx,
    input logic      [     QueueWidth-1:0] start_qid,
    input logic      [      AddrWidth-1:0] start_addr,
    input logic      [ RingIndexWidth-1:0] start_index,
    input logic      [      WdogWidth-1:0] wdog_limit,
    input logic      [               31:0] sb_stride,
    input logic      [      NumQueues-1:0] qreset_req,
    input logic                            desc_req_ready,
    input logic                            desc_dat_valid,
    input logic      [   AxiDataWidth-1:0] desc_dat_data,
    input logic      [ BeatCountWidth-1:0] desc_dat_count,
    input logic                            desc_dat_last,
    input logic                            desc_dat_error,
    input logic                            desc_busy,
    input logic                            desc_axi_pending,
    input logic                            desc_axi_beat,
    input logic                            tbl_lk_done,
    input il_entry_t                       tbl_lk_entry,
    input logic                            tbl_lk_ok,
    input logic                            tbl_lk_cf
);
  localparam logic [3:0] StateChecks = 4'd4;

  wk_dma_rd_if rd_gold ();
  wk_dma_rd_if rd_mutant ();
  wk_tbl_if tbl_gold ();
  wk_tbl_if tbl_mutant ();

  typedef struct packed {
    logic idle;
    logic [QueueWidth-1:0] cur_qid;
    logic read_done;
    logic fin_valid;
    logic [CtxWidth-1:0] fin_ctx;
    logic fin_drop;
    logic fin_record;
    job_t fin_job;
    status_e fin_status;
    logic [7:0] fin_detail;
    logic req_valid;
    logic [AddrWidth-1:0] req_addr;
    logic [XferLenWidth-1:0] req_len;
    logic dat_ready;
    logic abort;
    logic lk_valid;
    logic [TableIndexWidth-1:0] lk_index;
    logic lk_bank;
  } outputs_t;

  outputs_t gold;
  outputs_t mutant;

  wk_sched_fetch u_gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_ctx  (start_ctx),
      .start_qid  (start_qid),
      .start_addr (start_addr),
      .start_index(start_index),
      .idle       (gold.idle),
      .cur_qid    (gold.cur_qid),
      .read_done  (gold.read_done),
      .wdog_limit (wdog_limit),
      .sb_stride  (sb_stride),
      .qreset_req (qreset_req),
      .desc_rd    (rd_gold.client),
      .tbl        (tbl_gold.sched),
      .fin_valid  (gold.fin_valid),
      .fin_ctx    (gold.fin_ctx),
      .fin_drop   (gold.fin_drop),
      .fin_record (gold.fin_record),
      .fin_job    (gold.fin_job),
      .fin_status (gold.fin_status),
      .fin_detail (gold.fin_detail)
  );

  wk_sched_fetch_mutant u_mutant (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_ctx  (start_ctx),
      .start_qid  (start_qid),
      .start_addr (start_addr),
      .start_index(start_index),
      .idle       (mutant.idle),
      .cur_qid    (mutant.cur_qid),
      .read_done  (mutant.read_done),
      .wdog_limit (wdog_limit),
      .sb_stride  (sb_stride),
      .qreset_req (qreset_req),
      .desc_rd    (rd_mutant.client),
      .tbl        (tbl_mutant.sched),
      .fin_valid  (mutant.fin_valid),
      .fin_ctx    (mutant.fin_ctx),
      .fin_drop   (mutant.fin_drop),
      .fin_record (mutant.fin_record),
      .fin_job    (mutant.fin_job),
      .fin_status (mutant.fin_status),
      .fin_detail (mutant.fin_detail)
  );

  // Shared inputs
  assign rd_gold.req_ready = desc_req_ready;
  assign rd_gold.dat_valid = desc_dat_valid;
  assign rd_gold.dat_data = desc_dat_data;
  assign rd_gold.dat_count = desc_dat_count;
  assign rd_gold.dat_last = desc_dat_last;
  assign rd_gold.dat_error = desc_dat_error;
  assign rd_gold.busy = desc_busy;
  assign rd_gold.axi_pending = desc_axi_pending;
  assign rd_gold.axi_beat = desc_axi_beat;
  assign tbl_gold.lk_done = tbl_lk_done;
  assign tbl_gold.lk_entry = tbl_lk_entry;
  assign tbl_gold.lk_ok = tbl_lk_ok;
  assign tbl_gold.lk_cf = tbl_lk_cf;

  assign rd_mutant.req_ready = desc_req_ready;
  assign rd_mutant.dat_valid = desc_dat_valid;
  assign rd_mutant.dat_data = desc_dat_data;
  assign rd_mutant.dat_count = desc_dat_count;
  assign rd_mutant.dat_last = desc_dat_last;
  assign rd_mutant.dat_error = desc_dat_error;
  assign rd_mutant.busy = desc_busy;
  assign rd_mutant.axi_pending = desc_axi_pending;
  assign rd_mutant.axi_beat = desc_axi_beat;
  assign tbl_mutant.lk_done = tbl_lk_done;
  assign tbl_mutant.lk_entry = tbl_lk_entry;
  assign tbl_mutant.lk_ok = tbl_lk_ok;
  assign tbl_mutant.lk_cf = tbl_lk_cf;

  // Outputs on the interfaces
  assign gold.req_valid = rd_gold.req_valid;
  assign gold.req_addr = rd_gold.req_addr;
  assign gold.req_len = rd_gold.req_len;
  assign gold.dat_ready = rd_gold.dat_ready;
  assign gold.abort = rd_gold.abort;
  assign gold.lk_valid = tbl_gold.lk_valid;
  assign gold.lk_index = tbl_gold.lk_index;
  assign gold.lk_bank = tbl_gold.lk_bank;

  assign mutant.req_valid = rd_mutant.req_valid;
  assign mutant.req_addr = rd_mutant.req_addr;
  assign mutant.req_len = rd_mutant.req_len;
  assign mutant.dat_ready = rd_mutant.dat_ready;
  assign mutant.abort = rd_mutant.abort;
  assign mutant.lk_valid = tbl_mutant.lk_valid;
  assign mutant.lk_index = tbl_mutant.lk_index;
  assign mutant.lk_bank = tbl_mutant.lk_bank;

  // Every register of the two copies but the circulation flag
  logic same_state;

  assign same_state = (u_gold.state == u_mutant.state) && (u_gold.ctx == u_mutant.ctx) &&
      (u_gold.qid == u_mutant.qid) && (u_gold.index == u_mutant.index) &&
      (u_gold.raw == u_mutant.raw) && (u_gold.beats == u_mutant.beats) &&
      (u_gold.read_error == u_mutant.read_error) && (u_gold.timed_out == u_mutant.timed_out) &&
      (u_gold.drop == u_mutant.drop) && (u_gold.wdog == u_mutant.wdog) &&
      (u_gold.is_decode == u_mutant.is_decode) && (u_gold.e_times5 == u_mutant.e_times5) &&
      (u_gold.k_times6 == u_mutant.k_times6) && (u_gold.ncb == u_mutant.ncb) &&
      (u_gold.in_end == u_mutant.in_end) && (u_gold.out_end == u_mutant.out_end) &&
      (u_gold.soft_end == u_mutant.soft_end) &&
      (u_gold.bad == u_mutant.bad) && (u_gold.entry == u_mutant.entry) &&
      (u_gold.entry_ok == u_mutant.entry_ok) && (u_gold.entry_cf == u_mutant.entry_cf) &&
      (gold.read_done == mutant.read_done) && (gold.fin_valid == mutant.fin_valid) &&
      (gold.fin_ctx == mutant.fin_ctx) && (gold.fin_drop == mutant.fin_drop) &&
      (gold.fin_record == mutant.fin_record) && (gold.fin_job == mutant.fin_job) &&
      (gold.fin_status == mutant.fin_status) && (gold.fin_detail == mutant.fin_detail) &&
      (rd_gold.req_valid == rd_mutant.req_valid) && (rd_gold.req_addr == rd_mutant.req_addr) &&
      (rd_gold.abort == rd_mutant.abort) && (tbl_gold.lk_valid == tbl_mutant.lk_valid);

  // Both copies power up alike, the flag included, and start in reset
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n && same_state && u_gold.no_circulation == u_mutant.no_circulation);
    end else begin
      assert (same_state);
    end
    assert (gold == mutant);
    // The flag where the checks step reads it
    if (u_gold.state == StateChecks) begin
      assert (u_gold.no_circulation == u_mutant.no_circulation);
    end
  end
endmodule
