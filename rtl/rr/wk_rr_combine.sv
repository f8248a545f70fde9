// LLR source of the rate recovery unit, between the walk and the column store. The burst
// and, for a combining load, the stored record fill one byte queue each. Each chunk of the
// walk takes its burst bytes and one record byte per position, and the store gets their
// saturated sum two cycles later. In a read-out the walk's chunk goes straight to the store,
// and an export that combines takes its burst bytes again to subtract them.
module wk_rr_combine
  import wk_pkg::*;
#(
    parameter  int NumSiso         = 8,
    localparam int SegWidth        = (NumSiso > 1) ? $clog2(NumSiso) : 1,
    localparam int PosWidth        = $clog2(NcbMax + 1),
    localparam int FirstWidth      = 8,
    localparam int ChunkWidth      = 8,
    localparam int CountWidth      = $clog2(ChunkWidth + 1),
    localparam int QueueBytes      = 2 * BeatBytes,
    localparam int QueueCountWidth = $clog2(QueueBytes + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic stop,

    // Run and job
    input logic                run,
    input logic                readout,
    input logic                combine,
    input logic                start,
    input logic                burst_on,
    input logic [  EWidth-1:0] burst_len,
    input logic [PosWidth-1:0] ncb,

    // Burst stream
    input  logic                       burst_valid,
    output logic                       burst_ready,
    input  logic [   AxiDataWidth-1:0] burst_data,
    input  logic [ BeatCountWidth-1:0] burst_count,
    input  logic                       burst_error,
    output logic                       all_in,
    output logic [QueueCountWidth-1:0] queue_avail,

    // Record stream
    input  logic                       rec_valid,
    output logic                       rec_ready,
    input  logic [   AxiDataWidth-1:0] rec_data,
    input  logic [ BeatCountWidth-1:0] rec_beat_count,
    output logic                       rec_all_in,
    output logic [QueueCountWidth-1:0] rec_avail,

    // Chunk of the walk
    input logic                  chunk_valid,
    input logic [           1:0] chunk_region,
    input logic [CountWidth-1:0] chunk_rows,
    input logic [  SegWidth-1:0] chunk_seg,
    input logic [FirstWidth-1:0] chunk_first,
    input logic [           1:0] chunk_mod,
    input logic [ChunkWidth-1:0] chunk_flags,
    input logic                  chunk_buf,
    input logic                  chunk_group_last,
    input logic [           4:0] chunk_col_base,
    input logic [           3:0] chunk_tail_index,
    input logic [CountWidth-1:0] chunk_npos,

    // Burst LLRs of the read-out's chunk, one cycle after it
    output logic [ChunkWidth-1:0]               ro_flags,
    output logic [ChunkWidth-1:0][LlrWidth-1:0] ro_burst,

    // Chunk to the store
    output logic                                busy,
    output logic                                st_valid,
    output logic [           1:0]               st_region,
    output logic [CountWidth-1:0]               st_rows,
    output logic [  SegWidth-1:0]               st_seg,
    output logic [FirstWidth-1:0]               st_first,
    output logic [           1:0]               st_mod,
    output logic                                st_buf,
    output logic                                st_group_last,
    output logic [           4:0]               st_col_base,
    output logic [           3:0]               st_tail_index,
    output logic [ChunkWidth-1:0][LlrWidth-1:0] st_llr
);
  localparam logic [QueueCountWidth-1:0] QueueRoom = QueueCountWidth'(unsigned'(BeatBytes));

  // Burst byte queue
  logic [ChunkWidth-1:0][7:0] queue_bytes;
  logic [QueueCountWidth-1:0] queue_count;
  logic beat_take;
  logic beat_data;
  logic [XferLenWidth-1:0] beat_bytes;
  logic [XferLenWidth-1:0] bytes_left;
  logic [CountWidth-1:0] chunk_take;
  logic [ChunkWidth-1:0][CountWidth-1:0] chunk_prefix;

  // Record byte queue
  logic [ChunkWidth-1:0][7:0] rec_bytes;
  logic [ChunkWidth-1:0][CountWidth-1:0] rec_index;
  logic [QueueCountWidth-1:0] rec_count;
  logic [XferLenWidth-1:0] rec_beat_bytes;
  logic [XferLenWidth-1:0] rec_left;
  logic rec_take;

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
  logic [ChunkWidth-1:0] llr_flags;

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

  // Byte queue fed by the stream
  assign burst_ready = !run || (queue_count <= QueueRoom);
  assign beat_take = burst_valid && burst_ready;
  assign beat_data = beat_take && run && !burst_error;
  assign beat_bytes = beat_data ? XferLenWidth'(burst_count) : '0;
  assign all_in = (bytes_left == '0);

  always_comb begin
    chunk_take = '0;
    for (int j = 0; j < ChunkWidth; j++) begin
      chunk_prefix[j] = chunk_take;
      chunk_take = chunk_take + CountWidth'(chunk_flags[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bytes_left <= '0;
    end else if (start) begin
      bytes_left <= burst_on ? XferLenWidth'(burst_len) : '0;
    end else begin
      bytes_left <= bytes_left - beat_bytes;
    end
  end

  wk_rr_bytes #(
      .QueueBytes(QueueBytes)
  ) u_burst_bytes (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push      (beat_data),
      .push_data (burst_data),
      .push_count(burst_count),
      .pop       (chunk_valid && burst_on),
      .pop_count (chunk_take),
      .index     (chunk_prefix),
      .bytes     (queue_bytes),
      .count     (queue_count)
  );

  assign queue_avail = queue_count - ((chunk_valid && burst_on) ? QueueCountWidth'(chunk_take) :
      '0);

  // Record byte queue, every position of a chunk takes one record byte. The record stream
  // is held outside the walk of a combining load, so that a beat which comes in early waits
  // in the read instead of being taken and lost.
  logic rec_beat;

  assign rec_ready = run && combine && (rec_count <= QueueRoom);
  assign rec_beat = rec_valid && rec_ready;
  assign rec_beat_bytes = rec_beat ? XferLenWidth'(rec_beat_count) : '0;
  assign rec_all_in = (rec_left == '0);
  assign rec_take = chunk_valid && combine;
  assign rec_avail = rec_count - (rec_take ? QueueCountWidth'(chunk_npos) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rec_left <= '0;
    end else if (start) begin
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
      .clear     (clear),
      .push      (rec_beat),
      .push_data (rec_data),
      .push_count(rec_beat_count),
      .pop       (rec_take),
      .pop_count (chunk_npos),
      .index     (rec_index),
      .bytes     (rec_bytes),
      .count     (rec_count)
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
    llr_flags <= chunk_flags;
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

  assign ro_flags = llr_flags;
  assign ro_burst = llr_data;

  // Store inputs, straight from the walk in a read-out
  assign busy = llr_valid || mix_valid;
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
  assign st_llr = mix_data;
endmodule
