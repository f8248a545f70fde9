// Iteration control with its interfaces as plain ports. With Swapped set, the decoder start
// payload comes from other_job and other_buf_sel in every cycle in which start_valid is low.
module wk_iter_ctrl_ports
  import wk_pkg::*;
#(
    parameter  int NumSiso   = 8,
    parameter  bit Swapped   = 1'b0,
    localparam int PairWidth = $clog2(KMax / NumSiso / 2)
) (
    input logic clk,
    input logic rst_n,

    // Decoder
    input  logic                        dec_start_valid,
    output logic                        dec_start_ready,
    input  job_t                        dec_job,
    input  logic                        dec_buf_sel,
    input  job_t                        other_job,
    input  logic                        other_buf_sel,
    output logic                        dec_released,
    output logic    [     CtxWidth-1:0] dec_released_ctx,
    output logic                        dec_released_crc_pass,
    output logic    [HalfIterWidth-1:0] dec_released_half_iters,
    output logic    [             23:0] dec_released_crc_rem,
    output logic                        dec_result_valid,
    input  logic                        dec_result_ready,
    output logic    [     CtxWidth-1:0] dec_result_ctx,
    output status_e                     dec_result_status,
    output logic    [              7:0] dec_result_flags,
    output logic    [              7:0] dec_result_detail,
    output logic    [HalfIterWidth-1:0] dec_result_half_iters,
    output logic    [             23:0] dec_result_crc_rem,
    input  logic                        dec_abort_valid,
    input  logic    [     CtxWidth-1:0] dec_abort_ctx,
    output logic                        dec_abort_done,
    output logic                        dec_busy,
    output logic                        dec_waiting,
    output logic    [     CtxWidth-1:0] dec_waiting_ctx,

    // SISO array
    output code_e                   sctl_code,
    output logic                    sctl_log_map,
    output logic                    sctl_job_start,
    output logic                    sctl_hi_start,
    output logic                    sctl_hi_interleaved,
    output logic  [            3:0] sctl_hi_iter,
    output logic  [SegLenWidth-1:0] sctl_seg_len,
    input  logic                    sctl_hi_done,
    output logic                    sctl_abort,
    input  logic                    sctl_busy,

    // Memories and address generator
    output code_e                            mctl_code,
    output logic                             mctl_prepare,
    output logic                             mctl_hi_start,
    output logic                             mctl_buf_sel,
    output logic                             mctl_interleaved,
    output logic                             mctl_rd_copy,
    output logic                             mctl_apr_zero,
    output logic                             mctl_serialize,
    output logic      [     KWidth-1:0]      mctl_k,
    output logic      [SegLenWidth-1:0]      mctl_seg_len,
    output il_entry_t                        mctl_entry,
    input  logic                             mctl_conflict,
    output logic                             mctl_pl_valid,
    output logic                             mctl_pl_copy,
    output logic      [  PairWidth-1:0]      mctl_pl_pair,
    input  logic                             mctl_pl_data_valid,
    input  logic      [    NumSiso-1:0][1:0] mctl_pl_data,

    // SISO write stream
    input logic                      smem_stall,
    input logic                      smem_rd_valid,
    input logic [PairWidth-1:0]      smem_rd_pair,
    input logic                      smem_rd_data_valid,
    input logic                      smem_wr_valid,
    input logic [PairWidth-1:0]      smem_wr_pair,
    input logic [  NumSiso-1:0][1:0] smem_wr_dec,
    input logic [  NumSiso-1:0][1:0] smem_wr_oth,

    // Output DMA
    output logic                      out_req_valid,
    input  logic                      out_req_ready,
    output logic [     AddrWidth-1:0] out_req_addr,
    output logic [  XferLenWidth-1:0] out_req_len,
    output logic                      out_dat_valid,
    input  logic                      out_dat_ready,
    output logic [  AxiDataWidth-1:0] out_dat_data,
    output logic [BeatCountWidth-1:0] out_dat_count,
    output logic                      out_dat_last,
    input  logic                      out_done,
    input  logic                      out_done_error,
    output logic                      out_abort,
    input  logic                      out_busy,
    input  logic                      out_axi_pending,
    input  logic                      out_axi_beat,
    input  logic                      out_abandoned
);
  wk_dec_if dec ();
  wk_siso_ctl_if sctl ();
  wk_mem_ctl_if #(.NumSiso(NumSiso)) mctl ();
  wk_siso_mem_if #(.NumSiso(NumSiso)) smem ();
  wk_dma_wr_if out_wr ();

  wk_iter_ctrl #(
      .NumSiso(NumSiso)
  ) u_iter (
      .clk   (clk),
      .rst_n (rst_n),
      .dec   (dec.unit),
      .sctl  (sctl.ctrl),
      .mctl  (mctl.ctrl),
      .smem  (smem.monitor),
      .out_wr(out_wr.client)
  );

  // Start payload
  assign dec.start_valid = dec_start_valid;
  if (Swapped) begin : g_swapped
    assign dec.job = dec_start_valid ? dec_job : other_job;
    assign dec.buf_sel = dec_start_valid ? dec_buf_sel : other_buf_sel;
  end else begin : g_passed
    assign dec.job = dec_job;
    assign dec.buf_sel = dec_buf_sel;
  end

  // Decoder
  assign dec_start_ready = dec.start_ready;
  assign dec_released = dec.released;
  assign dec_released_ctx = dec.released_ctx;
  assign dec_released_crc_pass = dec.released_crc_pass;
  assign dec_released_half_iters = dec.released_half_iters;
  assign dec_released_crc_rem = dec.released_crc_rem;
  assign dec_result_valid = dec.result_valid;
  assign dec.result_ready = dec_result_ready;
  assign dec_result_ctx = dec.result_ctx;
  assign dec_result_status = dec.result_status;
  assign dec_result_flags = dec.result_flags;
  assign dec_result_detail = dec.result_detail;
  assign dec_result_half_iters = dec.result_half_iters;
  assign dec_result_crc_rem = dec.result_crc_rem;
  assign dec.abort_valid = dec_abort_valid;
  assign dec.abort_ctx = dec_abort_ctx;
  assign dec_abort_done = dec.abort_done;
  assign dec_busy = dec.busy;
  assign dec_waiting = dec.waiting;
  assign dec_waiting_ctx = dec.waiting_ctx;

  // SISO array
  assign sctl_code = sctl.code;
  assign sctl_log_map = sctl.log_map;
  assign sctl_job_start = sctl.job_start;
  assign sctl_hi_start = sctl.hi_start;
  assign sctl_hi_interleaved = sctl.hi_interleaved;
  assign sctl_hi_iter = sctl.hi_iter;
  assign sctl_seg_len = sctl.seg_len;
  assign sctl.hi_done = sctl_hi_done;
  assign sctl_abort = sctl.abort;
  assign sctl.busy = sctl_busy;

  // Memories and address generator
  assign mctl_code = mctl.code;
  assign mctl_prepare = mctl.prepare;
  assign mctl_hi_start = mctl.hi_start;
  assign mctl_buf_sel = mctl.buf_sel;
  assign mctl_interleaved = mctl.interleaved;
  assign mctl_rd_copy = mctl.rd_copy;
  assign mctl_apr_zero = mctl.apr_zero;
  assign mctl_serialize = mctl.serialize;
  assign mctl_k = mctl.k;
  assign mctl_seg_len = mctl.seg_len;
  assign mctl_entry = mctl.entry;
  assign mctl.conflict = mctl_conflict;
  assign mctl_pl_valid = mctl.pl_valid;
  assign mctl_pl_copy = mctl.pl_copy;
  assign mctl_pl_pair = mctl.pl_pair;
  assign mctl.pl_data_valid = mctl_pl_data_valid;
  assign mctl.pl_data = mctl_pl_data;

  // SISO write stream
  assign smem.stall = smem_stall;
  assign smem.rd_valid = smem_rd_valid;
  assign smem.rd_pair = smem_rd_pair;
  assign smem.rd_data_valid = smem_rd_data_valid;
  assign smem.wr_valid = smem_wr_valid;
  assign smem.wr_pair = smem_wr_pair;
  assign smem.wr_dec = smem_wr_dec;
  assign smem.wr_oth = smem_wr_oth;

  // Output DMA
  assign out_req_valid = out_wr.req_valid;
  assign out_wr.req_ready = out_req_ready;
  assign out_req_addr = out_wr.req_addr;
  assign out_req_len = out_wr.req_len;
  assign out_dat_valid = out_wr.dat_valid;
  assign out_wr.dat_ready = out_dat_ready;
  assign out_dat_data = out_wr.dat_data;
  assign out_dat_count = out_wr.dat_count;
  assign out_dat_last = out_wr.dat_last;
  assign out_wr.done = out_done;
  assign out_wr.done_error = out_done_error;
  assign out_abort = out_wr.abort;
  assign out_wr.busy = out_busy;
  assign out_wr.axi_pending = out_axi_pending;
  assign out_wr.axi_beat = out_axi_beat;
  assign out_wr.abandoned = out_abandoned;
endmodule
