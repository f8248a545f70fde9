// Output drain: reorder store to the output DMA stream, and the job result
//
// A decoded job waits in the filled slot until the drain slot is free. The
// drain reads the store one bank word per clock, segment by segment, packs the
// pieces into full 32-byte beats and ends the request with the remainder. Once
// the last beat is taken and the DMA reports done, the job moves to the result
// slot that the scheduler reads.
module wk_iter_drain
  import wk_pkg::*;
  import wk_iter_pkg::*;
#(
    parameter int NumSiso = 8,
    localparam int BeatBits = AxiDataWidth,
    localparam int LaneBits = KMax / NumSiso,
    localparam int LaneWords = LaneBits / BeatBits,
    localparam int LaneWidth = $clog2(NumSiso),
    localparam int WordWidth = (LaneWords > 1) ? $clog2(LaneWords) : 1,
    localparam int GuardWidth = $clog2(LaneWords + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic     handoff_valid,
    input out_job_t handoff_job,

    output logic                  fill_block,
    output logic [GuardWidth-1:0] fill_guard,

    output logic [LaneWidth-1:0] read_lane,
    output logic [WordWidth-1:0] read_word,
    input  logic [ BeatBits-1:0] read_data,

    input  logic                abort_pending,
    input  logic [CtxWidth-1:0] abort_ctx,
    output logic                abort_busy,

    wk_dma_wr_if.client out_wr,

    output logic                        result_valid,
    input  logic                        result_ready,
    output logic    [     CtxWidth-1:0] result_ctx,
    output status_e                     result_status,
    output logic    [              7:0] result_flags,
    output logic    [              7:0] result_detail,
    output logic    [HalfIterWidth-1:0] result_half_iters,
    output logic    [     CrcWidth-1:0] result_crc_rem,

    output logic                busy,
    output logic                waiting,
    output logic [CtxWidth-1:0] waiting_ctx
);
  localparam int CountWidth = BeatCountWidth;
  localparam int LaneBytesWidth = $clog2(LaneBits / 8 + 1);
  localparam int ByteShift = $clog2(NumSiso) + 3;
  localparam int CrcBytes = 3;

  localparam logic [LaneWidth-1:0] LastLane = LaneWidth'(NumSiso - 1);
  localparam logic [LaneWidth-1:0] LaneBeforeLast = LaneWidth'(NumSiso - 2);
  localparam logic [LaneBytesWidth-1:0] LaneBeatBytes = LaneBytesWidth'(BeatBytes);
  localparam logic [LaneBytesWidth-1:0] LaneCrcBytes = LaneBytesWidth'(CrcBytes);
  localparam logic [CountWidth:0] MergedBeat = (CountWidth + 1)'(BeatBytes);
  localparam logic [XferLenWidth-1:0] LenCrcBytes = XferLenWidth'(CrcBytes);

  typedef logic [BeatBytes-1:0][7:0] beat_t;

  // Slots
  logic filled_valid;
  out_job_t filled_job;
  logic drain_valid;
  out_job_t drain_job;

  // Request and completion of the drain job
  logic req_sent;
  logic done_seen;
  logic done_error;
  logic data_done;

  // Store reader
  logic read_active;
  logic [LaneBytesWidth-1:0] read_left;
  logic [LaneBytesWidth-1:0] lane_bytes;
  logic read_fire;
  logic read_lane_end;
  logic read_final;
  logic [CountWidth-1:0] read_count;
  beat_t read_masked;

  // Piece between reader and packer
  logic chunk_valid;
  beat_t chunk_data;
  logic [CountWidth-1:0] chunk_count;
  logic chunk_last;
  logic chunk_ready;

  // Packer
  beat_t acc_data;
  logic [CountWidth-1:0] acc_count;
  logic flush_pending;
  logic [2*BeatBits-1:0] merged;
  logic [CountWidth:0] merged_count;
  logic pack_take;
  logic pack_flush;

  // Beat register
  logic out_valid;
  beat_t out_data;
  logic [CountWidth-1:0] out_count;
  logic out_last;
  logic dat_fire;

  // Abort matches
  logic filled_hit;
  logic drain_hit;
  logic result_hit;
  logic drain_clear;
  logic filled_move;
  logic drain_retire;
  logic crc_pass;

  assign filled_hit = abort_pending && filled_valid && (filled_job.ctx == abort_ctx);
  assign drain_hit = abort_pending && drain_valid && (drain_job.ctx == abort_ctx);
  assign result_hit = abort_pending && result_valid && (result_ctx == abort_ctx);
  assign abort_busy = filled_hit || drain_hit || result_hit;

  // An aborted request that the client has not taken is withdrawn with the job
  assign drain_clear = drain_hit && !(out_wr.req_valid && out_wr.req_ready);
  assign filled_move = filled_valid && !drain_valid && !filled_hit;
  assign drain_retire = drain_valid && data_done && done_seen && !result_valid && !drain_hit;

  assign busy = filled_valid || drain_valid || result_valid;

  // Only the drain job is timed, so a job behind it does not count while it drains. A request
  // refused by an idle client counts, since the client then has both AXI IDs retired.
  assign waiting = drain_valid && ((req_sent && !done_seen && out_wr.axi_pending
      && !out_wr.axi_beat) || (out_wr.req_valid && !out_wr.req_ready && !out_wr.busy));
  assign waiting_ctx = drain_job.ctx;

  // Fill guard for the next output pass
  assign fill_block = filled_valid;
  always_comb begin
    if (!drain_valid || !read_active) begin
      fill_guard = GuardWidth'(LaneWords);
    end else if (read_lane == LastLane) begin
      fill_guard = GuardWidth'(read_word);
    end else begin
      fill_guard = '0;
    end
  end

  // Filled and drain slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_valid <= 1'b0;
      drain_valid <= 1'b0;
      req_sent <= 1'b0;
      done_seen <= 1'b0;
      done_error <= 1'b0;
      data_done <= 1'b0;
      out_wr.req_valid <= 1'b0;
      out_wr.abort <= 1'b0;
    end else begin
      out_wr.abort <= 1'b0;

      if (handoff_valid) begin
        filled_valid <= 1'b1;
        filled_job   <= handoff_job;
      end else if (filled_hit) begin
        filled_valid <= 1'b0;
      end else if (filled_move) begin
        filled_valid <= 1'b0;
      end

      if (filled_move) begin
        drain_valid <= 1'b1;
        drain_job <= filled_job;
        out_wr.req_valid <= 1'b1;
        req_sent <= 1'b0;
        done_seen <= 1'b0;
        done_error <= 1'b0;
        data_done <= 1'b0;
      end else if (drain_clear) begin
        drain_valid <= 1'b0;
        out_wr.req_valid <= 1'b0;
        out_wr.abort <= req_sent && !done_seen;
      end else if (drain_retire) begin
        drain_valid <= 1'b0;
      end else if (drain_valid) begin
        if (out_wr.req_valid && out_wr.req_ready) begin
          out_wr.req_valid <= 1'b0;
          req_sent <= 1'b1;
        end
        if (req_sent && out_wr.done) begin
          done_seen  <= 1'b1;
          done_error <= out_wr.done_error;
        end
        if (dat_fire && out_last) begin
          data_done <= 1'b1;
        end
      end
    end
  end

  assign out_wr.req_addr = drain_job.out_addr;
  assign out_wr.req_len = XferLenWidth'(drain_job.k >> 3) - LenCrcBytes;

  // Store reader
  assign read_fire = drain_valid && read_active && chunk_ready;
  assign read_lane_end = (read_left <= LaneBeatBytes);
  assign read_final = read_lane_end && (read_lane == LastLane);
  assign read_count = read_lane_end ? CountWidth'(read_left) : CountWidth'(BeatBytes);

  always_comb begin
    read_masked = beat_t'(read_data);
    for (int i = 0; i < BeatBytes; i++) begin
      if (i >= int'(read_count)) begin
        read_masked[i] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_lane   <= '0;
      read_word   <= '0;
      read_left   <= '0;
      lane_bytes  <= '0;
    end else if (filled_move) begin
      read_active <= 1'b1;
      read_lane   <= '0;
      read_word   <= '0;
      read_left   <= LaneBytesWidth'(filled_job.k >> ByteShift);
      lane_bytes  <= LaneBytesWidth'(filled_job.k >> ByteShift);
    end else if (drain_clear) begin
      read_active <= 1'b0;
    end else if (read_fire) begin
      if (read_final) begin
        read_active <= 1'b0;
      end else if (read_lane_end) begin
        read_lane <= read_lane + 1'b1;
        read_word <= '0;
        // The last lane ends with the CRC, which is not written out
        if (read_lane == LaneBeforeLast) begin
          read_left <= lane_bytes - LaneCrcBytes;
        end else begin
          read_left <= lane_bytes;
        end
      end else begin
        read_word <= read_word + 1'b1;
        read_left <= read_left - LaneBeatBytes;
      end
    end
  end

  // Piece register
  assign chunk_ready = !chunk_valid || pack_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
    end else if (drain_clear || filled_move) begin
      chunk_valid <= 1'b0;
    end else if (read_fire) begin
      chunk_valid <= 1'b1;
    end else if (pack_take) begin
      chunk_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      chunk_data  <= read_masked;
      chunk_count <= read_count;
      chunk_last  <= read_final;
    end
  end

  // Packer
  assign dat_fire = out_wr.dat_valid && out_wr.dat_ready;
  assign pack_take = chunk_valid && !flush_pending && (!out_valid || dat_fire);
  assign pack_flush = flush_pending && (!out_valid || dat_fire);
  assign merged = {{BeatBytes{8'h00}}, acc_data}
      | ({{BeatBytes{8'h00}}, chunk_data} << (8 * acc_count));
  assign merged_count = {1'b0, acc_count} + {1'b0, chunk_count};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      acc_count <= '0;
      flush_pending <= 1'b0;
    end else if (drain_clear || filled_move) begin
      out_valid <= 1'b0;
      acc_count <= '0;
      flush_pending <= 1'b0;
    end else if (pack_take) begin
      if (merged_count >= MergedBeat) begin
        out_valid <= 1'b1;
        acc_count <= CountWidth'(merged_count - MergedBeat);
        flush_pending <= chunk_last && (merged_count != MergedBeat);
      end else if (chunk_last) begin
        out_valid <= 1'b1;
        acc_count <= '0;
      end else begin
        out_valid <= out_valid && !dat_fire;
        acc_count <= CountWidth'(merged_count);
      end
    end else if (pack_flush) begin
      out_valid <= 1'b1;
      acc_count <= '0;
      flush_pending <= 1'b0;
    end else if (dat_fire) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (filled_move) begin
      acc_data <= '0;
    end else if (pack_take) begin
      if (merged_count >= MergedBeat) begin
        out_data  <= beat_t'(merged[BeatBits-1:0]);
        out_count <= CountWidth'(BeatBytes);
        out_last  <= chunk_last && (merged_count == MergedBeat);
        acc_data  <= beat_t'(merged[2*BeatBits-1:BeatBits]);
      end else if (chunk_last) begin
        out_data  <= beat_t'(merged[BeatBits-1:0]);
        out_count <= CountWidth'(merged_count);
        out_last  <= 1'b1;
        acc_data  <= '0;
      end else begin
        acc_data <= beat_t'(merged[BeatBits-1:0]);
      end
    end else if (pack_flush) begin
      out_data  <= acc_data;
      out_count <= acc_count;
      out_last  <= 1'b1;
      acc_data  <= '0;
    end
  end

  assign out_wr.dat_valid = out_valid && req_sent && drain_valid;
  assign out_wr.dat_data = BeatBits'(out_data);
  assign out_wr.dat_count = out_count;
  assign out_wr.dat_last = out_last;

  // The drain streams to the end of its request after an error, and the DMA drops the rest
  assign out_wr.stop = 1'b0;

  // Result slot
  assign crc_pass = (drain_job.crc_rem == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else if (drain_retire) begin
      result_valid <= 1'b1;
    end else if (result_hit || result_ready) begin
      result_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_retire) begin
      result_ctx <= drain_job.ctx;
      result_half_iters <= drain_job.half_iters;
      result_crc_rem <= drain_job.crc_rem;
      result_flags <= '0;
      result_flags[FlagCrcPass] <= crc_pass;
      result_flags[FlagIlConflict] <= drain_job.conflict;
      if (done_error) begin
        result_status <= StatusDmaWriteError;
        result_detail <= PhaseOutputWrite;
      end else begin
        result_status <= crc_pass ? StatusOk : StatusCrcFail;
        result_detail <= PhaseNone;
      end
    end
  end
endmodule
