// Rate recovery: loads one job's burst into a channel LLR buffer. We walk the whole
// circular buffer from position 0 in column order and fetch the burst as its wrapped piece
// and then its unwrapped piece, so the bytes arrive in walk order, positions outside the
// burst get LLR 0, and a combining load adds the stored record, which streams in beside the
// burst in the same order. The walk cuts chunks of up to eight positions, byte queues
// supply their LLRs, and the column store turns them into whole words. A write-back
// read-out runs the store backwards and takes the unit ahead of a load not yet started.
// The same walk feeds the record stream and the soft output of an export job, and one that
// combines reads its burst again, as a load does, to take it off the combined LLR.
// The job's code sets the buffer: Ncb = 3K+12 with the 12 tail positions after the parity
// columns for the binary code, Ncb = 3K and no tail for the double-binary code, whose load
// writes no tail LLR.
module wk_rate_recovery
  import wk_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n,

    wk_load_if.unit     load,
    wk_dma_rd_if.client llr_rd,
    wk_llr_wr_if.unit   llr_wr,
    wk_llr_rb_if.unit   llr_rb,
    wk_sb_if.rr         sb,
    wk_dma_wr_if.client dma_soft
);
  localparam int SegWidth = (NumSiso > 1) ? $clog2(NumSiso) : 1;
  localparam int SegLog = $clog2(NumSiso);
  localparam int PosWidth = $clog2(NcbMax + 1);
  localparam int DistWidth = PosWidth + 1;
  localparam int RowWidth = $clog2(KMax / 32 + 1);
  localparam int FirstWidth = 8;
  localparam int ChunkWidth = 8;
  localparam int CountWidth = $clog2(ChunkWidth + 1);
  localparam int QueueBytes = 2 * BeatBytes;
  localparam int QueueCountWidth = $clog2(QueueBytes + 1);
  localparam int SegSizeWidth = KWidth - SegLog;

  typedef enum logic [3:0] {
    StIdle,
    StSizes,
    StOffset,
    StPieces,
    StLaunch,
    StRun,
    StCheck,
    StDrainDma,
    StDone
  } state_e;

  typedef enum logic [2:0] {
    ReqNone,
    ReqWrapped,
    ReqWrappedData,
    ReqUnwrapped,
    ReqUnwrappedData,
    ReqComplete
  } req_e;

  state_e state;
  req_e req_state;

  // Job fields
  logic [KWidth-1:0] job_k;
  logic [EWidth-1:0] job_e;
  logic [1:0] job_rv;
  logic [AddrWidth-1:0] job_in_addr;
  logic job_buf;
  logic [PidWidth-1:0] job_pid;
  logic job_ndi;
  logic [SeqWidth-1:0] job_seq;
  code_e job_code;
  logic job_db;
  logic [AddrWidth-1:0] job_soft_addr;
  logic job_record;
  logic job_export;

  // Derived sizes
  logic [RowWidth-1:0] rows;
  logic [RowWidth-1:0] seg_elems;
  logic [1:0] group_log;
  logic [PosWidth-1:0] ncb;
  logic [PosWidth-1:0] quarter;
  logic [PosWidth-1:0] k0;
  logic [PosWidth:0] burst_end;
  logic [PosWidth-1:0] head_len;
  logic wraps;
  logic signed [DistWidth-1:0] wrap_end;
  logic signed [DistWidth-1:0] unwrap_end;
  logic [AddrWidth-1:0] wrapped_addr;
  logic [XferLenWidth-1:0] wrapped_len;
  logic [XferLenWidth-1:0] unwrapped_len;
  logic [SegSizeWidth-1:0] seg_len;

  // Mode of the current run
  logic readout;
  logic combine;
  logic discarded;
  logic restart;
  logic rec_done_seen;
  logic rec_crc_ok;
  logic rec_abort_sent;
  phase_e fail_phase;
  logic reread;
  logic ro_halt;
  logic ro_span;

  // Byte queues and combining
  logic all_in;
  logic [QueueCountWidth-1:0] queue_avail;
  logic rec_all_in;
  logic [QueueCountWidth-1:0] rec_avail;
  logic [CountWidth-1:0] chunk_npos;
  logic combine_busy;

  // Read-out
  logic ro_out_valid;
  logic [ChunkWidth-1:0][LlrWidth-1:0] ro_out_llr;
  logic [CountWidth-1:0] ro_out_count;
  logic ro_flush;
  logic ro_room;
  logic ro_empty;
  logic [1:0] half_full;
  logic abort_req;

  // Soft output
  logic [ChunkWidth-1:0][LlrWidth-1:0] ro_out_exp;
  logic [ChunkWidth-1:0][LlrWidth-1:0] ro_burst;
  logic [ChunkWidth-1:0] ro_flags;
  logic ro_out_tail;
  logic soft_valid;
  logic [ChunkWidth-1:0] soft_keep;
  logic [ChunkWidth-1:0][7:0] soft_data;
  logic soft_room;
  logic soft_handed;
  logic soft_error;
  logic soft_halt;
  logic soft_abort;

  // Control
  logic walk_start;
  logic stop;
  logic failed;
  logic abort_seen;
  logic abort_pending;

  // Walk and chunk
  logic walk_hold;
  logic walk_active;
  logic walk_need_bytes;
  logic walk_in_tail;
  logic walk_fill_buf;
  logic chunk_valid;
  logic [1:0] chunk_region;
  logic [CountWidth-1:0] chunk_rows;
  logic [SegWidth-1:0] chunk_seg;
  logic [FirstWidth-1:0] chunk_first;
  logic [1:0] chunk_mod;
  logic [ChunkWidth-1:0] chunk_flags;
  logic chunk_buf;
  logic chunk_group_last;
  logic [4:0] chunk_col_base;
  logic [3:0] chunk_tail_index;

  // Store inputs
  logic st_valid;
  logic [1:0] st_region;
  logic [CountWidth-1:0] st_rows;
  logic [SegWidth-1:0] st_seg;
  logic [FirstWidth-1:0] st_first;
  logic [1:0] st_mod;
  logic st_buf;
  logic st_group_last;
  logic [4:0] st_col_base;
  logic [3:0] st_tail_index;
  logic [ChunkWidth-1:0][LlrWidth-1:0] st_llr;

  logic [1:0] buf_claimed;
  logic drain_done;
  logic drain_done_buf;
  logic store_idle;

  // Job set-up, one step per cycle
  assign job_db = (job_code == CodeDoubleBinary);
  assign seg_len = SegSizeWidth'(job_k >> SegLog);
  assign load.start_ready = (state == StIdle) && !sb.ro_valid;
  assign sb.ro_ready = (state == StIdle);

  // A CRC-32 mismatch found at the end of the walk repeats it with the burst alone
  assign restart = (state == StCheck) && rec_done_seen && !rec_crc_ok && !abort_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      job_buf <= 1'b0;
      failed <= 1'b0;
      abort_seen <= 1'b0;
      readout <= 1'b0;
      combine <= 1'b0;
      reread <= 1'b0;
      job_record <= 1'b0;
      job_export <= 1'b0;
      discarded <= 1'b0;
      fail_phase <= PhaseLlrRead;
      rec_done_seen <= 1'b0;
      rec_crc_ok <= 1'b0;
    end else begin
      case (state)
        StIdle: begin
          failed <= 1'b0;
          abort_seen <= 1'b0;
          discarded <= 1'b0;
          rec_done_seen <= 1'b0;
          rec_crc_ok <= 1'b0;
          if (sb.ro_valid) begin
            state   <= StSizes;
            job_buf <= sb.ro_buf;
            readout <= 1'b1;
            combine <= 1'b0;
            reread <= sb.ro_export && sb.ro_combine;
            job_record <= sb.ro_record;
            job_export <= sb.ro_export;
          end else if (load.start_valid) begin
            state   <= StSizes;
            job_buf <= load.buf_sel;
            readout <= 1'b0;
            combine <= load.job.combine;
            reread <= 1'b0;
            job_record <= 1'b0;
            job_export <= 1'b0;
          end
        end
        StSizes:  state <= StOffset;
        StOffset: state <= StPieces;
        StPieces: state <= StLaunch;
        StLaunch: state <= abort_seen ? StDrainDma : StRun;
        StRun: begin
          if (stop) begin
            state <= StDrainDma;
          end else if (!walk_active && !chunk_valid && !combine_busy && store_idle
                       && all_in && req_state == ReqComplete) begin
            if (readout) begin
              if (ro_empty && !ro_out_valid && !soft_valid && (!job_export || soft_handed)) begin
                state <= StDone;
              end
            end else if (combine) begin
              state <= StCheck;
            end else if (!sb.rd_busy) begin
              state <= StDone;
            end
          end
        end
        StCheck: begin
          if (abort_seen) begin
            state <= StDrainDma;
          end else if (rec_done_seen) begin
            state <= rec_crc_ok ? StDone : StLaunch;
          end
        end
        StDrainDma: begin
          if (!abort_pending && req_state == ReqComplete && !llr_rd.busy && !sb.rd_busy) begin
            state <= StDone;
          end
        end
        StDone:   state <= StIdle;
        default:  state <= StIdle;
      endcase
      if (state != StIdle && state != StDone && (readout ? sb.ro_abort : load.abort)) begin
        abort_seen <= 1'b1;
      end
      if (llr_rd.dat_valid && llr_rd.dat_ready && llr_rd.dat_error && !abort_seen) begin
        failed <= 1'b1;
        if (!failed) begin
          fail_phase <= PhaseLlrRead;
        end
      end

      // Record verdicts
      if (sb.hdr_valid && !sb.hdr_ok && combine) begin
        combine   <= 1'b0;
        discarded <= 1'b1;
      end
      if (sb.rd_done && combine) begin
        if (sb.rd_error) begin
          if (!abort_seen) begin
            failed <= 1'b1;
          end
          if (!failed && !abort_seen) begin
            fail_phase <= PhaseRecordRead;
          end
        end else begin
          rec_done_seen <= 1'b1;
          rec_crc_ok <= sb.rd_crc_ok;
        end
      end
      if (restart) begin
        combine <= 1'b0;
        discarded <= 1'b1;
        rec_done_seen <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == StIdle && sb.ro_valid) begin
      job_k <= sb.ro_k;
      job_code <= sb.ro_code;
      job_e <= sb.ro_export ? sb.ro_e : '0;
      job_rv <= sb.ro_export ? sb.ro_rv : '0;
      job_in_addr <= sb.ro_in_addr;
      job_soft_addr <= sb.ro_soft_addr;
    end else if (state == StIdle && load.start_valid) begin
      job_k <= load.job.k;
      job_code <= load.job.code;
      job_e <= load.job.e;
      job_rv <= load.job.rv;
      job_in_addr <= load.job.in_addr;
      job_pid <= load.job.pid;
      job_ndi <= load.job.ndi;
      job_seq <= load.job.seq;
    end
    if (state == StSizes) begin
      rows <= RowWidth'(job_k >> 5);
      // Ncb and Ncb/4, so k0 = rv*Ncb/4 is a shift and an add
      ncb <= PosWidth'(job_k) + {job_k, 1'b0} + (job_db ? '0 : PosWidth'(unsigned'(NumTail)));
      quarter <= PosWidth'(job_k >> 1) + PosWidth'(job_k >> 2) +
          (job_db ? '0 : PosWidth'(unsigned'(NumTail / 4)));
      if (seg_len[4:0] == 5'd0) begin
        group_log <= 2'd0;
        seg_elems <= RowWidth'(seg_len >> 5);
      end else if (seg_len[3:0] == 4'd0) begin
        group_log <= 2'd1;
        seg_elems <= RowWidth'(seg_len >> 4);
      end else begin
        group_log <= 2'd2;
        seg_elems <= RowWidth'(seg_len >> 3);
      end
    end
    // An export read-out at small K cuts chunks over whole segments, so it needs a segment
    // to hold a power of two of each column's elements
    if (state == StOffset) begin
      ro_span <= readout && job_export && (NumSiso == 8) && (group_log == 2'd0)
          && (seg_elems == RowWidth'(1) || seg_elems == RowWidth'(2) || seg_elems == RowWidth'(4));
      k0 <= (job_rv[0] ? quarter : '0) + (job_rv[1] ? {quarter[PosWidth-2:0], 1'b0} : '0);
    end
    if (state == StPieces) begin
      burst_end <= (PosWidth + 1)'(k0) + (PosWidth + 1)'(job_e);
      head_len <= ncb - k0;
      wraps <= ((PosWidth + 1)'(k0) + (PosWidth + 1)'(job_e)) > (PosWidth + 1)'(ncb);
    end
  end

  // Pieces of the burst, valid from StLaunch on
  assign wrap_end = signed'(wraps ? burst_end - (PosWidth + 1)'(ncb) : '0);
  assign unwrap_end = wraps ? signed'(DistWidth'(ncb)) : signed'(burst_end);
  assign wrapped_len = XferLenWidth'(burst_end - (PosWidth + 1)'(ncb));
  assign wrapped_addr = job_in_addr + AddrWidth'(head_len);
  assign unwrapped_len = wraps ? XferLenWidth'(head_len) : XferLenWidth'(job_e);
  assign walk_start = (state == StLaunch) && !abort_seen;

  // Abort and error stop the walk at once. A read-out also stops at an error of the soft
  // output or of the record write. The soft output's error flag is cleared when a read-out
  // is taken, so a read-out without export never sees the flag of an earlier one.
  assign ro_halt = readout && ((job_export && soft_error) || sb.ro_stop);
  assign stop = (state == StRun) && (failed || abort_seen || ro_halt);

  // Record read of a combining load, started early so the header is in before the walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb.rd_start <= 1'b0;
      sb.rd_abort <= 1'b0;
      rec_abort_sent <= 1'b0;
    end else begin
      sb.rd_start <= (state == StSizes) && combine && !readout;
      sb.rd_abort <= 1'b0;
      if (state == StIdle) begin
        rec_abort_sent <= 1'b0;
      end else if ((abort_seen || failed) && sb.rd_busy && !rec_abort_sent && !sb.rd_start) begin
        sb.rd_abort <= 1'b1;
        rec_abort_sent <= 1'b1;
      end
    end
  end

  assign sb.rd_pid = job_pid;
  assign sb.rd_k   = job_k;
  assign sb.rd_code = job_code;
  assign sb.rd_ndi = job_ndi;
  assign sb.rd_seq = job_seq;

  // Burst requests: the wrapped piece first because it holds the lowest positions
  assign abort_req = (readout ? (sb.ro_abort || abort_seen || ro_halt) : load.abort)
      || (sb.rd_done && sb.rd_error && combine);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_state <= ReqNone;
      llr_rd.req_valid <= 1'b0;
      abort_pending <= 1'b0;
      llr_rd.abort <= 1'b0;
    end else begin
      llr_rd.abort <= 1'b0;
      case (req_state)
        ReqNone: begin
          if (walk_start && (!readout || reread)) begin
            llr_rd.req_valid <= 1'b1;
            req_state <= wraps ? ReqWrapped : ReqUnwrapped;
          end else if (state == StLaunch) begin
            req_state <= ReqComplete;
          end
        end
        ReqWrapped, ReqUnwrapped: begin
          // A stopped load withdraws a request that the client has not taken
          if (llr_rd.req_ready) begin
            llr_rd.req_valid <= 1'b0;
            req_state <= (req_state == ReqWrapped) ? ReqWrappedData : ReqUnwrappedData;
          end else if (abort_pending) begin
            llr_rd.req_valid <= 1'b0;
            abort_pending <= 1'b0;
            req_state <= ReqComplete;
          end
        end
        ReqWrappedData, ReqUnwrappedData: begin
          if (abort_pending) begin
            llr_rd.abort <= 1'b1;
            abort_pending <= 1'b0;
            req_state <= ReqComplete;
          end else if (llr_rd.dat_valid && llr_rd.dat_ready && llr_rd.dat_last) begin
            if (req_state == ReqWrappedData && !llr_rd.dat_error) begin
              llr_rd.req_valid <= 1'b1;
              req_state <= ReqUnwrapped;
            end else begin
              req_state <= ReqComplete;
            end
          end
        end
        ReqComplete: begin
          abort_pending <= 1'b0;
          if (state == StDone || restart) begin
            req_state <= ReqNone;
          end
        end
        default: req_state <= ReqNone;
      endcase
      if (abort_req && state != StIdle && state != StDone
          && req_state != ReqNone && req_state != ReqComplete) begin
        abort_pending <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      llr_rd.req_addr <= wraps ? wrapped_addr : job_in_addr;
      llr_rd.req_len  <= wraps ? wrapped_len : unwrapped_len;
    end else if (req_state == ReqWrappedData && llr_rd.dat_valid && llr_rd.dat_ready
                 && llr_rd.dat_last) begin
      llr_rd.req_addr <= job_in_addr;
      llr_rd.req_len  <= unwrapped_len;
    end
  end

  // A store half is claimed from the last chunk of its group until it is drained. The
  // claim is taken at the walk, not when the banks are written, because a group can be
  // as short as one chunk and the walk would otherwise run into a half still in flight.
  always_ff @(posedge clk) begin
    if (!rst_n || state == StIdle || stop || readout) begin
      buf_claimed <= '0;
    end else begin
      for (int f = 0; f < 2; f++) begin
        if (chunk_valid && chunk_group_last && chunk_buf == 1'(unsigned'(f))) begin
          buf_claimed[f] <= 1'b1;
        end else if (drain_done && drain_done_buf == 1'(unsigned'(f))) begin
          buf_claimed[f] <= 1'b0;
        end
      end
    end
  end

  // Walk stalls for bytes of the burst and of the record, and for a free store half. A
  // read-out stalls for a filled half and for room in the packer.
  assign walk_hold = (state != StRun) || (readout ?
      ((!walk_in_tail && !half_full[walk_fill_buf]) || (job_record && !ro_room) ||
       (job_export && !soft_room) ||
       (reread && walk_need_bytes && !all_in &&
        queue_avail < QueueCountWidth'(unsigned'(ChunkWidth)))) :
      ((walk_need_bytes && !all_in && queue_avail < QueueCountWidth'(unsigned'(ChunkWidth))) ||
       (combine && !rec_all_in && rec_avail < QueueCountWidth'(unsigned'(ChunkWidth))) ||
       (!walk_in_tail && buf_claimed[walk_fill_buf])));

  wk_rr_walk #(
      .NumSiso(NumSiso)
  ) u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (walk_start),
      .stop            (stop),
      .rows            (rows),
      .seg_elems       (seg_elems),
      .group_log       (group_log),
      .wrap_end        (wrap_end),
      .k0              (signed'(DistWidth'(k0))),
      .unwrap_end      (unwrap_end),
      .no_tail         (job_db),
      .span            (ro_span),
      .hold            (walk_hold),
      .active          (walk_active),
      .need_bytes      (walk_need_bytes),
      .in_tail         (walk_in_tail),
      .fill_buf        (walk_fill_buf),
      .chunk_valid     (chunk_valid),
      .chunk_region    (chunk_region),
      .chunk_rows      (chunk_rows),
      .chunk_seg       (chunk_seg),
      .chunk_first     (chunk_first),
      .chunk_mod       (chunk_mod),
      .chunk_flags     (chunk_flags),
      .chunk_buf       (chunk_buf),
      .chunk_group_last(chunk_group_last),
      .chunk_col_base  (chunk_col_base),
      .chunk_tail_index(chunk_tail_index)
  );

  // Burst and record LLRs of the chunk, summed
  assign chunk_npos = (chunk_region == 2'd1) ? CountWidth'({chunk_rows, 1'b0}) : chunk_rows;

  wk_rr_combine #(
      .NumSiso(NumSiso)
  ) u_combine (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (state == StIdle || restart),
      .stop            (stop),
      .run             (state == StRun),
      .readout         (readout),
      .combine         (combine),
      .start           (walk_start),
      .burst_on        (!readout || reread),
      .burst_len       (job_e),
      .ncb             (ncb),
      .burst_valid     (llr_rd.dat_valid),
      .burst_ready     (llr_rd.dat_ready),
      .burst_data      (llr_rd.dat_data),
      .burst_count     (llr_rd.dat_count),
      .burst_error     (llr_rd.dat_error),
      .all_in          (all_in),
      .queue_avail     (queue_avail),
      .rec_valid       (sb.rd_valid),
      .rec_ready       (sb.rd_ready),
      .rec_data        (sb.rd_data),
      .rec_beat_count  (sb.rd_count),
      .rec_all_in      (rec_all_in),
      .rec_avail       (rec_avail),
      .chunk_valid     (chunk_valid),
      .chunk_region    (chunk_region),
      .chunk_rows      (chunk_rows),
      .chunk_seg       (chunk_seg),
      .chunk_first     (chunk_first),
      .chunk_mod       (chunk_mod),
      .chunk_flags     (chunk_flags),
      .chunk_buf       (chunk_buf),
      .chunk_group_last(chunk_group_last),
      .chunk_col_base  (chunk_col_base),
      .chunk_tail_index(chunk_tail_index),
      .chunk_npos      (chunk_npos),
      .ro_flags        (ro_flags),
      .ro_burst        (ro_burst),
      .busy            (combine_busy),
      .st_valid        (st_valid),
      .st_region       (st_region),
      .st_rows         (st_rows),
      .st_seg          (st_seg),
      .st_first        (st_first),
      .st_mod          (st_mod),
      .st_buf          (st_buf),
      .st_group_last   (st_group_last),
      .st_col_base     (st_col_base),
      .st_tail_index   (st_tail_index),
      .st_llr          (st_llr)
  );

  wk_rr_store #(
      .NumSiso(NumSiso)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .stop            (stop),
      .seg_elems       (seg_elems),
      .group_log       (group_log),
      .buf_sel         (job_buf),
      .readout         (readout),
      .refill_early    (readout && job_export),
      .span            (ro_span),
      .fill_start      (walk_start && readout),
      .chunk_valid     (st_valid),
      .chunk_region    (st_region),
      .chunk_rows      (st_rows),
      .chunk_seg       (st_seg),
      .chunk_first     (st_first),
      .chunk_mod       (st_mod),
      .chunk_buf       (st_buf),
      .chunk_group_last(st_group_last),
      .chunk_col_base  (st_col_base),
      .chunk_tail_index(st_tail_index),
      .chunk_llr       (st_llr),
      .drain_done      (drain_done),
      .drain_done_buf  (drain_done_buf),
      .idle            (store_idle),
      .half_full       (half_full),
      .out_valid       (ro_out_valid),
      .out_llr         (ro_out_llr),
      .out_exp         (ro_out_exp),
      .llr_wr          (llr_wr),
      .llr_rb          (llr_rb)
  );

  // Read-out bytes to the soft-buffer manager
  always_ff @(posedge clk) begin
    ro_out_count <= chunk_npos;
  end

  assign ro_flush = readout && (state == StRun) && !walk_active && !chunk_valid && !ro_out_valid;

  wk_rr_pack u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (state == StIdle || stop),
      .in_valid (ro_out_valid && job_record),
      .in_count (ro_out_count),
      .in_llr   (ro_out_llr),
      .flush    (ro_flush),
      .in_flight(2'(chunk_valid) + 2'(ro_out_valid)),
      .room     (ro_room),
      .empty    (ro_empty),
      .out_valid(sb.wb_valid),
      .out_ready(sb.wb_ready),
      .out_data (sb.wb_data),
      .out_count(sb.wb_count),
      .out_last (sb.wb_last)
  );

  // Soft output: S = sat(X + C - B) where the job combines, X otherwise, 0 in the tail
  function automatic logic [7:0] soft_byte(input logic [LlrWidth-1:0] code_ext,
                                           input logic [LlrWidth-1:0] llr,
                                           input logic [LlrWidth-1:0] burst, input logic sub);
    logic signed [LlrWidth+1:0] sum;
    sum = (LlrWidth + 2)'(signed'(code_ext));
    if (sub) begin
      sum = sum + (LlrWidth + 2)'(signed'(llr)) - (LlrWidth + 2)'(signed'(burst));
    end
    if (sum > signed'((LlrWidth + 2)'(LlrMax))) return 8'(LlrMax);
    if (sum < -signed'((LlrWidth + 2)'(LlrMax))) return 8'(-LlrMax);
    return sum;
  endfunction

  always_ff @(posedge clk) begin
    ro_out_tail <= (chunk_region == 2'd2);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state == StIdle || stop) begin
      soft_valid <= 1'b0;
    end else begin
      soft_valid <= ro_out_valid && job_export;
    end
  end

  always_ff @(posedge clk) begin
    soft_keep <= ro_flags;
    for (int j = 0; j < ChunkWidth; j++) begin
      soft_data[j] <= ro_out_tail ? '0 :
          soft_byte(ro_out_exp[j], ro_out_llr[j], ro_burst[j], reread);
    end
  end

  // The soft output outlives the walk until its last response, so it latches its pieces
  assign soft_halt  = sb.ro_stop || (readout && failed);
  assign soft_abort = sb.so_abort || (readout && abort_seen);

  wk_rr_soft u_soft (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         ((state == StIdle) && sb.ro_valid),
      .start         (walk_start && readout && job_export),
      .wraps         (wraps),
      .wrapped_addr  (job_soft_addr + AddrWidth'(head_len)),
      .wrapped_len   (wrapped_len),
      .unwrapped_addr(job_soft_addr),
      .unwrapped_len (unwrapped_len),
      .halt          (soft_halt),
      .abort         (soft_abort),
      .in_valid      (soft_valid),
      .in_keep       (soft_keep),
      .in_data       (soft_data),
      .in_flight     (2'(chunk_valid) + 2'(ro_out_valid) + 2'(soft_valid)),
      .room          (soft_room),
      .pending       (sb.so_pending),
      .handed        (soft_handed),
      .waiting       (sb.so_waiting),
      .error         (soft_error),
      .dma           (dma_soft)
  );

  assign sb.so_error = soft_error;
  assign sb.rb_error = readout && failed && (state != StIdle);

  // Status towards the scheduler and the soft-buffer manager
  logic llr_pending;
  logic rec_pending;
  logic rec_hold;

  // A request refused by an idle client waits too, because both of its AXI IDs are retired
  assign llr_pending = llr_rd.axi_pending
      || (llr_rd.req_valid && !llr_rd.req_ready && !llr_rd.busy);
  assign rec_pending = (sb.rd_pending || sb.rd_refused) && combine;
  assign rec_hold = combine && !rec_all_in && rec_avail < QueueCountWidth'(unsigned'(ChunkWidth));

  // Waits of the read-out's own clients, and their beats, which restart the job's window
  assign sb.rb_waiting = readout && reread && (state == StRun) && llr_pending;
  assign sb.ro_beat = dma_soft.axi_beat || (readout && reread && llr_rd.axi_beat);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load.done <= 1'b0;
      load.done_status <= StatusOk;
      load.done_phase <= PhaseLlrRead;
      load.done_discarded <= 1'b0;
      load.waiting <= 1'b0;
      load.waiting_phase <= PhaseLlrRead;
      sb.ro_done <= 1'b0;
    end else begin
      load.done <= (state == StDone) && !readout;
      load.done_status <= failed ? StatusDmaReadError : StatusOk;
      load.done_phase <= failed ? fail_phase : PhaseNone;
      load.done_discarded <= discarded;
      load.waiting <= !readout && (state == StRun || state == StCheck)
          && (llr_pending || rec_pending) && !llr_rd.axi_beat && !(combine && sb.rd_beat);
      load.waiting_phase <= (rec_pending && (rec_hold || !llr_pending)) ? PhaseRecordRead :
          PhaseLlrRead;
      sb.ro_done <= (state == StDone) && readout;
    end
  end

  assign load.busy = (state != StIdle) && !readout;
endmodule
