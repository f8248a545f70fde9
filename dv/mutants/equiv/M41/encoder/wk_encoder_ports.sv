// Encoder with its interfaces as plain ports, for part M41/encoder. With Swap set, the unit's
// start payload is other_job in every cycle in which start_valid is low.
module wk_encoder_ports
  import wk_pkg::*;
#(
    parameter bit Swap = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Start, results and abort
    input  logic                                 enc_start_valid,
    output logic                                 enc_start_ready,
    input  job_t                                 enc_job,
    input  job_t                                 other_job,
    output logic                                 enc_result_valid,
    input  logic                                 enc_result_ready,
    output logic    [CtxWidth-1:0]               enc_result_ctx,
    output status_e                              enc_result_status,
    output logic    [         7:0]               enc_result_detail,
    input  logic                                 enc_abort_valid,
    input  logic    [CtxWidth-1:0]               enc_abort_ctx,
    output logic                                 enc_abort_done,
    output logic    [         1:0]               enc_slot_busy,
    output logic    [         1:0][CtxWidth-1:0] enc_slot_ctx,
    output logic    [         1:0]               enc_slot_waiting,
    output phase_e  [         1:0]               enc_slot_phase,

    // Payload reads
    output logic                      pay_req_valid,
    input  logic                      pay_req_ready,
    output logic [     AddrWidth-1:0] pay_req_addr,
    output logic [  XferLenWidth-1:0] pay_req_len,
    input  logic                      pay_dat_valid,
    output logic                      pay_dat_ready,
    input  logic [  AxiDataWidth-1:0] pay_dat_data,
    input  logic [BeatCountWidth-1:0] pay_dat_count,
    input  logic                      pay_dat_last,
    input  logic                      pay_dat_error,
    output logic                      pay_abort,
    input  logic                      pay_busy,
    input  logic                      pay_axi_pending,
    input  logic                      pay_axi_beat,

    // Encoded writes
    output logic                      wr_req_valid,
    input  logic                      wr_req_ready,
    output logic [     AddrWidth-1:0] wr_req_addr,
    output logic [  XferLenWidth-1:0] wr_req_len,
    output logic                      wr_dat_valid,
    input  logic                      wr_dat_ready,
    output logic [  AxiDataWidth-1:0] wr_dat_data,
    output logic [BeatCountWidth-1:0] wr_dat_count,
    output logic                      wr_dat_last,
    input  logic                      wr_done,
    input  logic                      wr_done_error,
    output logic                      wr_abort,
    input  logic                      wr_busy,
    input  logic                      wr_axi_pending,
    input  logic                      wr_axi_beat,
    input  logic                      wr_abandoned
);
  wk_enc_if enc ();
  wk_dma_rd_if pay_rd ();
  wk_dma_wr_if enc_wr ();

  // The swapped unit reads its own copy of the start interface. Its job net, the one net that
  // differs by construction, then has a name of its own and is not compared, while every net
  // the two tops share is.
  if (Swap) begin : g_unit
    wk_enc_if swapped ();

    wk_encoder u_encoder (
        .clk   (clk),
        .rst_n (rst_n),
        .enc   (swapped.unit),
        .pay_rd(pay_rd.client),
        .enc_wr(enc_wr.client)
    );

    assign swapped.start_valid = enc.start_valid;
    assign swapped.job = enc.start_valid ? enc.job : other_job;
    assign swapped.result_ready = enc.result_ready;
    assign swapped.abort_valid = enc.abort_valid;
    assign swapped.abort_ctx = enc.abort_ctx;
    assign enc.start_ready = swapped.start_ready;
    assign enc.result_valid = swapped.result_valid;
    assign enc.result_ctx = swapped.result_ctx;
    assign enc.result_status = swapped.result_status;
    assign enc.result_detail = swapped.result_detail;
    assign enc.abort_done = swapped.abort_done;
    assign enc.slot_busy = swapped.slot_busy;
    assign enc.slot_ctx = swapped.slot_ctx;
    assign enc.slot_waiting = swapped.slot_waiting;
    assign enc.slot_phase = swapped.slot_phase;
  end else begin : g_unit
    wk_encoder u_encoder (
        .clk   (clk),
        .rst_n (rst_n),
        .enc   (enc.unit),
        .pay_rd(pay_rd.client),
        .enc_wr(enc_wr.client)
    );
  end

  assign enc.start_valid = enc_start_valid;
  assign enc.job = enc_job;
  assign enc.result_ready = enc_result_ready;
  assign enc.abort_valid = enc_abort_valid;
  assign enc.abort_ctx = enc_abort_ctx;
  assign enc_start_ready = enc.start_ready;
  assign enc_result_valid = enc.result_valid;
  assign enc_result_ctx = enc.result_ctx;
  assign enc_result_status = enc.result_status;
  assign enc_result_detail = enc.result_detail;
  assign enc_abort_done = enc.abort_done;
  assign enc_slot_busy = enc.slot_busy;
  assign enc_slot_ctx = enc.slot_ctx;
  assign enc_slot_waiting = enc.slot_waiting;
  assign enc_slot_phase = enc.slot_phase;

  assign pay_rd.req_ready = pay_req_ready;
  assign pay_rd.dat_valid = pay_dat_valid;
  assign pay_rd.dat_data = pay_dat_data;
  assign pay_rd.dat_count = pay_dat_count;
  assign pay_rd.dat_last = pay_dat_last;
  assign pay_rd.dat_error = pay_dat_error;
  assign pay_rd.busy = pay_busy;
  assign pay_rd.axi_pending = pay_axi_pending;
  assign pay_rd.axi_beat = pay_axi_beat;
  assign pay_req_valid = pay_rd.req_valid;
  assign pay_req_addr = pay_rd.req_addr;
  assign pay_req_len = pay_rd.req_len;
  assign pay_dat_ready = pay_rd.dat_ready;
  assign pay_abort = pay_rd.abort;

  assign enc_wr.req_ready = wr_req_ready;
  assign enc_wr.dat_ready = wr_dat_ready;
  assign enc_wr.done = wr_done;
  assign enc_wr.done_error = wr_done_error;
  assign enc_wr.busy = wr_busy;
  assign enc_wr.axi_pending = wr_axi_pending;
  assign enc_wr.axi_beat = wr_axi_beat;
  assign enc_wr.abandoned = wr_abandoned;
  assign wr_req_valid = enc_wr.req_valid;
  assign wr_req_addr = enc_wr.req_addr;
  assign wr_req_len = enc_wr.req_len;
  assign wr_dat_valid = enc_wr.dat_valid;
  assign wr_dat_data = enc_wr.dat_data;
  assign wr_dat_count = enc_wr.dat_count;
  assign wr_dat_last = enc_wr.dat_last;
  assign wr_abort = enc_wr.abort;
endmodule
