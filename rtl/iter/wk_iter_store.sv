// Output reorder store: NumSiso lane banks of KMax/NumSiso bits in flops
//
// The output pass writes two decisions of every segment per clock, and the
// drain reads one 256-bit word of one bank per clock. Bits are placed so that
// a word read is already in payload byte order, c[8n] in bit 7 of byte n.
module wk_iter_store
  import wk_pkg::*;
#(
    parameter  int NumSiso   = 8,
    localparam int WordBits  = AxiDataWidth,
    localparam int LaneBits  = KMax / NumSiso,
    localparam int LaneWords = LaneBits / WordBits,
    localparam int PairWidth = $clog2(LaneBits / 2),
    localparam int LaneWidth = $clog2(NumSiso),
    localparam int WordWidth = (LaneWords > 1) ? $clog2(LaneWords) : 1
) (
    input logic clk,

    input logic                      fill_valid,
    input logic [PairWidth-1:0]      fill_pair,
    input logic [  NumSiso-1:0][1:0] fill_bits,

    input  logic [LaneWidth-1:0] read_lane,
    input  logic [WordWidth-1:0] read_word,
    output logic [ WordBits-1:0] read_data
);
  localparam int WordSlots = WordBits / 2;
  localparam int SlotWidth = $clog2(WordSlots);

  logic [NumSiso-1:0][LaneWords-1:0][WordBits-1:0] bank;
  logic [SlotWidth-1:0] fill_slot;
  logic [WordWidth-1:0] fill_word;

  // Within a byte, step 2j sits at bit 7-2j, so the slot index is mirrored
  assign fill_slot = {fill_pair[SlotWidth-1:2], ~fill_pair[1:0]};
  assign fill_word = WordWidth'(fill_pair >> SlotWidth);

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      for (int d = 0; d < NumSiso; d++) begin
        bank[d][fill_word][2*fill_slot+:2] <= {fill_bits[d][0], fill_bits[d][1]};
      end
    end
  end

  assign read_data = bank[read_lane][read_word];
endmodule
