// Proof wrapper of wk_sched: buffer ownership, the read-out hold, encode contexts and the
// process interlock. The units around the scheduler are small models that keep their side of
// each handshake and otherwise answer freely, in any order the interfaces allow.
module wk_sched_formal
  import wk_pkg::*;
#(
    localparam int NumBufs  = 2,
    localparam int NumSlots = 2
) (
    input logic clk,

    // Queue arbiter and register block
    input logic                  fetch_valid,
    input logic [QueueWidth-1:0] fetch_qid,
    input logic [ WdogWidth-1:0] wdog_limit,
    input logic                  sb_stride_ok,
    input logic [ NumQueues-1:0] qreset_req,
    input logic                  cpl_ready,

    // Descriptor reads and table lookups
    input logic       desc_req_ready,
    input logic       desc_dat_valid,
    input logic [7:0] desc_opcode,
    input logic       desc_combine,
    input logic       desc_harq,
    input logic       desc_export,
    input logic       desc_pid,
    input logic       desc_dat_error,
    input logic       desc_axi_pending,
    input logic       desc_axi_beat,
    input logic       lk_ok,
    input logic       lk_cf,

    // Rate recovery
    input logic       load_ready,
    input logic       load_end,
    input logic [7:0] load_status,
    input logic       load_waiting,

    // Decoder
    input logic       dec_ready,
    input logic       dec_release,
    input logic       dec_crc_pass,
    input logic       dec_result,
    input logic       dec_result_pick,
    input logic [7:0] dec_status,
    input logic       dec_abort_end,
    input logic       dec_waiting,
    input logic       dec_waiting_pick,

    // Soft-buffer manager
    input logic       wb_ready,
    input logic       wb_release,
    input logic       wb_record_end,
    input logic       wb_end,
    input logic [7:0] wb_status,
    input logic       wb_soft_phase,
    input logic       wb_pending,
    input logic       wb_waiting,
    input logic       wb_issued,
    input logic       wb_retired,

    // Encoder
    input logic                enc_ready,
    input logic                enc_result,
    input logic                enc_result_pick,
    input logic [         7:0] enc_status,
    input logic                enc_abort_end,
    input logic [NumSlots-1:0] enc_waiting
);
  localparam logic [3:0] CtxFree = 4'd0;
  localparam logic [3:0] CtxFetch = 4'd1;
  localparam logic [3:0] CtxStaged = 4'd2;
  localparam logic [3:0] CtxLoad = 4'd3;
  localparam logic [3:0] CtxWriteback = 4'd7;
  localparam logic [3:0] CtxEncode = 4'd8;
  localparam logic [2:0] BufFree = 3'd0;
  localparam logic [2:0] BufLoading = 3'd1;
  localparam logic [2:0] BufReady = 3'd2;
  localparam logic [2:0] BufDecoding = 3'd3;
  localparam logic [2:0] BufWriteback = 3'd4;

  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  wk_fetch_if fetch ();
  wk_dma_rd_if desc_rd ();
  wk_tbl_if tbl ();
  wk_qctl_if qctl ();
  wk_cpl_if cpl ();
  wk_load_if load ();
  wk_dec_if dec ();
  wk_wb_if wb ();
  wk_enc_if enc ();

  wk_sched u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .fetch  (fetch),
      .desc_rd(desc_rd),
      .tbl    (tbl),
      .qctl   (qctl),
      .cpl    (cpl),
      .load   (load),
      .dec    (dec),
      .wb     (wb),
      .enc    (enc)
  );

  // Register block: no offer of a queue in reset, and a reset request held until done
  logic [NumQueues-1:0] qreset_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qreset_open <= '0;
    end else begin
      qreset_open <= qreset_req & ~qctl.qreset_done;
    end
  end

  assign fetch.valid = fetch_valid;
  assign fetch.qid = fetch_qid;
  assign fetch.addr = '0;
  assign fetch.index = '0;
  assign qctl.cfg = '{
          enable: 1'b1,
          wdog_limit: wdog_limit,
          sb_base: '0,
          sb_stride: sb_stride_ok ? 32'(SbStrideMin) : '0
      };
  assign qctl.qreset_req = qreset_req;
  assign cpl.ready = cpl_ready;

  // Descriptor stream: beats only for the open request, none after its abort. Every beat is
  // full and the last one ends the stream, unless an error beat ends it early. Only the fields
  // that steer the scheduler are free; the rest describe one valid job of K = 256, E = 512.
  localparam int DescBeats = DescBytes / BeatBytes;

  desc_t desc;

  always_comb begin
    desc = '0;
    desc.opcode = desc_opcode;
    desc.combine = desc_combine;
    desc.harq = desc_harq;
    desc.export_soft = desc_export;
    desc.pid = PidWidth'(desc_pid);
    desc.k = KWidth'(256);
    desc.e = EWidth'(512);
    desc.max_iter = 5'd8;
  end

  logic desc_open;
  logic [$clog2(DescBeats)-1:0] desc_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_open <= 1'b0;
    end else if (desc_rd.abort) begin
      desc_open <= 1'b0;
    end else if (desc_rd.req_valid && desc_rd.req_ready) begin
      desc_open <= 1'b1;
    end else if (desc_rd.dat_valid && desc_rd.dat_ready && desc_rd.dat_last) begin
      desc_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (desc_rd.req_valid && desc_rd.req_ready)) begin
      desc_beat <= '0;
    end else if (desc_rd.dat_valid && desc_rd.dat_ready) begin
      desc_beat <= desc_beat + 1'b1;
    end
  end

  assign desc_rd.req_ready = desc_req_ready && !desc_open;
  assign desc_rd.dat_valid = desc_dat_valid && desc_open;
  assign desc_rd.dat_data = AxiDataWidth'(desc >> (AxiDataWidth * int'(desc_beat)));
  assign desc_rd.dat_count = BeatCountWidth'(BeatBytes);
  assign desc_rd.dat_last = desc_dat_error || desc_beat == $bits(desc_beat)'(DescBeats - 1);
  assign desc_rd.dat_error = desc_dat_error;
  assign desc_rd.busy = desc_open;
  assign desc_rd.axi_pending = desc_axi_pending;
  assign desc_rd.axi_beat = desc_axi_beat;

  // Table lookup answers one cycle after the index
  logic lk_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lk_pending <= 1'b0;
    end else begin
      lk_pending <= tbl.lk_valid;
    end
  end

  assign tbl.lk_done = lk_pending;
  assign tbl.lk_entry = '0;
  assign tbl.lk_ok = lk_ok;
  assign tbl.lk_cf = lk_cf;

  // Rate recovery: one load at a time, done once per start
  logic load_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_busy <= 1'b0;
    end else if (load.start_valid && load.start_ready) begin
      load_busy <= 1'b1;
    end else if (load.done) begin
      load_busy <= 1'b0;
    end
  end

  assign load.start_ready = load_ready && !load_busy;
  assign load.done = load_end && load_busy;
  assign load.done_status = status_e'(load_status);
  assign load.done_phase = PhaseLlrRead;
  assign load.done_discarded = 1'b0;
  assign load.busy = load_busy;
  assign load.waiting = load_waiting && load_busy;
  assign load.waiting_phase = PhaseLlrRead;

  // Decoder: one job reads its buffer, a second may drain its output. Each job releases its
  // buffer once, before its result, and ends with a result or with the abort of its context.
  logic [1:0] dec_held;
  logic [1:0][CtxWidth-1:0] dec_ctx;
  logic [1:0] dec_freed;
  logic dec_aborting;
  logic [CtxWidth-1:0] dec_abort_for;
  logic dec_reading_any;
  logic dec_read_job;
  logic dec_take;
  logic dec_put;

  always_comb begin
    dec_reading_any = 1'b0;
    dec_read_job = 1'b0;
    for (int j = 0; j < 2; j++) begin
      if (dec_held[j] && !dec_freed[j]) begin
        dec_reading_any = 1'b1;
        dec_read_job = 1'(j);
      end
    end
  end

  assign dec_take = dec.start_valid && dec.start_ready;
  assign dec_put = dec_held[0] ? 1'b1 : 1'b0;

  assign dec.start_ready = dec_ready && !dec_aborting && !dec_reading_any && !(&dec_held);
  assign dec.released = dec_release && dec_reading_any;
  assign dec.released_ctx = dec_ctx[dec_read_job];
  assign dec.released_crc_pass = dec_crc_pass;
  assign dec.released_half_iters = '0;
  assign dec.released_crc_rem = '0;
  assign dec.result_valid = dec_result && dec_held[dec_result_pick] && dec_freed[dec_result_pick];
  assign dec.result_ctx = dec_ctx[dec_result_pick];
  assign dec.result_status = status_e'(dec_status);
  assign dec.result_flags = '0;
  assign dec.result_detail = '0;
  assign dec.result_half_iters = '0;
  assign dec.result_crc_rem = '0;
  assign dec.abort_done = dec_abort_end && dec_aborting;
  assign dec.busy = |dec_held;
  assign dec.waiting = dec_waiting && dec_held[dec_waiting_pick];
  assign dec.waiting_ctx = dec_ctx[dec_waiting_pick];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_held <= '0;
      dec_freed <= '0;
      dec_ctx <= '0;
      dec_aborting <= 1'b0;
      dec_abort_for <= '0;
    end else begin
      if (dec.released) begin
        dec_freed[dec_read_job] <= 1'b1;
      end
      if (dec.result_valid && dec.result_ready) begin
        dec_held[dec_result_pick] <= 1'b0;
      end
      if (dec.abort_valid && !dec_aborting) begin
        dec_aborting  <= 1'b1;
        dec_abort_for <= dec.abort_ctx;
      end else if (dec.abort_done) begin
        dec_aborting <= 1'b0;
        for (int j = 0; j < 2; j++) begin
          if (dec_ctx[j] == dec_abort_for) dec_held[j] <= 1'b0;
        end
      end
      if (dec_take) begin
        dec_held[dec_put]  <= 1'b1;
        dec_freed[dec_put] <= 1'b0;
        dec_ctx[dec_put]   <= dec.job.ctx;
      end
    end
  end

  // Soft-buffer manager: one read-out at a time, which ends at most once, then done. Its
  // record part ends once, at any time up to done.
  logic wb_busy;
  logic wb_released_sent;
  logic wb_record_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_busy <= 1'b0;
      wb_released_sent <= 1'b0;
      wb_record_sent <= 1'b0;
    end else if (wb.start_valid && wb.start_ready) begin
      wb_busy <= 1'b1;
      wb_released_sent <= 1'b0;
      wb_record_sent <= 1'b0;
    end else begin
      if (wb.released) wb_released_sent <= 1'b1;
      if (wb.record_done) wb_record_sent <= 1'b1;
      if (wb.done) wb_busy <= 1'b0;
    end
  end

  assign wb.start_ready = wb_ready && !wb_busy;
  assign wb.released = wb_release && wb_busy && !wb_released_sent;
  assign wb.record_done = (wb_record_end || wb_end) && wb_busy && !wb_record_sent;
  assign wb.done = wb_end && wb_busy;
  assign wb.done_status = status_e'(wb_status);
  assign wb.done_phase = wb_soft_phase ? PhaseSoftOutput : PhaseRecordWrite;
  assign wb.waiting_phase = wb_soft_phase ? PhaseSoftOutput : PhaseRecordWrite;
  assign wb.pending = wb_pending && wb_busy;
  assign wb.busy = wb_busy;
  assign wb.waiting = wb_waiting && wb_busy;
  assign wb.issued = wb_issued;
  assign wb.retired = wb_retired;

  // Encoder: two payload buffers, results in any order, abort of one context at a time
  logic [NumSlots-1:0] enc_held;
  logic [NumSlots-1:0][CtxWidth-1:0] enc_ctx;
  logic enc_aborting;
  logic [CtxWidth-1:0] enc_abort_for;
  logic enc_put;

  assign enc_put = enc_held[0] ? 1'b1 : 1'b0;
  assign enc.start_ready = enc_ready && !enc_aborting && !(&enc_held);
  assign enc.result_valid = enc_result && enc_held[enc_result_pick];
  assign enc.result_ctx = enc_ctx[enc_result_pick];
  assign enc.result_status = status_e'(enc_status);
  assign enc.result_detail = '0;
  assign enc.abort_done = enc_abort_end && enc_aborting;
  assign enc.slot_busy = enc_held;
  assign enc.slot_ctx = enc_ctx;
  assign enc.slot_waiting = enc_waiting & enc_held;
  assign enc.slot_phase = '{default: PhasePayloadRead};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enc_held <= '0;
      enc_ctx <= '0;
      enc_aborting <= 1'b0;
      enc_abort_for <= '0;
    end else begin
      if (enc.result_valid && enc.result_ready) begin
        enc_held[enc_result_pick] <= 1'b0;
      end
      if (enc.abort_valid && !enc_aborting) begin
        enc_aborting  <= 1'b1;
        enc_abort_for <= enc.abort_ctx;
      end else if (enc.abort_done) begin
        enc_aborting <= 1'b0;
        for (int s = 0; s < NumSlots; s++) begin
          if (enc_ctx[s] == enc_abort_for) enc_held[s] <= 1'b0;
        end
      end
      if (enc.start_valid && enc.start_ready) begin
        enc_held[enc_put] <= 1'b1;
        enc_ctx[enc_put]  <= enc.job.ctx;
      end
    end
  end

  // Environment
  always_comb begin
    if (rst_n) begin
      for (int q = 0; q < NumQueues; q++) begin
        if (qreset_open[q]) assume (qreset_req[q]);
      end
      if (fetch_valid) assume (!qreset_req[fetch_qid]);
      assume (load_status == StatusOk || load_status == StatusDmaReadError);
      assume (dec_status == StatusOk || dec_status == StatusCrcFail ||
              dec_status == StatusDmaWriteError);
      assume (wb_status == StatusOk || wb_status == StatusDmaWriteError);
      assume (enc_status == StatusOk || enc_status == StatusDmaReadError ||
              enc_status == StatusDmaWriteError);
    end
  end

  // Scheduler state
  logic [NumCtx-1:0][3:0] ctx_state;
  logic [NumCtx-1:0] ctx_has_buf;
  logic [NumCtx-1:0] ctx_buf;
  logic [NumCtx-1:0] ctx_stuck;
  logic [NumCtx-1:0] soft_only;
  logic [NumCtx-1:0] soft_job;
  logic [NumCtx-1:0] uses_record;
  logic [NumCtx-1:0][PidWidth-1:0] pid;
  logic [NumBufs-1:0][2:0] buf_state;

  assign ctx_state = u_dut.ctx_state;
  assign ctx_has_buf = u_dut.ctx_has_buf;
  assign ctx_buf = u_dut.ctx_buf;
  // A read-out that writes the soft output alone, or whose record part has ended, holds no
  // process, nor does its job once the decode result is in
  logic [NumCtx-1:0] record_closed;

  assign soft_only = (u_dut.ctx_wb_need | u_dut.ctx_wb_busy) & ~u_dut.ctx_wb_record;
  for (genvar i = 0; i < NumCtx; i++) begin : g_soft
    assign soft_job[i] = (u_dut.ctx_job[i].export_soft || record_closed[i]) &&
        !u_dut.ctx_wb_record[i];
  end
  assign ctx_stuck = u_dut.ctx_abort_load | u_dut.ctx_abort_dec |
      ((u_dut.ctx_wb_need | u_dut.ctx_wb_busy) & u_dut.ctx_wb_record) | u_dut.ctx_rec_hold;
  assign buf_state = u_dut.buf_state;
  for (genvar i = 0; i < NumCtx; i++) begin : g_job
    assign uses_record[i] = u_dut.ctx_job[i].opcode == OpDecode &&
        (u_dut.ctx_job[i].combine || u_dut.ctx_job[i].harq);
    assign pid[i] = u_dut.ctx_job[i].pid;
  end

  // Ghost state
  logic load_run;
  logic load_run_buf;
  logic [CtxWidth-1:0] load_run_ctx;
  logic [NumBufs-1:0] dec_reading;
  logic [NumBufs-1:0][CtxWidth-1:0] dec_reader;
  logic [NumCtx-1:0] dec_holds;
  logic wb_run;
  logic wb_run_buf;
  logic [CtxWidth-1:0] wb_run_ctx;
  logic wb_reading;
  logic [NumBufs-1:0] grant;
  logic [NumBufs-1:0] own_valid;
  logic [NumBufs-1:0][CtxWidth-1:0] own_ctx;
  logic [NumCtx-1:0] enc_holds;

  wk_sched_own_track u_track (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_start_valid(load.start_valid),
      .load_start_ready(load.start_ready),
      .load_ctx        (load.job.ctx),
      .load_buf_sel    (load.buf_sel),
      .load_done       (load.done),
      .dec_start_valid (dec.start_valid),
      .dec_start_ready (dec.start_ready),
      .dec_ctx         (dec.job.ctx),
      .dec_buf_sel     (dec.buf_sel),
      .dec_released    (dec.released),
      .dec_released_ctx(dec.released_ctx),
      .dec_result_valid(dec.result_valid),
      .dec_result_ready(dec.result_ready),
      .dec_result_ctx  (dec.result_ctx),
      .dec_abort_valid (dec.abort_valid),
      .dec_abort_ctx   (dec.abort_ctx),
      .dec_abort_done  (dec.abort_done),
      .wb_start_valid  (wb.start_valid),
      .wb_start_ready  (wb.start_ready),
      .wb_ctx          (wb.job.ctx),
      .wb_buf_sel      (wb.buf_sel),
      .wb_released     (wb.released),
      .wb_done         (wb.done),
      .enc_start_valid (enc.start_valid),
      .enc_start_ready (enc.start_ready),
      .enc_ctx         (enc.job.ctx),
      .enc_result_valid(enc.result_valid),
      .enc_result_ready(enc.result_ready),
      .enc_result_ctx  (enc.result_ctx),
      .enc_abort_valid (enc.abort_valid),
      .enc_abort_ctx   (enc.abort_ctx),
      .enc_abort_done  (enc.abort_done),
      .buf_state       (buf_state),
      .load_run        (load_run),
      .load_run_buf    (load_run_buf),
      .load_run_ctx    (load_run_ctx),
      .dec_reading     (dec_reading),
      .dec_reader      (dec_reader),
      .dec_holds       (dec_holds),
      .wb_run          (wb_run),
      .wb_run_buf      (wb_run_buf),
      .wb_run_ctx      (wb_run_ctx),
      .wb_reading      (wb_reading),
      .grant           (grant),
      .own_valid       (own_valid),
      .own_ctx         (own_ctx),
      .enc_holds       (enc_holds)
  );

  // End of the record part of each context's read-out, kept until the context is free
  always_ff @(posedge clk) begin
    for (int i = 0; i < NumCtx; i++) begin
      if (!rst_n || ctx_state[i] == CtxFree) begin
        record_closed[i] <= 1'b0;
      end else if (wb.record_done && wb_run && int'(wb_run_ctx) == i) begin
        record_closed[i] <= 1'b1;
      end
    end
  end

  function automatic logic job_state(input logic [3:0] state);
    return state != CtxFree && state != CtxFetch && state != CtxStaged;
  endfunction

  logic [NumCtx-1:0] held;
  logic [NumCtx-1:0] held_record;
  logic [NumCtx-1:0] past_staging;
  logic [NumBufs-1:0] loading;
  logic [NumBufs-1:0] write_back;
  logic [NumBufs-1:0][$clog2(NumCtx+1)-1:0] holders;

  always_comb begin
    for (int i = 0; i < NumCtx; i++) begin
      held[i] = (load_run && int'(load_run_ctx) == i) || dec_holds[i] ||
          (wb_run && int'(wb_run_ctx) == i);
      held_record[i] = (load_run && int'(load_run_ctx) == i) || dec_holds[i] ||
          (wb_run && int'(wb_run_ctx) == i && !soft_only[i]);
      past_staging[i] = (ctx_state[i] inside {[CtxLoad : CtxWriteback]} &&
                         !(ctx_state[i] == CtxWriteback && soft_job[i])) || held_record[i] ||
          ctx_stuck[i];
    end
    for (int b = 0; b < NumBufs; b++) begin
      loading[b] = load_run && load_run_buf == 1'(b);
      write_back[b] = buf_state[b] == BufWriteback || (wb_reading && wb_run_buf == 1'(b));
      holders[b] = '0;
      for (int i = 0; i < NumCtx; i++) begin
        if (ctx_has_buf[i] && ctx_buf[i] == 1'(b)) holders[b]++;
      end
    end
  end

  // Properties, as in wk_sched_own_sva
  always_comb begin
    if (rst_n) begin
      for (int b = 0; b < NumBufs; b++) begin
        // One owner
        assert (holders[b] <= 1 && (buf_state[b] == BufFree) == (holders[b] == '0));
        if (own_valid[b] && buf_state[b] != BufFree) begin
          assert (ctx_has_buf[own_ctx[b]] && ctx_buf[own_ctx[b]] == 1'(b) &&
                  job_state(ctx_state[own_ctx[b]]));
        end
        if (grant[b]) begin
          assert (buf_state[b] == BufLoading && ctx_has_buf[load.job.ctx] &&
                  ctx_buf[load.job.ctx] == 1'(b) && ctx_state[load.job.ctx] == CtxLoad);
        end

        // Free exactly once per owner
        if (grant[b]) assert (!own_valid[b]);
        if (buf_state[b] != BufFree) assert (own_valid[b] || grant[b]);

        // Units only on the owner's buffer
        if (buf_state[b] == BufFree) begin
          assert (!loading[b] && !dec_reading[b] && !(wb_reading && wb_run_buf == 1'(b)));
        end
        if (loading[b]) begin
          assert (buf_state[b] == BufLoading && own_valid[b] && own_ctx[b] == load_run_ctx);
        end
        if (dec_reading[b]) begin
          assert (buf_state[b] == BufDecoding && own_valid[b] && own_ctx[b] == dec_reader[b]);
        end
        if (dec.start_valid && dec.buf_sel == 1'(b)) begin
          assert (buf_state[b] == BufReady && own_valid[b] && own_ctx[b] == dec.job.ctx);
        end

        // Write-back hold
        if (write_back[b]) begin
          assert (!loading[b] && !(load.start_valid && load.buf_sel == 1'(b)) &&
                  !dec_reading[b] && !(dec.start_valid && dec.buf_sel == 1'(b)));
        end
        if (wb_reading && wb_run_buf == 1'(b)) begin
          assert (buf_state[b] == BufWriteback && own_valid[b] && own_ctx[b] == wb_run_ctx);
        end
        if (wb.start_valid && wb.buf_sel == 1'(b)) begin
          assert (buf_state[b] == BufWriteback && own_valid[b] && own_ctx[b] == wb.job.ctx);
        end
      end
    end
  end

  // Read-out: it writes the record, the soft output or both, one owner holds the buffer
  // through it, it ends holding no buffer, and only one that writes the record holds the
  // process after a stop
  logic [NumCtx-1:0] wb_busy_q;
  logic [NumCtx-1:0] rec_hold_q;
  logic [NumCtx-1:0] wb_record_q;
  logic record_done_q;
  logic [CtxWidth-1:0] record_ctx_q;
  logic run_q;

  always_ff @(posedge clk) begin
    wb_busy_q <= u_dut.ctx_wb_busy;
    rec_hold_q <= u_dut.ctx_rec_hold;
    wb_record_q <= u_dut.ctx_wb_record;
    record_done_q <= wb.record_done && wb_run;
    record_ctx_q <= wb_run_ctx;
    run_q <= rst_n;
  end

  always_comb begin
    if (rst_n) begin
      if (wb.start_valid) begin
        assert (wb.record || wb.job.export_soft);
        assert (!wb.record || wb.job.harq);
      end
      for (int i = 0; i < NumCtx; i++) begin
        if ((u_dut.ctx_wb_need[i] || u_dut.ctx_wb_busy[i]) && ctx_has_buf[i]) begin
          assert (buf_state[ctx_buf[i]] == BufWriteback);
        end
        if (run_q && wb_busy_q[i] && !u_dut.ctx_wb_busy[i]) assert (!ctx_has_buf[i]);
        if (run_q && !rec_hold_q[i] && u_dut.ctx_rec_hold[i]) assert (wb_record_q[i]);

        // The record part is open from the read-out's start to its reported end
        if (run_q && wb_busy_q[i] && wb_record_q[i] && !(record_done_q && int'(record_ctx_q) == i))
          assert (u_dut.ctx_wb_record[i]);
        if (run_q && record_done_q && int'(record_ctx_q) == i) assert (!u_dut.ctx_wb_record[i]);
      end
    end
  end

  // Contexts held by units, and the encoder's payload buffers
  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < NumCtx; i++) begin
        if (held[i]) assert (job_state(ctx_state[i]));
        if (enc_holds[i]) assert (ctx_state[i] == CtxEncode);
      end

      // Encoder payload buffers
      if (enc.start_valid) begin
        assert (!enc_holds[enc.job.ctx] && ctx_state[enc.job.ctx] == CtxStaged);
      end
      assert ($countones(enc_holds) <= NumSlots);
      for (int s = 0; s < NumSlots; s++) begin
        if (enc.slot_busy[s]) begin
          assert (enc_holds[enc.slot_ctx[s]] && ctx_state[enc.slot_ctx[s]] == CtxEncode);
        end
      end
      if (&enc.slot_busy) assert (enc.slot_ctx[0] != enc.slot_ctx[1]);
    end
  end

  // Process interlock
  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < NumCtx; i++) begin
        for (int j = i + 1; j < NumCtx; j++) begin
          if (past_staging[i] && past_staging[j] && uses_record[i] && uses_record[j]) begin
            assert (pid[i] != pid[j]);
          end
        end
      end
    end
  end

  // Reachability
  logic [NumBufs-1:0][1:0] grants;
  logic freed_after_readout;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grants <= '0;
      freed_after_readout <= 1'b0;
    end else begin
      for (int b = 0; b < NumBufs; b++) begin
        if (grant[b] && grants[b] != 2'd3) grants[b] <= grants[b] + 1'b1;
      end
      if (wb_reading && wb.released) freed_after_readout <= 1'b1;
    end
  end

  logic pid_pair_held;
  logic soft_pass;
  always_comb begin
    soft_pass = 1'b0;
    for (int i = 0; i < NumCtx; i++) begin
      if (soft_only[i] && u_dut.ctx_wb_busy[i] && uses_record[i] && load.start_valid &&
          uses_record[load.job.ctx] && pid[load.job.ctx] == pid[i]) begin
        soft_pass = 1'b1;
      end
    end
    pid_pair_held = 1'b0;
    for (int i = 0; i < NumCtx; i++) begin
      for (int j = 0; j < NumCtx; j++) begin
        if (i != j && past_staging[i] && ctx_state[j] == CtxStaged && uses_record[i] &&
            uses_record[j] && pid[i] == pid[j] && u_dut.older[i][j]) begin
          pid_pair_held = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (own_valid == 2'b11);
      cover (wb_reading && loading[!wb_run_buf]);
      cover (wb_reading && dec_reading[!wb_run_buf]);
      cover (freed_after_readout && grant[wb_run_buf]);
      cover (pid_pair_held);
      cover (pid_pair_held && load.start_valid);
      cover (soft_pass);
      cover (wb.start_valid && wb.record && wb.job.export_soft);
      cover (&enc.slot_busy);
      cover (&enc.slot_busy && load_run);
      cover (grants[0] == 2'd2 || grants[1] == 2'd2);
    end
  end
endmodule
