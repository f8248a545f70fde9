// Two write-back units driven by the same inputs, the second one with its start payload
// replaced by a free value in every cycle in which start_valid is low
module wk_sb_write_miter
  import wk_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [AddrWidth-1:0] base,
    input logic [         31:0] stride,

    input logic start_valid,
    input job_t job,
    input logic buf_sel,
    input logic record,
    input job_t other_job,
    input logic other_buf_sel,
    input logic other_record,
    input logic stop,
    input logic abort,

    input logic        ro_ready,
    input logic        wb_valid,
    input logic [63:0] wb_data,
    input logic [ 3:0] wb_count,
    input logic        wb_last,
    input logic        ro_done,
    input logic        so_pending,
    input logic        so_waiting,
    input logic        so_error,
    input logic        rb_waiting,
    input logic        rb_error,
    input logic        ro_beat,

    input logic req_ready,
    input logic dat_ready,
    input logic done,
    input logic done_error,
    input logic error,
    input logic busy,
    input logic axi_pending,
    input logic axi_beat,
    input logic abandoned
);
  wk_wb_if wb_plain ();
  wk_wb_if wb_replaced ();
  wk_sb_if sb_plain ();
  wk_sb_if sb_replaced ();
  wk_dma_wr_if wr_plain ();
  wk_dma_wr_if wr_replaced ();

  typedef struct packed {
    logic start_ready;
    logic released;
    logic record_done;
    logic done;
    status_e done_status;
    phase_e done_phase;
    logic pending;
    logic busy;
    logic waiting;
    phase_e waiting_phase;
    logic issued;
    logic retired;
    logic ro_valid;
    logic ro_buf;
    logic [KWidth-1:0] ro_k;
    code_e ro_code;
    logic ro_abort;
    logic ro_record;
    logic ro_export;
    logic ro_combine;
    logic [EWidth-1:0] ro_e;
    logic [1:0] ro_rv;
    logic [AddrWidth-1:0] ro_in_addr;
    logic [AddrWidth-1:0] ro_soft_addr;
    logic ro_stop;
    logic so_abort;
    logic wb_ready;
    logic req_valid;
    logic [AddrWidth-1:0] req_addr;
    logic [XferLenWidth-1:0] req_len;
    logic dat_valid;
    logic [AxiDataWidth-1:0] dat_data;
    logic [BeatCountWidth-1:0] dat_count;
    logic dat_last;
    logic stop;
    logic abort;
  } outputs_t;

  outputs_t plain;
  outputs_t replaced;

  wk_sb_write u_plain (
      .clk   (clk),
      .rst_n (rst_n),
      .base  (base),
      .stride(stride),
      .wb    (wb_plain.unit),
      .sb    (sb_plain.sb),
      .rec_wr(wr_plain.client)
  );

  wk_sb_write u_replaced (
      .clk   (clk),
      .rst_n (rst_n),
      .base  (base),
      .stride(stride),
      .wb    (wb_replaced.unit),
      .sb    (sb_replaced.sb),
      .rec_wr(wr_replaced.client)
  );

  // Start payloads
  assign wb_plain.job = job;
  assign wb_plain.buf_sel = buf_sel;
  assign wb_plain.record = record;
  assign wb_replaced.job = start_valid ? job : other_job;
  assign wb_replaced.buf_sel = start_valid ? buf_sel : other_buf_sel;
  assign wb_replaced.record = start_valid ? record : other_record;

  // Shared inputs
  assign wb_plain.start_valid = start_valid;
  assign wb_plain.stop = stop;
  assign wb_plain.abort = abort;
  assign sb_plain.ro_ready = ro_ready;
  assign sb_plain.wb_valid = wb_valid;
  assign sb_plain.wb_data = wb_data;
  assign sb_plain.wb_count = wb_count;
  assign sb_plain.wb_last = wb_last;
  assign sb_plain.ro_done = ro_done;
  assign sb_plain.so_pending = so_pending;
  assign sb_plain.so_waiting = so_waiting;
  assign sb_plain.so_error = so_error;
  assign sb_plain.rb_waiting = rb_waiting;
  assign sb_plain.rb_error = rb_error;
  assign sb_plain.ro_beat = ro_beat;
  assign wr_plain.req_ready = req_ready;
  assign wr_plain.dat_ready = dat_ready;
  assign wr_plain.done = done;
  assign wr_plain.done_error = done_error;
  assign wr_plain.error = error;
  assign wr_plain.busy = busy;
  assign wr_plain.axi_pending = axi_pending;
  assign wr_plain.axi_beat = axi_beat;
  assign wr_plain.abandoned = abandoned;

  assign wb_replaced.start_valid = start_valid;
  assign wb_replaced.stop = stop;
  assign wb_replaced.abort = abort;
  assign sb_replaced.ro_ready = ro_ready;
  assign sb_replaced.wb_valid = wb_valid;
  assign sb_replaced.wb_data = wb_data;
  assign sb_replaced.wb_count = wb_count;
  assign sb_replaced.wb_last = wb_last;
  assign sb_replaced.ro_done = ro_done;
  assign sb_replaced.so_pending = so_pending;
  assign sb_replaced.so_waiting = so_waiting;
  assign sb_replaced.so_error = so_error;
  assign sb_replaced.rb_waiting = rb_waiting;
  assign sb_replaced.rb_error = rb_error;
  assign sb_replaced.ro_beat = ro_beat;
  assign wr_replaced.req_ready = req_ready;
  assign wr_replaced.dat_ready = dat_ready;
  assign wr_replaced.done = done;
  assign wr_replaced.done_error = done_error;
  assign wr_replaced.error = error;
  assign wr_replaced.busy = busy;
  assign wr_replaced.axi_pending = axi_pending;
  assign wr_replaced.axi_beat = axi_beat;
  assign wr_replaced.abandoned = abandoned;

  // Every output
  assign plain = '{
      start_ready: wb_plain.start_ready,
      released: wb_plain.released,
      record_done: wb_plain.record_done,
      done: wb_plain.done,
      done_status: wb_plain.done_status,
      done_phase: wb_plain.done_phase,
      pending: wb_plain.pending,
      busy: wb_plain.busy,
      waiting: wb_plain.waiting,
      waiting_phase: wb_plain.waiting_phase,
      issued: wb_plain.issued,
      retired: wb_plain.retired,
      ro_valid: sb_plain.ro_valid,
      ro_buf: sb_plain.ro_buf,
      ro_k: sb_plain.ro_k,
      ro_code: sb_plain.ro_code,
      ro_abort: sb_plain.ro_abort,
      ro_record: sb_plain.ro_record,
      ro_export: sb_plain.ro_export,
      ro_combine: sb_plain.ro_combine,
      ro_e: sb_plain.ro_e,
      ro_rv: sb_plain.ro_rv,
      ro_in_addr: sb_plain.ro_in_addr,
      ro_soft_addr: sb_plain.ro_soft_addr,
      ro_stop: sb_plain.ro_stop,
      so_abort: sb_plain.so_abort,
      wb_ready: sb_plain.wb_ready,
      req_valid: wr_plain.req_valid,
      req_addr: wr_plain.req_addr,
      req_len: wr_plain.req_len,
      dat_valid: wr_plain.dat_valid,
      dat_data: wr_plain.dat_data,
      dat_count: wr_plain.dat_count,
      dat_last: wr_plain.dat_last,
      stop: wr_plain.stop,
      abort: wr_plain.abort
  };

  assign replaced = '{
      start_ready: wb_replaced.start_ready,
      released: wb_replaced.released,
      record_done: wb_replaced.record_done,
      done: wb_replaced.done,
      done_status: wb_replaced.done_status,
      done_phase: wb_replaced.done_phase,
      pending: wb_replaced.pending,
      busy: wb_replaced.busy,
      waiting: wb_replaced.waiting,
      waiting_phase: wb_replaced.waiting_phase,
      issued: wb_replaced.issued,
      retired: wb_replaced.retired,
      ro_valid: sb_replaced.ro_valid,
      ro_buf: sb_replaced.ro_buf,
      ro_k: sb_replaced.ro_k,
      ro_code: sb_replaced.ro_code,
      ro_abort: sb_replaced.ro_abort,
      ro_record: sb_replaced.ro_record,
      ro_export: sb_replaced.ro_export,
      ro_combine: sb_replaced.ro_combine,
      ro_e: sb_replaced.ro_e,
      ro_rv: sb_replaced.ro_rv,
      ro_in_addr: sb_replaced.ro_in_addr,
      ro_soft_addr: sb_replaced.ro_soft_addr,
      ro_stop: sb_replaced.ro_stop,
      so_abort: sb_replaced.so_abort,
      wb_ready: sb_replaced.wb_ready,
      req_valid: wr_replaced.req_valid,
      req_addr: wr_replaced.req_addr,
      req_len: wr_replaced.req_len,
      dat_valid: wr_replaced.dat_valid,
      dat_data: wr_replaced.dat_data,
      dat_count: wr_replaced.dat_count,
      dat_last: wr_replaced.dat_last,
      stop: wr_replaced.stop,
      abort: wr_replaced.abort
  };

  // Every register of the two units, the address pipeline and the interface outputs included
  logic same_state;

  assign same_state = (u_plain.state == u_replaced.state) &&
      (u_plain.job_pid == u_replaced.job_pid) && (u_plain.job_k == u_replaced.job_k) &&
      (u_plain.job_ndi == u_replaced.job_ndi) && (u_plain.job_seq == u_replaced.job_seq) &&
      (u_plain.job_buf == u_replaced.job_buf) && (u_plain.job_code == u_replaced.job_code) &&
      (u_plain.job_record == u_replaced.job_record) &&
      (u_plain.job_export == u_replaced.job_export) &&
      (u_plain.job_combine == u_replaced.job_combine) && (u_plain.job_e == u_replaced.job_e) &&
      (u_plain.job_rv == u_replaced.job_rv) && (u_plain.job_in_addr == u_replaced.job_in_addr) &&
      (u_plain.job_soft_addr == u_replaced.job_soft_addr) &&
      (u_plain.so_failed == u_replaced.so_failed) && (u_plain.rb_failed == u_replaced.rb_failed) &&
      (u_plain.hdr_addr == u_replaced.hdr_addr) &&
      (u_plain.ro_accepted == u_replaced.ro_accepted) &&
      (u_plain.ro_ended == u_replaced.ro_ended) &&
      (u_plain.released_sent == u_replaced.released_sent) &&
      (u_plain.record_sent == u_replaced.record_sent) &&
      (u_plain.words_done == u_replaced.words_done) &&
      (u_plain.payload_taken == u_replaced.payload_taken) &&
      (u_plain.abort_seen == u_replaced.abort_seen) &&
      (u_plain.stop_seen == u_replaced.stop_seen) &&
      (u_plain.drain_wait == u_replaced.drain_wait) && (u_plain.status == u_replaced.status) &&
      (u_plain.acc_words == u_replaced.acc_words) &&
      (u_plain.acc_count == u_replaced.acc_count) &&
      (u_plain.acc_bytes == u_replaced.acc_bytes) && (u_plain.acc_last == u_replaced.acc_last) &&
      (u_plain.crc_state == u_replaced.crc_state) && (u_plain.carry == u_replaced.carry) &&
      (u_plain.carry_full == u_replaced.carry_full) &&
      (u_plain.hdr_word == u_replaced.hdr_word) &&
      (u_plain.hdr_hashing == u_replaced.hdr_hashing) &&
      (u_plain.u_addr.stage == u_replaced.u_addr.stage) &&
      (u_plain.u_addr.pid_q == u_replaced.u_addr.pid_q) &&
      (u_plain.u_addr.base_q == u_replaced.u_addr.base_q) &&
      (u_plain.u_addr.stride_q == u_replaced.u_addr.stride_q) &&
      (u_plain.u_addr.part_lo == u_replaced.u_addr.part_lo) &&
      (u_plain.u_addr.part_hi == u_replaced.u_addr.part_hi) &&
      (u_plain.u_addr.offset == u_replaced.u_addr.offset) &&
      (u_plain.u_addr.sum_lo == u_replaced.u_addr.sum_lo) &&
      (u_plain.u_addr.addr == u_replaced.u_addr.addr) &&
      (wb_plain.released == wb_replaced.released) && (wb_plain.done == wb_replaced.done) &&
      (wb_plain.record_done == wb_replaced.record_done) &&
      (wb_plain.done_status == wb_replaced.done_status) &&
      (wb_plain.done_phase == wb_replaced.done_phase) &&
      (sb_plain.ro_stop == sb_replaced.ro_stop) && (sb_plain.so_abort == sb_replaced.so_abort) &&
      (wr_plain.stop == wr_replaced.stop) &&
      (wb_plain.issued == wb_replaced.issued) && (sb_plain.ro_valid == sb_replaced.ro_valid) &&
      (sb_plain.ro_abort == sb_replaced.ro_abort) &&
      (wr_plain.req_valid == wr_replaced.req_valid) &&
      (wr_plain.req_addr == wr_replaced.req_addr) &&
      (wr_plain.req_len == wr_replaced.req_len) &&
      (wr_plain.dat_valid == wr_replaced.dat_valid) &&
      (wr_plain.dat_data == wr_replaced.dat_data) &&
      (wr_plain.dat_count == wr_replaced.dat_count) &&
      (wr_plain.dat_last == wr_replaced.dat_last) && (wr_plain.abort == wr_replaced.abort);

  // The copies start in one shared state, any state, because the claim is about one unit
  // given two payloads. No reset is assumed, so the result holds from every state they share.
  logic init = 1'b1;

  always_ff @(posedge clk) begin
    init <= 1'b0;
  end

  always_comb begin
    if (init) begin
      assume (same_state);
    end else begin
      assert (same_state);
    end
    assert (plain == replaced);
  end

  // A start that follows a cycle in which the two payloads differed, then its end
  logic differed_q;
  logic started_q;

  always_ff @(posedge clk) begin
    if (init) begin
      differed_q <= 1'b0;
      started_q  <= 1'b0;
    end else begin
      if (!start_valid && (other_job != job || other_buf_sel != buf_sel || other_record != record))
      begin
        differed_q <= 1'b1;
      end
      if (differed_q && start_valid && plain.start_ready) begin
        started_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (!init) begin
      cover (started_q && plain.done);
    end
  end
endmodule
