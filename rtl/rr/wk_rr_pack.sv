// Read-out byte packer: chunks of up to eight positions in, words of eight bytes out
module wk_rr_pack
  import wk_pkg::*;
#(
    localparam int ChunkWidth = 8,
    localparam int CountWidth = $clog2(ChunkWidth + 1),
    localparam int WordBytes  = 8,
    localparam int QueueBytes = 64
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Chunk of the read-out, positions in order
    input logic                                in_valid,
    input logic [CountWidth-1:0]               in_count,
    input logic [ChunkWidth-1:0][LlrWidth-1:0] in_llr,
    input logic                                flush,

    // Room for the chunks in flight behind the walk
    input  logic [1:0] in_flight,
    output logic       room,
    output logic       empty,

    output logic                   out_valid,
    input  logic                   out_ready,
    output logic [WordBytes*8-1:0] out_data,
    output logic [            3:0] out_count,
    output logic                   out_last
);
  localparam int PtrWidth = $clog2(QueueBytes);
  localparam int FillWidth = $clog2(QueueBytes + 1);

  logic [7:0] queue[QueueBytes];
  logic [PtrWidth-1:0] wr_ptr;
  logic [PtrWidth-1:0] rd_ptr;
  logic [FillWidth-1:0] fill;
  logic [FillWidth-1:0] kept;
  logic [FillWidth-1:0] pop_bytes;
  logic [FillWidth-1:0] push_bytes;
  logic pop;
  logic take_last;

  // A word leaves when eight bytes are there, or the rest at the end of the walk
  assign take_last = flush && (fill != '0) && (fill <= FillWidth'(WordBytes));
  assign pop = (!out_valid || out_ready) && ((fill >= FillWidth'(WordBytes)) || take_last);
  assign pop_bytes = pop ? (take_last ? fill : FillWidth'(WordBytes)) : '0;
  assign push_bytes = in_valid ? FillWidth'(in_count) : '0;
  assign kept = fill - pop_bytes;
  // Room is judged before this cycle's pop, which keeps the packer's output handshake
  // off the walk's stall path
  assign room = (fill + FillWidth'(ChunkWidth) * (FillWidth'(in_flight) + 1'b1))
      <= FillWidth'(QueueBytes);
  assign empty = (fill == '0) && !out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      fill   <= '0;
    end else begin
      wr_ptr <= wr_ptr + PtrWidth'(push_bytes);
      rd_ptr <= rd_ptr + PtrWidth'(pop_bytes);
      fill   <= kept + push_bytes;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QueueBytes; i++) begin
      logic [PtrWidth-1:0] offset;
      offset = PtrWidth'(unsigned'(i)) - wr_ptr;
      if (in_valid && FillWidth'(offset) < push_bytes) begin
        queue[i] <= 8'(signed'(in_llr[offset[2:0]]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
    end else if (pop) begin
      out_valid <= 1'b1;
      out_last  <= take_last;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int j = 0; j < WordBytes; j++) begin
        out_data[8*j+:8] <= queue[rd_ptr+PtrWidth'(unsigned'(j))];
      end
      out_count <= 4'(pop_bytes);
    end
  end
endmodule
