// Iteration control: the half-iteration set-ups it gives the SISO array follow the order
// of wk_siso_ctl_order, for every input sequence after a reset
module wk_iter_order_prop
  import wk_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n,

    // Scheduler
    input logic start_valid,
    input job_t job,
    input logic buf_sel,
    input logic result_ready,
    input logic abort_valid,
    input logic [CtxWidth-1:0] abort_ctx,

    // SISO array
    input logic hi_done,
    input logic siso_busy,

    // Memories
    input logic conflict,
    input logic pl_data_valid,
    input logic [NumSiso-1:0][1:0] pl_data,
    input logic stall,
    input logic rd_valid,
    input logic [$clog2(KMax / NumSiso / 2)-1:0] rd_pair,
    input logic rd_data_valid,
    input logic wr_valid,
    input logic [$clog2(KMax / NumSiso / 2)-1:0] wr_pair,
    input logic [NumSiso-1:0][1:0] wr_dec,
    input logic [NumSiso-1:0][1:0] wr_oth,

    // Output writes
    input logic req_ready,
    input logic dat_ready,
    input logic wr_done,
    input logic wr_done_error,
    input logic wr_busy,
    input logic axi_pending,
    input logic axi_beat,
    input logic abandoned
);
  wk_dec_if dec ();
  wk_siso_ctl_if sctl ();
  wk_mem_ctl_if #(.NumSiso(NumSiso)) mctl ();
  wk_siso_mem_if #(.NumSiso(NumSiso)) smem ();
  wk_dma_wr_if out_wr ();

  assign dec.start_valid = start_valid;
  assign dec.job = job;
  assign dec.buf_sel = buf_sel;
  assign dec.result_ready = result_ready;
  assign dec.abort_valid = abort_valid;
  assign dec.abort_ctx = abort_ctx;
  assign sctl.hi_done = hi_done;
  assign sctl.busy = siso_busy;
  assign mctl.conflict = conflict;
  assign mctl.pl_data_valid = pl_data_valid;
  assign mctl.pl_data = pl_data;
  assign smem.stall = stall;
  assign smem.rd_valid = rd_valid;
  assign smem.rd_pair = rd_pair;
  assign smem.rd_data_valid = rd_data_valid;
  assign smem.wr_valid = wr_valid;
  assign smem.wr_pair = wr_pair;
  assign smem.wr_dec = wr_dec;
  assign smem.wr_oth = wr_oth;
  assign out_wr.req_ready = req_ready;
  assign out_wr.dat_ready = dat_ready;
  assign out_wr.done = wr_done;
  assign out_wr.done_error = wr_done_error;
  assign out_wr.busy = wr_busy;
  assign out_wr.axi_pending = axi_pending;
  assign out_wr.axi_beat = axi_beat;
  assign out_wr.abandoned = abandoned;

  wk_iter_ctrl #(
      .NumSiso(NumSiso)
  ) u_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .dec   (dec.unit),
      .sctl  (sctl.ctrl),
      .mctl  (mctl.ctrl),
      .smem  (smem.monitor),
      .out_wr(out_wr.client)
  );

  logic last_valid_q;
  logic [3:0] last_iter_q;
  logic last_interleaved_q;
  logic done_q;
  logic ok;

  wk_siso_ctl_order u_order (
      .clk               (clk),
      .rst_n             (rst_n),
      .hi_start          (sctl.hi_start),
      .hi_iter           (sctl.hi_iter),
      .hi_interleaved    (sctl.hi_interleaved),
      .hi_done           (hi_done),
      .abort             (sctl.abort),
      .last_valid_q      (last_valid_q),
      .last_iter_q       (last_iter_q),
      .last_interleaved_q(last_interleaved_q),
      .done_q            (done_q),
      .ok                (ok)
  );

  // The proof starts in reset. That is sound because the registers it relies on have no
  // defined value before the block's first reset (Interface specification, Ports).
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end
  end

  // Sequencer states that run a half-iteration on the array. The frontend takes no
  // hierarchical enum names, so they are given by value (SeqRun 2, SeqSettle 3).
  localparam logic [2:0] SeqRun = 3'd2;
  localparam logic [2:0] SeqSettle = 3'd3;

  logic running;
  logic settling;
  logic [HalfIterWidth-1:0] half;

  assign half = u_ctrl.half;
  assign running = (u_ctrl.state == SeqRun);
  assign settling = (u_ctrl.state == SeqSettle);

  always_comb begin
    // The order holds in reset cycles too, because the array loads its set-up in them
    if (!init) begin
      a_order : assert (ok);

      // Invariants: the monitor holds the sequencer's half-iteration, finished once it
      // settles, and nothing is outstanding outside a run unless an abort is on its way
      if (sctl.hi_start) begin
        assert (running && sctl.hi_iter == 4'(half >> 1) && sctl.hi_interleaved == half[0]);
      end
      if ((running && !sctl.hi_start) || settling) begin
        assert (last_valid_q && last_iter_q == 4'(half >> 1) && last_interleaved_q == half[0]);
      end
      if (settling) begin
        assert (done_q);
      end
      if (!running && !settling && !sctl.abort && last_valid_q) begin
        assert (done_q);
      end
    end
  end

  // The third set-up of a job, iteration 1 of the natural code
  always_comb begin
    if (!init && rst_n) begin
      cover (sctl.hi_start && sctl.hi_iter == 4'd1 && !sctl.hi_interleaved);
    end
  end
endmodule
