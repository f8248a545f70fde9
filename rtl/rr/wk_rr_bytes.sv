// Byte queue of the rate recovery unit: takes a DMA beat, gives up to eight bytes a cycle
module wk_rr_bytes
  import wk_pkg::*;
#(
    parameter  int QueueBytes      = 2 * BeatBytes,
    localparam int ChunkWidth      = 8,
    localparam int CountWidth      = $clog2(ChunkWidth + 1),
    localparam int QueuePtrWidth   = $clog2(QueueBytes),
    localparam int QueueCountWidth = $clog2(QueueBytes + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                      push,
    input logic [  AxiDataWidth-1:0] push_data,
    input logic [BeatCountWidth-1:0] push_count,

    // Byte j of the read side is the byte at index[j] from the read pointer
    input  logic                                       pop,
    input  logic [     CountWidth-1:0]                 pop_count,
    input  logic [     ChunkWidth-1:0][CountWidth-1:0] index,
    output logic [     ChunkWidth-1:0][           7:0] bytes,
    output logic [QueueCountWidth-1:0]                 count
);
  logic [7:0] queue[QueueBytes];
  logic [QueuePtrWidth-1:0] wr_ptr;
  logic [QueuePtrWidth-1:0] rd_ptr;
  logic [QueueCountWidth-1:0] push_bytes;
  logic [QueueBytes-1:0][QueuePtrWidth-1:0] offset;

  assign push_bytes = push ? QueueCountWidth'(push_count) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + QueuePtrWidth'(push_bytes);
      if (pop) begin
        rd_ptr <= rd_ptr + QueuePtrWidth'(pop_count);
      end
      count <= count + push_bytes - (pop ? QueueCountWidth'(pop_count) : '0);
    end
  end

  // Each queue byte takes the beat byte at its distance from the write pointer
  always_comb begin
    for (int i = 0; i < QueueBytes; i++) begin
      offset[i] = QueuePtrWidth'(unsigned'(i)) - wr_ptr;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QueueBytes; i++) begin
      if (push && QueueCountWidth'(offset[i]) < QueueCountWidth'(push_count)) begin
        queue[i] <= push_data[8*offset[i][QueuePtrWidth-2:0]+:8];
      end
    end
  end

  always_comb begin
    for (int j = 0; j < ChunkWidth; j++) begin
      bytes[j] = queue[rd_ptr+QueuePtrWidth'(index[j])];
    end
  end
endmodule
