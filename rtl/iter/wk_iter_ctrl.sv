// Iteration control: half-iteration sequencing, CRC lanes, stopping and output
//
// A job runs half-iterations on the SISO array until the stopping rule or the
// iteration limit ends it. Natural half-iterations feed two weighted CRC lanes
// from the write stream, one with decoder 1's new decisions and one with the
// decoder 2 decisions read beside them, so both stop checks are decided once
// the half-iteration's last write is counted. A stop on decoder 2 is taken at
// the end of the natural half-iteration after it. The output pass then copies
// the delivered plane into the reorder store, and the drain sends it while the
// next job decodes. A double-binary job runs the same sequence on couples, and
// its entry is never serialized.
module wk_iter_ctrl
  import wk_pkg::*;
  import wk_iter_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n,

    wk_dec_if.unit         dec,
    wk_siso_ctl_if.ctrl    sctl,
    wk_mem_ctl_if.ctrl     mctl,
    wk_siso_mem_if.monitor smem,
    wk_dma_wr_if.client    out_wr
);
  localparam int LaneBits = KMax / NumSiso;
  localparam int PairWidth = $clog2(LaneBits / 2);
  localparam int PairCountWidth = PairWidth + 1;
  localparam int LenWidth = $clog2(LaneBits + 1);
  localparam int LaneShift = $clog2(NumSiso);
  localparam int LaneWidth = $clog2(NumSiso);
  localparam int LaneWords = LaneBits / AxiDataWidth;
  localparam int WordWidth = (LaneWords > 1) ? $clog2(LaneWords) : 1;
  localparam int GuardWidth = $clog2(LaneWords + 1);
  localparam int WordShift = $clog2(AxiDataWidth / 2);
  localparam int WaitWidth = $clog2(SisoWrLatency + 1);
  localparam int JobStartGap = 2;
  localparam int LimitWidth = 5;
  localparam logic [WaitWidth-1:0] LandedAge = WaitWidth'(SisoWrLatency - 2);
  localparam logic [HalfIterWidth-1:0] FirstEvenStop = HalfIterWidth'(2);
  localparam logic [HalfIterWidth-1:0] FirstOddStop = HalfIterWidth'(4);

  // Iteration limit of an entry that is not contention-free, min(16, floor(64000/K))
  function automatic logic [LimitWidth-1:0] conflict_limit(input logic [KWidth-1:0] k);
    logic [LimitWidth-1:0] limit;
    limit = LimitWidth'(7);
    for (int n = 8; n <= MaxIterations; n++) begin
      if (int'(k) <= ConflictBudget / n) begin
        limit = LimitWidth'(unsigned'(n));
      end
    end
    return limit;
  endfunction

  typedef enum logic [2:0] {
    SeqIdle,
    SeqJob,
    SeqRun,
    SeqSettle,
    SeqPass,
    SeqAbort
  } seq_e;

  seq_e state;
  seq_e state_next;
  logic alive;

  // Job
  logic [CtxWidth-1:0] job_ctx;
  logic [KWidth-1:0] job_k;
  logic [AddrWidth-1:0] job_out_addr;
  logic job_early_term;
  logic job_entry_cf;
  logic job_conflict;
  logic [HalfIterWidth-1:0] last_half;
  logic [LimitWidth-1:0] accept_limit;
  logic [LimitWidth-1:0] conflict_cap;
  logic [LimitWidth-1:0] job_limit;
  logic entry_serial;
  logic [LenWidth-1:0] seg_len;
  logic [PairCountWidth-1:0] seg_pairs;

  // Half-iteration progress
  logic [HalfIterWidth-1:0] half;
  logic [WaitWidth-1:0] wait_count;
  logic natural;
  logic [PairCountWidth-1:0] write_count;
  logic lanes_final;
  logic agree_cur;
  logic agree_prev;
  logic [WaitWidth-1:0] write_age;
  logic writes_landed;
  logic odd_stop;
  logic even_stop;

  // Set-up of the next half-iteration
  logic [PairWidth-1:0] last_pair;
  logic last_write;
  logic prepare;
  logic [HalfIterWidth-1:0] prepare_half;

  // Sequencer events
  logic accept;
  logic launch;
  logic [HalfIterWidth-1:0] launch_half;
  logic pass_start;
  logic pass_copy;
  logic [HalfIterWidth-1:0] pass_half_iters;
  logic pass_done;
  logic siso_abort;

  // Output pass
  logic deliver_copy;
  logic [HalfIterWidth-1:0] half_iters;
  logic [PairCountWidth-1:0] issue_count;
  logic [PairCountWidth-1:0] return_count;
  logic issue_ok;
  logic issue;

  // Registered write and plane streams
  logic wr_fire_q;
  logic [NumSiso-1:0][1:0] wr_dec_q;
  logic [NumSiso-1:0][1:0] wr_oth_q;
  logic pl_fire_q;
  logic [NumSiso-1:0][1:0] pl_data_q;

  // CRC
  logic weights_ready;
  logic [NumSiso-1:0][CrcWidth-1:0] weight;
  logic [CrcWidth-1:0] init_term;
  logic lanes_clear;
  logic dec_lane_valid;
  logic [NumSiso-1:0][1:0] dec_lane_bits;
  logic [CrcWidth-1:0] crc_dec;
  logic [CrcWidth-1:0] crc_oth;

  // Drain
  logic handoff_valid;
  out_job_t handoff_job;
  logic fill_block;
  logic [GuardWidth-1:0] fill_guard;
  logic [LaneWidth-1:0] read_lane;
  logic [WordWidth-1:0] read_word;
  logic [AxiDataWidth-1:0] read_data;
  logic drain_busy;
  logic drain_abort_busy;

  // Abort
  logic abort_pending;
  logic [CtxWidth-1:0] abort_ctx;
  logic seq_hit;
  logic handoff_hit;
  logic siso_involved;

  assign accept = dec.start_valid && dec.start_ready;
  assign dec.start_ready = alive && (state == SeqIdle) && !abort_pending;
  assign dec.busy = (state != SeqIdle) || handoff_valid || drain_busy;
  assign conflict_cap = conflict_limit(dec.job.k);
  assign accept_limit = (dec.job.entry_cf || (dec.job.max_iter < conflict_cap)) ? dec.job.max_iter
      : conflict_cap;

  // Serialized interleaved steps and the lowered limit are for binary entries only
  assign entry_serial = !dec.job.entry_cf && (dec.job.code == CodeBinary);
  assign job_limit = (dec.job.code == CodeDoubleBinary) ? dec.job.max_iter : accept_limit;

  assign seg_len = LenWidth'(job_k >> LaneShift);
  assign seg_pairs = PairCountWidth'(seg_len >> 1);
  assign natural = !half[0];

  // Stop checks, valid once the lanes have taken the last write
  assign odd_stop = job_early_term && natural && (half >= FirstOddStop) && agree_prev
      && lanes_final && (crc_oth == '0);
  assign even_stop = job_early_term && natural && (half >= FirstEvenStop) && agree_cur
      && lanes_final && (crc_dec == '0);

  assign seq_hit = abort_pending && (state != SeqIdle) && (job_ctx == abort_ctx);
  assign handoff_hit = abort_pending && handoff_valid && (handoff_job.ctx == abort_ctx);
  assign siso_involved = (state == SeqJob) || (state == SeqRun) || (state == SeqSettle);

  // Next state and events
  always_comb begin
    state_next = state;
    launch = 1'b0;
    launch_half = half + 1'b1;
    pass_start = 1'b0;
    pass_copy = CopyA;
    pass_half_iters = half + 1'b1;
    pass_done = 1'b0;
    siso_abort = 1'b0;
    case (state)
      SeqIdle: begin
        if (accept) begin
          state_next = SeqJob;
        end
      end
      SeqJob: begin
        if (wait_count == '0) begin
          launch = 1'b1;
          launch_half = '0;
          state_next = SeqRun;
        end
      end
      SeqRun: begin
        if (sctl.hi_done) begin
          state_next = SeqSettle;
        end
      end
      SeqSettle: begin
        if (writes_landed && weights_ready) begin
          if (odd_stop) begin
            pass_start = 1'b1;
            pass_half_iters = half;
          end else if (even_stop) begin
            pass_start = 1'b1;
            pass_copy  = CopyB;
          end else if (half == last_half) begin
            pass_start = 1'b1;
          end else begin
            launch = 1'b1;
          end
          state_next = pass_start ? SeqPass : SeqRun;
        end
      end
      SeqPass: begin
        if ((issue_count == seg_pairs) && (return_count == seg_pairs)) begin
          pass_done  = 1'b1;
          state_next = SeqIdle;
        end
      end
      SeqAbort: begin
        if ((wait_count == '0) && !sctl.busy) begin
          state_next = SeqIdle;
        end
      end
      default: state_next = SeqIdle;
    endcase

    if (seq_hit && (state != SeqAbort)) begin
      state_next = SeqAbort;
      launch = 1'b0;
      pass_start = 1'b0;
      pass_done = 1'b0;
      siso_abort = siso_involved;
    end
  end

  // Sequencer state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SeqIdle;
      alive <= 1'b0;
      wait_count <= '0;
      half <= '0;
      agree_prev <= 1'b0;
    end else begin
      state <= state_next;
      alive <= 1'b1;

      if (wait_count != '0) begin
        wait_count <= wait_count - 1'b1;
      end
      if (accept) begin
        wait_count <= WaitWidth'(JobStartGap);
      end else if (state_next == SeqAbort) begin
        // Restart the count while the SISO array is still busy
        if ((state != SeqAbort) || sctl.busy) begin
          wait_count <= WaitWidth'(SisoWrLatency);
        end
      end

      if (accept) begin
        half <= '0;
      end else if (launch) begin
        half <= launch_half;
        agree_prev <= agree_cur;
      end
    end
  end

  // Job registers
  always_ff @(posedge clk) begin
    if (accept) begin
      job_ctx <= dec.job.ctx;
      job_k <= dec.job.k;
      job_out_addr <= dec.job.out_addr;
      job_early_term <= dec.job.early_term;
      job_entry_cf <= !entry_serial;
      last_half <= {job_limit, 1'b0} - 1'b1;
      last_pair <= PairWidth'(dec.job.k >> (LaneShift + 1)) - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_conflict <= 1'b0;
    end else if (accept) begin
      job_conflict <= entry_serial;
    end else if (mctl.conflict && (state != SeqIdle)) begin
      job_conflict <= 1'b1;
    end
  end

  // The memories and the address generator take the next half-iteration's set-up with the
  // last write of the current one, so that the first read routes are ready before hi_start.
  // The set-up of a half-iteration that never runs is simply dropped.
  assign last_write = (state == SeqRun) && smem.wr_valid && !smem.stall
      && (smem.wr_pair == last_pair) && (half != last_half);
  assign prepare = accept || last_write;
  assign prepare_half = accept ? '0 : half + 1'b1;

  // Memory and SISO set-up
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mctl.prepare <= 1'b0;
      mctl.hi_start <= 1'b0;
      sctl.hi_start <= 1'b0;
      sctl.job_start <= 1'b0;
      sctl.abort <= 1'b0;
    end else begin
      mctl.prepare <= prepare;
      mctl.hi_start <= launch;
      sctl.hi_start <= launch;
      sctl.job_start <= accept;
      sctl.abort <= siso_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      mctl.buf_sel <= dec.buf_sel;
      mctl.code <= dec.job.code;
      mctl.k <= dec.job.k;
      mctl.seg_len <= SegLenWidth'(dec.job.k >> LaneShift);
      mctl.entry <= dec.job.entry;
      sctl.code <= dec.job.code;
      sctl.log_map <= dec.job.log_map;
      sctl.export_soft <= dec.job.export_soft;
      sctl.seg_len <= SegLenWidth'(dec.job.k >> LaneShift);
    end
    if (prepare) begin
      mctl.interleaved <= prepare_half[0];
      mctl.rd_copy <= prepare_half[0] ? CopyB : CopyA;
      mctl.apr_zero <= (prepare_half == '0);
      mctl.serialize <= !job_entry_cf && prepare_half[0];
    end
    if (launch) begin
      sctl.hi_interleaved <= launch_half[0];
      sctl.hi_iter <= 4'(launch_half >> 1);
    end
  end

  // Registered write stream and plane data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_fire_q <= 1'b0;
      pl_fire_q <= 1'b0;
    end else begin
      wr_fire_q <= smem.wr_valid && !smem.stall && (state == SeqRun);
      pl_fire_q <= mctl.pl_data_valid && (state == SeqPass);
    end
  end

  always_ff @(posedge clk) begin
    wr_dec_q  <= smem.wr_dec;
    wr_oth_q  <= smem.wr_oth;
    pl_data_q <= mctl.pl_data;
  end

  // Cycles since the last write, so that the next half-iteration reads landed data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_age <= '1;
    end else if (smem.wr_valid && !smem.stall) begin
      write_age <= '0;
    end else if (write_age != '1) begin
      write_age <= write_age + 1'b1;
    end
  end

  assign writes_landed = (write_age >= LandedAge);

  // Write count and agreement of the running half-iteration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_count <= '0;
      agree_cur   <= 1'b0;
    end else if (launch) begin
      write_count <= '0;
      agree_cur   <= 1'b1;
    end else if (wr_fire_q) begin
      write_count <= write_count + 1'b1;
      if (wr_dec_q != wr_oth_q) begin
        agree_cur <= 1'b0;
      end
    end
  end

  assign lanes_final = (write_count == seg_pairs);

  // CRC lanes
  wk_iter_crc_weights #(
      .NumSiso (NumSiso),
      .LenWidth(LenWidth)
  ) u_weights (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (accept),
      .seg_len  (LenWidth'(dec.job.k >> LaneShift)),
      .ready    (weights_ready),
      .weight   (weight),
      .init_term(init_term)
  );

  assign lanes_clear = launch || pass_start;
  assign dec_lane_valid = (state == SeqPass) ? pl_fire_q : (wr_fire_q && natural);
  assign dec_lane_bits = (state == SeqPass) ? pl_data_q : wr_dec_q;

  wk_iter_crc_lanes #(
      .NumSiso(NumSiso)
  ) u_lanes_dec (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (lanes_clear),
      .init_term(init_term),
      .weight   (weight),
      .in_valid (dec_lane_valid),
      .in_bits  (dec_lane_bits),
      .remainder(crc_dec)
  );

  wk_iter_crc_lanes #(
      .NumSiso(NumSiso)
  ) u_lanes_oth (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (lanes_clear),
      .init_term(init_term),
      .weight   (weight),
      .in_valid (wr_fire_q && natural),
      .in_bits  (wr_oth_q),
      .remainder(crc_oth)
  );

  // Output pass
  assign issue_ok = !fill_block && (GuardWidth'(issue_count >> WordShift) < fill_guard);
  assign issue = (state == SeqPass) && !seq_hit && (issue_count != seg_pairs) && issue_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mctl.pl_valid <= 1'b0;
      issue_count   <= '0;
      return_count  <= '0;
    end else begin
      mctl.pl_valid <= issue;
      if (pass_start) begin
        issue_count  <= '0;
        return_count <= '0;
      end else begin
        if (issue) begin
          issue_count <= issue_count + 1'b1;
        end
        if (pl_fire_q) begin
          return_count <= return_count + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      deliver_copy <= pass_copy;
      half_iters   <= pass_half_iters;
    end
    if (issue) begin
      mctl.pl_pair <= PairWidth'(issue_count);
    end
  end

  assign mctl.pl_copy = deliver_copy;

  wk_iter_store #(
      .NumSiso(NumSiso)
  ) u_store (
      .clk       (clk),
      .fill_valid(pl_fire_q),
      .fill_pair (PairWidth'(return_count)),
      .fill_bits (pl_data_q),
      .read_lane (read_lane),
      .read_word (read_word),
      .read_data (read_data)
  );

  // Release of the input buffer and hand-off to the drain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec.released  <= 1'b0;
      handoff_valid <= 1'b0;
    end else begin
      dec.released  <= pass_done;
      handoff_valid <= pass_done;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_done) begin
      dec.released_ctx <= job_ctx;
      dec.released_crc_pass <= (crc_dec == '0);
      dec.released_half_iters <= half_iters;
      dec.released_crc_rem <= crc_dec;
      handoff_job.ctx <= job_ctx;
      handoff_job.out_addr <= job_out_addr;
      handoff_job.k <= job_k;
      handoff_job.half_iters <= half_iters;
      handoff_job.conflict <= job_conflict;
      handoff_job.crc_rem <= crc_dec;
    end
  end

  wk_iter_drain #(
      .NumSiso(NumSiso)
  ) u_drain (
      .clk              (clk),
      .rst_n            (rst_n),
      .handoff_valid    (handoff_valid),
      .handoff_job      (handoff_job),
      .fill_block       (fill_block),
      .fill_guard       (fill_guard),
      .read_lane        (read_lane),
      .read_word        (read_word),
      .read_data        (read_data),
      .abort_pending    (abort_pending),
      .abort_ctx        (abort_ctx),
      .abort_busy       (drain_abort_busy),
      .out_wr           (out_wr),
      .result_valid     (dec.result_valid),
      .result_ready     (dec.result_ready),
      .result_ctx       (dec.result_ctx),
      .result_status    (dec.result_status),
      .result_flags     (dec.result_flags),
      .result_detail    (dec.result_detail),
      .result_half_iters(dec.result_half_iters),
      .result_crc_rem   (dec.result_crc_rem),
      .busy             (drain_busy),
      .waiting          (dec.waiting),
      .waiting_ctx      (dec.waiting_ctx)
  );

  // Abort of one job, wherever it is
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_pending  <= 1'b0;
      dec.abort_done <= 1'b0;
    end else begin
      dec.abort_done <= 1'b0;
      if (!abort_pending) begin
        if (dec.abort_valid) begin
          abort_pending <= 1'b1;
        end
      end else if (!seq_hit && !handoff_hit && !drain_abort_busy) begin
        abort_pending  <= 1'b0;
        dec.abort_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!abort_pending && dec.abort_valid) begin
      abort_ctx <= dec.abort_ctx;
    end
  end
endmodule
