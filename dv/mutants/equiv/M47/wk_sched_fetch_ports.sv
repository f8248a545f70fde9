// Descriptor fetch with its interfaces brought out as plain ports
module wk_sched_fetch_ports
  import wk_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  logic      [       CtxWidth-1:0] start_ctx,
    input  logic      [     QueueWidth-1:0] start_qid,
    input  logic      [      AddrWidth-1:0] start_addr,
    input  logic      [ RingIndexWidth-1:0] start_index,
    output logic                            idle,
    output logic      [     QueueWidth-1:0] cur_qid,
    output logic                            read_done,
    input  logic      [      WdogWidth-1:0] wdog_limit,
    input  logic      [               31:0] sb_stride,
    input  logic      [      NumQueues-1:0] qreset_req,

    output logic                            desc_req_valid,
    input  logic                            desc_req_ready,
    output logic      [      AddrWidth-1:0] desc_req_addr,
    output logic      [   XferLenWidth-1:0] desc_req_len,
    input  logic                            desc_dat_valid,
    output logic                            desc_dat_ready,
    input  logic      [   AxiDataWidth-1:0] desc_dat_data,
    input  logic      [ BeatCountWidth-1:0] desc_dat_count,
    input  logic                            desc_dat_last,
    input  logic                            desc_dat_error,
    output logic                            desc_abort,
    input  logic                            desc_busy,
    input  logic                            desc_axi_pending,
    input  logic                            desc_axi_beat,

    output logic                            tbl_lk_valid,
    output logic      [TableIndexWidth-1:0] tbl_lk_index,
    output logic                            tbl_lk_bank,
    input  logic                            tbl_lk_done,
    input  il_entry_t                       tbl_lk_entry,
    input  logic                            tbl_lk_ok,
    input  logic                            tbl_lk_cf,

    output logic                            fin_valid,
    output logic      [       CtxWidth-1:0] fin_ctx,
    output logic                            fin_drop,
    output logic                            fin_record,
    output job_t                            fin_job,
    output status_e                         fin_status,
    output logic      [                7:0] fin_detail
);
  wk_dma_rd_if desc_rd ();
  wk_tbl_if tbl ();

  wk_sched_fetch u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_ctx  (start_ctx),
      .start_qid  (start_qid),
      .start_addr (start_addr),
      .start_index(start_index),
      .idle       (idle),
      .cur_qid    (cur_qid),
      .read_done  (read_done),
      .wdog_limit (wdog_limit),
      .sb_stride  (sb_stride),
      .qreset_req (qreset_req),
      .desc_rd    (desc_rd.client),
      .tbl        (tbl.sched),
      .fin_valid  (fin_valid),
      .fin_ctx    (fin_ctx),
      .fin_drop   (fin_drop),
      .fin_record (fin_record),
      .fin_job    (fin_job),
      .fin_status (fin_status),
      .fin_detail (fin_detail)
  );

  assign desc_req_valid = desc_rd.req_valid;
  assign desc_req_addr = desc_rd.req_addr;
  assign desc_req_len = desc_rd.req_len;
  assign desc_dat_ready = desc_rd.dat_ready;
  assign desc_abort = desc_rd.abort;
  assign desc_rd.req_ready = desc_req_ready;
  assign desc_rd.dat_valid = desc_dat_valid;
  assign desc_rd.dat_data = desc_dat_data;
  assign desc_rd.dat_count = desc_dat_count;
  assign desc_rd.dat_last = desc_dat_last;
  assign desc_rd.dat_error = desc_dat_error;
  assign desc_rd.busy = desc_busy;
  assign desc_rd.axi_pending = desc_axi_pending;
  assign desc_rd.axi_beat = desc_axi_beat;

  assign tbl_lk_valid = tbl.lk_valid;
  assign tbl_lk_index = tbl.lk_index;
  assign tbl_lk_bank = tbl.lk_bank;
  assign tbl.lk_done = tbl_lk_done;
  assign tbl.lk_entry = tbl_lk_entry;
  assign tbl.lk_ok = tbl_lk_ok;
  assign tbl.lk_cf = tbl_lk_cf;
endmodule
