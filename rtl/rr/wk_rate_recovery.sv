// Rate recovery: loads one job's burst into a channel LLR buffer. We walk the whole
// circular buffer from position 0 in column order and fetch the burst as its wrapped
// piece and then its unwrapped piece, so the byte stream arrives in walk order and
// positions outside the burst get LLR 0. The walk cuts chunks of up to eight positions,
// a byte queue supplies their LLRs, and the column store turns them into whole words.
module wk_rate_recovery
  import wk_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n,

    wk_load_if.unit     load,
    wk_dma_rd_if.client llr_rd,
    wk_llr_wr_if.unit   llr_wr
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
  localparam int QueuePtrWidth = $clog2(QueueBytes);
  localparam int QueueCountWidth = $clog2(QueueBytes + 1);
  localparam int SegSizeWidth = KWidth - SegLog;

  typedef enum logic [2:0] {
    StIdle,
    StSizes,
    StOffset,
    StPieces,
    StLaunch,
    StRun,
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

  // Derived sizes
  logic [RowWidth-1:0] rows;
  logic [RowWidth-1:0] seg_elems;
  logic [1:0] group_log;
  logic [PosWidth-1:0] ncb;
  logic [PosWidth-1:0] quarter;
  logic [PosWidth-1:0] k0;
  logic [PosWidth:0] burst_end;
  logic wraps;
  logic signed [DistWidth-1:0] wrap_end;
  logic signed [DistWidth-1:0] unwrap_end;
  logic [AddrWidth-1:0] wrapped_addr;
  logic [XferLenWidth-1:0] wrapped_len;
  logic [XferLenWidth-1:0] unwrapped_len;
  logic [SegSizeWidth-1:0] seg_len;

  // Control
  logic walk_start;
  logic stop;
  logic failed;
  logic abort_seen;
  logic abort_pending;
  logic [XferLenWidth-1:0] bytes_left;
  logic all_in;

  // Byte queue
  logic [7:0] queue[QueueBytes];
  logic [QueuePtrWidth-1:0] queue_wr;
  logic [QueuePtrWidth-1:0] queue_rd;
  logic [QueueCountWidth-1:0] queue_count;
  logic beat_take;
  logic beat_data;
  logic [QueueCountWidth-1:0] beat_bytes;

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

  logic [1:0] buf_claimed;
  logic drain_done;
  logic drain_done_buf;
  logic store_idle;

  function automatic logic [LlrWidth-1:0] saturate(input logic [7:0] value);
    if ($signed(value) > $signed(8'(LlrMax))) return LlrWidth'(LlrMax);
    if ($signed(value) < -$signed(8'(LlrMax))) return LlrWidth'(-LlrMax);
    return value[LlrWidth-1:0];
  endfunction

  // Job set-up, one step per cycle
  assign seg_len = SegSizeWidth'(job_k >> SegLog);
  assign load.start_ready = (state == StIdle);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      job_buf <= 1'b0;
      failed <= 1'b0;
      abort_seen <= 1'b0;
    end else begin
      case (state)
        StIdle: begin
          failed <= 1'b0;
          abort_seen <= 1'b0;
          if (load.start_valid) begin
            state   <= StSizes;
            job_buf <= load.buf_sel;
          end
        end
        StSizes:  state <= StOffset;
        StOffset: state <= StPieces;
        StPieces: state <= StLaunch;
        StLaunch: state <= abort_seen ? StDrainDma : StRun;
        StRun: begin
          if (stop) begin
            state <= StDrainDma;
          end else if (!walk_active && !chunk_valid && !llr_valid && store_idle && all_in
                       && req_state == ReqComplete) begin
            state <= StDone;
          end
        end
        StDrainDma: begin
          if (!abort_pending && req_state == ReqComplete && !llr_rd.busy) begin
            state <= StDone;
          end
        end
        StDone:   state <= StIdle;
        default:  state <= StIdle;
      endcase
      if (state != StIdle && state != StDone && load.abort) begin
        abort_seen <= 1'b1;
      end
      if (llr_rd.dat_valid && llr_rd.dat_ready && llr_rd.dat_error && !abort_seen) begin
        failed <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == StIdle && load.start_valid) begin
      job_k <= load.job.k;
      job_e <= load.job.e;
      job_rv <= load.job.rv;
      job_in_addr <= load.job.in_addr;
    end
    if (state == StSizes) begin
      rows <= RowWidth'(job_k >> 5);
      ncb <= PosWidth'(job_k) + {job_k, 1'b0} + PosWidth'(unsigned'(NumTail));
      quarter <= PosWidth'(job_k >> 1) + PosWidth'(job_k >> 2) + PosWidth'(unsigned'(NumTail / 4));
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
    end
  end

  // Pieces of the burst, valid from StLaunch on
  assign wraps = (burst_end > (PosWidth + 1)'(ncb));
  assign wrap_end = signed'(wraps ? burst_end - (PosWidth + 1)'(ncb) : '0);
  assign unwrap_end = wraps ? signed'(DistWidth'(ncb)) : signed'(burst_end);
  assign wrapped_len = XferLenWidth'(burst_end - (PosWidth + 1)'(ncb));
  assign wrapped_addr = job_in_addr + AddrWidth'(ncb - k0);
  assign unwrapped_len = wraps ? XferLenWidth'(ncb - k0) : XferLenWidth'(job_e);
  assign walk_start = (state == StLaunch) && !abort_seen;

  // Abort and error stop the walk at once
  assign stop = (state == StRun) && (failed || abort_seen);

  // Burst requests: the wrapped piece first because it holds the lowest positions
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
          if (walk_start) begin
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
          if (state == StDone) begin
            req_state <= ReqNone;
          end
        end
        default: req_state <= ReqNone;
      endcase
      if (load.abort && state != StIdle && state != StDone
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
  assign beat_bytes = beat_data ? QueueCountWidth'(llr_rd.dat_count) : '0;
  assign all_in = (bytes_left == '0);

  always_comb begin
    chunk_take = '0;
    for (int j = 0; j < ChunkWidth; j++) begin
      chunk_prefix[j] = chunk_take;
      chunk_take = chunk_take + CountWidth'(chunk_flags[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state == StIdle) begin
      queue_wr <= '0;
      queue_rd <= '0;
      queue_count <= '0;
      bytes_left <= '0;
    end else begin
      if (walk_start) begin
        bytes_left <= XferLenWidth'(job_e);
      end else begin
        bytes_left <= bytes_left - XferLenWidth'(beat_bytes);
      end
      queue_wr <= queue_wr + QueuePtrWidth'(beat_bytes);
      if (chunk_valid) begin
        queue_rd <= queue_rd + QueuePtrWidth'(chunk_take);
      end
      queue_count <= queue_count + beat_bytes - (chunk_valid ? QueueCountWidth'(chunk_take) : '0);
    end
  end

  // Each queue byte takes the beat byte at its distance from the write pointer
  logic [QueueBytes-1:0][QueuePtrWidth-1:0] queue_offset;
  always_comb begin
    for (int i = 0; i < QueueBytes; i++) begin
      queue_offset[i] = QueuePtrWidth'(unsigned'(i)) - queue_wr;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QueueBytes; i++) begin
      if (beat_data && QueueCountWidth'(queue_offset[i]) < QueueCountWidth'(llr_rd.dat_count)) begin
        queue[i] <= llr_rd.dat_data[8*queue_offset[i][QueuePtrWidth-2:0]+:8];
      end
    end
  end

  // A store half is claimed from the last chunk of its group until it is drained. The
  // claim is taken at the walk, not when the banks are written, because a group can be
  // as short as one chunk and the walk would otherwise run into a half still in flight.
  always_ff @(posedge clk) begin
    if (!rst_n || state == StIdle || stop) begin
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

  // Walk stalls for bytes of the burst and for a free store half
  assign queue_avail = queue_count - (chunk_valid ? QueueCountWidth'(chunk_take) : '0);
  assign walk_hold = (state != StRun) ||
      (walk_need_bytes && !all_in && queue_avail < QueueCountWidth'(unsigned'(ChunkWidth))) ||
      (!walk_in_tail && buf_claimed[walk_fill_buf]);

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

  // Channel LLRs of the chunk. The combining path with the stored record joins here.
  always_ff @(posedge clk) begin
    if (!rst_n || stop) begin
      llr_valid <= 1'b0;
    end else begin
      llr_valid <= chunk_valid;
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
      llr_data[j] <= chunk_flags[j] ? saturate(queue[queue_rd+QueuePtrWidth'(chunk_prefix[j])]) :
          '0;
    end
  end

  wk_rr_store #(
      .NumSiso(NumSiso)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .stop            (stop),
      .seg_elems       (seg_elems),
      .group_log       (group_log),
      .buf_sel         (job_buf),
      .chunk_valid     (llr_valid),
      .chunk_region    (llr_region),
      .chunk_rows      (llr_rows),
      .chunk_seg       (llr_seg),
      .chunk_first     (llr_first),
      .chunk_mod       (llr_mod),
      .chunk_buf       (llr_buf),
      .chunk_group_last(llr_group_last),
      .chunk_col_base  (llr_col_base),
      .chunk_tail_index(llr_tail_index),
      .chunk_llr       (llr_data),
      .drain_done      (drain_done),
      .drain_done_buf  (drain_done_buf),
      .idle            (store_idle),
      .llr_wr          (llr_wr)
  );

  // Status towards the scheduler
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load.done <= 1'b0;
      load.done_status <= StatusOk;
      load.waiting <= 1'b0;
    end else begin
      load.done <= (state == StDone);
      load.done_status <= failed ? StatusDmaReadError : StatusOk;
      load.waiting <= (state == StRun) && llr_rd.axi_pending && !llr_rd.axi_beat;
    end
  end

  // No stored record is combined yet, so nothing is ever discarded here
  assign load.done_discarded = 1'b0;
  assign load.done_phase = PhaseLlrRead;
  assign load.waiting_phase = PhaseLlrRead;
  assign load.busy = (state != StIdle);
endmodule
