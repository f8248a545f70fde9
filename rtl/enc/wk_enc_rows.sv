// Row staging of the stream stores. Bytes come in natural order, and byte n
// belongs to sub-block row n/4, column byte n mod 4. A store word holds one
// column byte of eight rows, so it is written once its last row arrives, which
// is row 7 of the group or the last row of the block, one word per clock.
module wk_enc_rows
  import wk_pkg::*;
  import wk_enc_pkg::*;
#(
    parameter int Streams = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                         byte_we,
    input logic                         byte_slot,
    input logic [ByteRowWidth-1:0]      byte_index,
    input logic                         byte_last_row,
    input logic [     Streams-1:0][7:0] byte_data,

    output logic                                      word_we,
    output logic                                      word_odd,
    output logic [StreamAddrWidth-1:0]                word_addr,
    output logic [        Streams-1:0][GroupBits-1:0] word_data
);
  localparam int RowSelWidth = LaneWidth;

  logic [WordSelWidth-1:0] word_sel;
  logic [RowSelWidth-1:0] row_sel;
  logic [GroupWidth-1:0] group;
  logic [Streams-1:0][WordsPerRow-1:0][Lanes-1:0][7:0] stage;
  logic [Streams-1:0][Lanes-1:0][7:0] merged;

  assign word_sel = byte_index[WordSelWidth-1:0];
  assign row_sel = byte_index[WordSelWidth+RowSelWidth-1:WordSelWidth];
  assign group = byte_index[ByteRowWidth-1:WordSelWidth+RowSelWidth];

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      merged[s] = stage[s][word_sel];
      merged[s][row_sel] = byte_data[s];
    end
  end

  always_ff @(posedge clk) begin
    if (byte_we) begin
      for (int s = 0; s < Streams; s++) begin
        stage[s][word_sel][row_sel] <= byte_data[s];
      end
    end
  end

  // Registered word write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_we <= 1'b0;
    end else begin
      word_we <= byte_we && ((row_sel == '1) || byte_last_row);
    end
  end

  always_ff @(posedge clk) begin
    if (byte_we) begin
      word_odd  <= group[0];
      word_addr <= {byte_slot, group[GroupWidth-1:1], word_sel};
      for (int s = 0; s < Streams; s++) begin
        word_data[s] <= merged[s];
      end
    end
  end
endmodule
