// Rate recovery: loads one job's burst into a channel LLR buffer. We walk the whole
// circular buffer from position 0 in column order and fetch the burst as its wrapped piece
// and then its unwrapped piece, so the bytes arrive in walk order, positions outside the
// burst get LLR 0, and a combining load adds the stored record, which streams in beside the
// burst in the same order. The walk cuts chunks of up to eight positions, byte queues
// supply their LLRs, and the column store turns them into whole words. A write-back
// read-out runs the store backwards and takes the unit ahead of a load not yet started.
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
    wk_sb_if.rr         sb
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

  // Record byte queue
  logic [ChunkWidth-1:0][7:0] rec_bytes;
  logic [ChunkWidth-1:0][CountWidth-1:0] rec_index;
  logic [QueueCountWidth-1:0] rec_count;
  logic [QueueCountWidth-1:0] rec_avail;
  logic [XferLenWidth-1:0] rec_beat_bytes;
  logic [XferLenWidth-1:0] rec_left;
  logic rec_all_in;
  logic rec_take;
  logic [CountWidth-1:0] chunk_npos;

  // Read-out
  logic ro_out_valid;
  logic [ChunkWidth-1:0][LlrWidth-1:0] ro_out_llr;
  logic [CountWidth-1:0] ro_out_count;
  logic ro_flush;
  logic ro_room;
  logic ro_empty;
  logic [1:0] half_full;
  logic abort_req;

  // Control
  logic walk_start;
  logic stop;
  logic failed;
  logic abort_seen;
  logic abort_pending;
  logic [XferLenWidth-1:0] bytes_left;
  logic all_in;

  // Byte queue
  logic [ChunkWidth-1:0][7:0] queue_bytes;
  logic [QueueCountWidth-1:0] queue_count;
  logic beat_take;
  logic beat_data;
  logic [XferLenWidth-1:0] beat_bytes;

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
  logic [CountWidth-1:0] chunk_take;
  logic [ChunkWidth-1:0][CountWidth-1:0] chunk_prefix;
  logic [QueueCountWidth-1:0] queue_avail;

  // LLR stage
  logic llr_valid;
  logic [1:0] llr_region;
  logic [CountWidth-1:0] llr_rows;
  logic [SegWidth-1:0] llr_seg;
  logic [FirstWidth-1:0] llr_first;
  logic [1:0] llr_mod;
  logic llr_buf;
  logic llr_group_last;
  logic [4:0] llr_col_base;
  logic [3:0] llr_tail_index;
  logic [ChunkWidth-1:0][LlrWidth-1:0] llr_data;
  logic [ChunkWidth-1:0][LlrWidth-1:0] llr_stored;

  // Combining stage
  logic mix_valid;
  logic [1:0] mix_region;
  logic [CountWidth-1:0] mix_rows;
  logic [SegWidth-1:0] mix_seg;
  logic [FirstWidth-1:0] mix_first;
  logic [1:0] mix_mod;
  logic mix_buf;
  logic mix_group_last;
  logic [4:0] mix_col_base;
  logic [3:0] mix_tail_index;
  logic [ChunkWidth-1:0][LlrWidth-1:0] mix_data;

  // Store inputs, straight from the walk in a read-out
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

  logic [1:0] buf_claimed;
  logic drain_done;
  logic drain_done_buf;
  logic store_idle;

  function automatic logic [LlrWidth-1:0] saturate(input logic [7:0] value);
    if ($signed(value) > $signed(8'(LlrMax))) return LlrWidth'(LlrMax);
    if ($signed(value) < -$signed(8'(LlrMax))) return LlrWidth'(-LlrMax);
    return value[LlrWidth-1:0];
  endfunction

  function automatic logic [LlrWidth-1:0] add_saturate(input logic [LlrWidth-1:0] a,
                                                       input logic [LlrWidth-1:0] b);
    logic signed [LlrWidth:0] sum;
    sum = (LlrWidth + 1)'(signed'(a)) + (LlrWidth + 1)'(signed'(b));
    if (sum > signed'((LlrWidth + 1)'(LlrMax))) return LlrWidth'(LlrMax);
    if (sum < -signed'((LlrWidth + 1)'(LlrMax))) return LlrWidth'(-LlrMax);
    return sum[LlrWidth-1:0];
  endfunction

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
          end else if (load.start_valid) begin
            state   <= StSizes;
            job_buf <= load.buf_sel;
            readout <= 1'b0;
            combine <= load.job.combine;
          end
        end
        StSizes:  state <= StOffset;
        StOffset: state <= StPieces;
        StPieces: state <= StLaunch;
        StLaunch: state <= abort_seen ? StDrainDma : StRun;
        StRun: begin
          if (stop) begin
            state <= StDrainDma;
          end else if (!walk_active && !chunk_valid && !llr_valid && !mix_valid && store_idle
                       && all_in && req_state == ReqComplete) begin
            if (readout) begin
              if (ro_empty && !ro_out_valid) begin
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
      job_e <= '0;
      job_rv <= '0;
      job_in_addr <= '0;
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
    if (state == StOffset) begin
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

  // Abort and error stop the walk at once
  assign stop = (state == StRun) && (failed || abort_seen);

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
  assign abort_req = (readout ? 1'b0 : load.abort) || (sb.rd_done && sb.rd_error && combine);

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
          if (walk_start && !readout) begin
            llr_rd.req_valid <= 1'b1;
            req_state <= wraps ? ReqWrapped : ReqUnwrapped;
          end else if (state == StLaunch) begin
            req_state <= ReqComplete;
          end
        end
        ReqWrapped, ReqUnwrapped: begin
          if (llr_rd.req_ready) begin
            llr_rd.req_valid <= 1'b0;
            req_state <= (req_state == ReqWrapped) ? ReqWrappedData : ReqUnwrappedData;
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

  // Byte queue fed by the stream
  localparam logic [QueueCountWidth-1:0] QueueRoom = QueueCountWidth'(unsigned'(BeatBytes));

  assign llr_rd.dat_ready = (state != StRun) || (queue_count <= QueueRoom);
  assign beat_take = llr_rd.dat_valid && llr_rd.dat_ready;
  assign beat_data = beat_take && (state == StRun) && !llr_rd.dat_error;
  assign beat_bytes = beat_data ? XferLenWidth'(llr_rd.dat_count) : '0;
  assign all_in = (bytes_left == '0);

  always_comb begin
    chunk_take = '0;
    for (int j = 0; j < ChunkWidth; j++) begin
      chunk_prefix[j] = chunk_take;
      chunk_take = chunk_take + CountWidth'(chunk_flags[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state == StIdle || restart) begin
      bytes_left <= '0;
    end else if (walk_start) begin
      bytes_left <= XferLenWidth'(job_e);
    end else begin
      bytes_left <= bytes_left - beat_bytes;
    end
  end

  wk_rr_bytes #(
      .QueueBytes(QueueBytes)
  ) u_burst_bytes (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (state == StIdle || restart),
      .push      (beat_data),
      .push_data (llr_rd.dat_data),
      .push_count(llr_rd.dat_count),
      .pop       (chunk_valid),
      .pop_count (chunk_take),
      .index     (chunk_prefix),
      .bytes     (queue_bytes),
      .count     (queue_count)
  );

  // Record byte queue, every position of a chunk takes one record byte. The record stream
  // is held outside the walk of a combining load, so that a beat which comes in early waits
  // in the read instead of being taken and lost.
  logic rec_beat;

  assign sb.rd_ready = (state == StRun) && combine && (rec_count <= QueueRoom);
  assign rec_beat = sb.rd_valid && sb.rd_ready;
  assign rec_beat_bytes = rec_beat ? XferLenWidth'(sb.rd_count) : '0;
  assign rec_all_in = (rec_left == '0);
  assign chunk_npos = (chunk_region == 2'd1) ? CountWidth'({chunk_rows, 1'b0}) : chunk_rows;
  assign rec_take = chunk_valid && combine;
  assign rec_avail = rec_count - (rec_take ? QueueCountWidth'(chunk_npos) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || state == StIdle || restart) begin
      rec_left <= '0;
    end else if (walk_start) begin
      rec_left <= combine ? XferLenWidth'(ncb) : '0;
    end else begin
      rec_left <= rec_left - rec_beat_bytes;
    end
  end

  always_comb begin
    for (int j = 0; j < ChunkWidth; j++) begin
      rec_index[j] = CountWidth'(unsigned'(j));
    end
  end

  wk_rr_bytes #(
      .QueueBytes(QueueBytes)
  ) u_record_bytes (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (state == StIdle || restart),
      .push      (rec_beat),
      .push_data (sb.rd_data),
      .push_count(sb.rd_count),
      .pop       (rec_take),
      .pop_count (chunk_npos),
      .index     (rec_index),
      .bytes     (rec_bytes),
      .count     (rec_count)
  );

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
  assign queue_avail = queue_count - (chunk_valid ? QueueCountWidth'(chunk_take) : '0);
  assign walk_hold = (state != StRun) || (readout ?
      ((!walk_in_tail && !half_full[walk_fill_buf]) || !ro_room) :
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

  // Burst and record LLRs of the chunk
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      llr_valid <= 1'b0;
      mix_valid <= 1'b0;
    end else begin
      llr_valid <= chunk_valid && !readout;
      mix_valid <= llr_valid;
    end
  end

  always_ff @(posedge clk) begin
    llr_region <= chunk_region;
    llr_rows <= chunk_rows;
    llr_seg <= chunk_seg;
    llr_first <= chunk_first;
    llr_mod <= chunk_mod;
    llr_buf <= chunk_buf;
    llr_group_last <= chunk_group_last;
    llr_col_base <= chunk_col_base;
    llr_tail_index <= chunk_tail_index;
    for (int j = 0; j < ChunkWidth; j++) begin
      llr_data[j] <= chunk_flags[j] ? saturate(queue_bytes[j]) : '0;
      llr_stored[j] <= (rec_take && CountWidth'(unsigned'(j)) < chunk_npos) ? saturate(
          rec_bytes[j]
      ) : '0;
    end
  end

  // Saturating sum, a position in only one of the two takes that one
  always_ff @(posedge clk) begin
    mix_region <= llr_region;
    mix_rows <= llr_rows;
    mix_seg <= llr_seg;
    mix_first <= llr_first;
    mix_mod <= llr_mod;
    mix_buf <= llr_buf;
    mix_group_last <= llr_group_last;
    mix_col_base <= llr_col_base;
    mix_tail_index <= llr_tail_index;
    for (int j = 0; j < ChunkWidth; j++) begin
      mix_data[j] <= add_saturate(llr_data[j], llr_stored[j]);
    end
  end

  assign st_valid = readout ? chunk_valid : mix_valid;
  assign st_region = readout ? chunk_region : mix_region;
  assign st_rows = readout ? chunk_rows : mix_rows;
  assign st_seg = readout ? chunk_seg : mix_seg;
  assign st_first = readout ? chunk_first : mix_first;
  assign st_mod = readout ? chunk_mod : mix_mod;
  assign st_buf = readout ? chunk_buf : mix_buf;
  assign st_group_last = readout ? chunk_group_last : mix_group_last;
  assign st_col_base = readout ? chunk_col_base : mix_col_base;
  assign st_tail_index = readout ? chunk_tail_index : mix_tail_index;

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
      .chunk_llr       (mix_data),
      .drain_done      (drain_done),
      .drain_done_buf  (drain_done_buf),
      .idle            (store_idle),
      .half_full       (half_full),
      .out_valid       (ro_out_valid),
      .out_llr         (ro_out_llr),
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
      .in_valid (ro_out_valid),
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

  // Status towards the scheduler and the soft-buffer manager
  logic llr_pending;
  logic rec_pending;
  logic rec_hold;

  // A request refused by an idle client waits too, because both of its AXI IDs are retired
  assign llr_pending = llr_rd.axi_pending
      || (llr_rd.req_valid && !llr_rd.req_ready && !llr_rd.busy);
  assign rec_pending = (sb.rd_pending || sb.rd_refused) && combine;
  assign rec_hold = combine && !rec_all_in && rec_avail < QueueCountWidth'(unsigned'(ChunkWidth));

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
