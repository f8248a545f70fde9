// Soft-output writer of the read-out. The walk hands us up to eight bytes a cycle with a
// mask of the positions that lie in the burst. We compact them into a byte queue and send
// them as two write requests in walk order, the wrapped piece and then the unwrapped piece,
// four eight-byte words to a beat. An error response, a stop of the read-out or an abort
// ends the output early, and we stay pending until the bursts already issued are answered.
module wk_rr_soft
  import wk_pkg::*;
#(
    localparam int ChunkWidth = 8,
    localparam int WordBytes  = 8,
    localparam int QueueBytes = 64
) (
    input logic clk,
    input logic rst_n,

    // Job, taken at start. Clear drops the error flag of the last output when a new
    // read-out is taken.
    input logic                    clear,
    input logic                    start,
    input logic                    wraps,
    input logic [   AddrWidth-1:0] wrapped_addr,
    input logic [XferLenWidth-1:0] wrapped_len,
    input logic [   AddrWidth-1:0] unwrapped_addr,
    input logic [XferLenWidth-1:0] unwrapped_len,

    // Early ends
    input logic halt,
    input logic abort,

    // Bytes of the walk, kept where the mask is set
    input  logic                       in_valid,
    input  logic [ChunkWidth-1:0]      in_keep,
    input  logic [ChunkWidth-1:0][7:0] in_data,
    input  logic [           1:0]      in_flight,
    output logic                       room,

    // Status
    output logic pending,
    output logic handed,
    output logic waiting,
    output logic error,

    wk_dma_wr_if.client dma
);
  localparam int PtrWidth = $clog2(QueueBytes);
  localparam int FillWidth = $clog2(QueueBytes + 1);
  localparam int CountWidth = $clog2(ChunkWidth + 1);
  localparam int BeatWords = AxiDataWidth / (8 * WordBytes);
  localparam int SlotWidth = $clog2(BeatWords + 1);

  typedef enum logic [2:0] {
    SoIdle,
    SoReq,
    SoData,
    SoWait,
    SoAbort
  } so_state_e;

  so_state_e state;

  // Pieces
  logic second_due;
  logic [AddrWidth-1:0] second_addr;
  logic [XferLenWidth-1:0] second_len;
  logic [XferLenWidth-1:0] piece_left;

  // Byte queue
  logic [7:0] queue[QueueBytes];
  logic [PtrWidth-1:0] wr_ptr;
  logic [PtrWidth-1:0] rd_ptr;
  logic [FillWidth-1:0] fill;
  logic [ChunkWidth-1:0][CountWidth-1:0] prefix;
  logic [CountWidth-1:0] push_count;
  logic [FillWidth-1:0] push_bytes;
  logic [FillWidth-1:0] pop_bytes;
  logic [FillWidth-1:0] word_bytes;
  logic pop;

  // Beat assembly
  logic [BeatWords-1:0][8*WordBytes-1:0] acc_words;
  logic [SlotWidth-1:0] acc_count;
  logic [BeatCountWidth-1:0] acc_bytes;
  logic acc_last;
  logic acc_complete;
  logic out_free;
  logic move;
  logic [SlotWidth-1:0] slot;
  logic [8*WordBytes-1:0] word;

  // Early ends
  logic errored;
  logic halted;
  logic stopping;
  logic taken;
  logic last_taken;

  // Compaction: a kept byte goes to the queue at the count of kept bytes below it
  always_comb begin
    push_count = '0;
    for (int j = 0; j < ChunkWidth; j++) begin
      prefix[j]  = push_count;
      push_count = push_count + CountWidth'(in_keep[j]);
    end
  end

  assign push_bytes = in_valid ? FillWidth'(push_count) : '0;

  // Room is judged before this cycle's pop, for the chunks still in flight behind the walk
  assign room = (fill + FillWidth'(ChunkWidth) * (FillWidth'(in_flight) + 1'b1))
      <= FillWidth'(QueueBytes);

  always_ff @(posedge clk) begin
    for (int i = 0; i < QueueBytes; i++) begin
      logic [PtrWidth-1:0] offset;
      offset = PtrWidth'(unsigned'(i)) - wr_ptr;
      for (int j = 0; j < ChunkWidth; j++) begin
        if (in_valid && in_keep[j] && PtrWidth'(prefix[j]) == offset) begin
          queue[i] <= in_data[j];
        end
      end
    end
  end

  // A word is eight bytes, or what is left of the piece
  assign word_bytes = (piece_left < XferLenWidth'(WordBytes)) ? FillWidth'(piece_left) :
      FillWidth'(WordBytes);
  assign stopping = errored || halted || halt || dma.error;
  assign pop = (state == SoData) && !stopping && (piece_left != '0) && (fill >= word_bytes)
      && (!acc_complete || move);
  assign pop_bytes = pop ? word_bytes : '0;

  always_comb begin
    for (int b = 0; b < WordBytes; b++) begin
      word[8*b+:8] = (FillWidth'(b) < word_bytes) ? queue[rd_ptr+PtrWidth'(unsigned'(b))] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      fill   <= '0;
    end else begin
      wr_ptr <= wr_ptr + PtrWidth'(push_bytes);
      rd_ptr <= rd_ptr + PtrWidth'(pop_bytes);
      fill   <= fill - pop_bytes + push_bytes;
    end
  end

  // Words to beats, the last beat of a piece short
  assign acc_complete = (acc_count == SlotWidth'(BeatWords)) || acc_last;
  assign out_free = !dma.dat_valid || dma.dat_ready;
  assign move = acc_complete && out_free && (state == SoData) && !stopping;
  assign slot = move ? '0 : acc_count;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      acc_count <= '0;
      acc_bytes <= '0;
      acc_last  <= 1'b0;
    end else if (pop) begin
      acc_count <= slot + 1'b1;
      acc_bytes <= (move ? '0 : acc_bytes) + BeatCountWidth'(word_bytes);
      acc_last  <= (piece_left == XferLenWidth'(word_bytes));
    end else if (move) begin
      acc_count <= '0;
      acc_bytes <= '0;
      acc_last  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      acc_words[slot[1:0]] <= word;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start || stopping || abort || state == SoAbort) begin
      dma.dat_valid <= 1'b0;
    end else if (move) begin
      dma.dat_valid <= 1'b1;
    end else if (dma.dat_ready) begin
      dma.dat_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      for (int w = 0; w < BeatWords; w++) begin
        dma.dat_data[8*WordBytes*w+:8*WordBytes] <= (SlotWidth'(w) < acc_count) ? acc_words[w] : '0;
      end
      dma.dat_count <= acc_bytes;
      dma.dat_last  <= acc_last;
    end
  end

  // Requests
  assign taken = dma.req_valid && dma.req_ready;
  assign last_taken = dma.dat_valid && dma.dat_ready && dma.dat_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SoIdle;
      dma.req_valid <= 1'b0;
      dma.stop <= 1'b0;
      dma.abort <= 1'b0;
      errored <= 1'b0;
      halted <= 1'b0;
      second_due <= 1'b0;
      piece_left <= '0;
    end else begin
      dma.abort <= 1'b0;
      if (pop) begin
        piece_left <= piece_left - XferLenWidth'(word_bytes);
      end
      if (halt && state != SoIdle) begin
        halted <= 1'b1;
      end
      if (dma.error && (state == SoData || state == SoWait)) begin
        errored <= 1'b1;
      end

      case (state)
        SoIdle: begin
          dma.stop <= 1'b0;
          if (clear) begin
            errored <= 1'b0;
            halted  <= 1'b0;
          end
          if (start) begin
            state <= SoReq;
            dma.req_valid <= 1'b1;
            errored <= 1'b0;
            halted <= 1'b0;
            second_due <= wraps;
            piece_left <= wraps ? wrapped_len : unwrapped_len;
          end
        end
        SoReq: begin
          // A request that the client has not taken is withdrawn by any early end
          if (taken) begin
            dma.req_valid <= 1'b0;
            state <= SoData;
          end else if (stopping) begin
            dma.req_valid <= 1'b0;
            state <= SoIdle;
          end
        end
        SoData: begin
          if (stopping) begin
            dma.stop <= 1'b1;
            state <= SoWait;
          end else if (last_taken) begin
            state <= SoWait;
          end
        end
        SoWait: begin
          if (stopping && !dma.done) begin
            dma.stop <= 1'b1;
          end
          if (dma.done) begin
            dma.stop <= 1'b0;
            if (dma.done_error) begin
              errored <= 1'b1;
            end
            if (second_due && !stopping && !dma.done_error) begin
              dma.req_valid <= 1'b1;
              second_due <= 1'b0;
              piece_left <= second_len;
              state <= SoReq;
            end else begin
              state <= SoIdle;
            end
          end
        end
        SoAbort: begin
          if (!dma.busy && !dma.abort) begin
            state <= SoIdle;
          end
        end
        default: state <= SoIdle;
      endcase

      // Abort: drop the open request, or withdraw one that was not taken
      if (abort && state != SoIdle && state != SoAbort) begin
        dma.req_valid <= 1'b0;
        dma.stop <= 1'b0;
        if (taken || state == SoData || state == SoWait) begin
          dma.abort <= 1'b1;
          state <= SoAbort;
        end else begin
          state <= SoIdle;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      dma.req_addr <= wraps ? wrapped_addr : unwrapped_addr;
      dma.req_len  <= wraps ? wrapped_len : unwrapped_len;
      second_addr  <= unwrapped_addr;
      second_len   <= unwrapped_len;
    end else if (state == SoWait && dma.done && second_due) begin
      dma.req_addr <= second_addr;
      dma.req_len  <= second_len;
    end
  end

  // Status
  assign pending = (state != SoIdle);
  assign handed = (state == SoIdle) || (state == SoWait && !second_due) || stopping;
  assign waiting = ((state == SoData || state == SoWait) && dma.axi_pending)
      || (dma.req_valid && !dma.req_ready && !dma.busy);
  assign error = errored;
endmodule
