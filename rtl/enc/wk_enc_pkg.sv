// Encoder constants and the bit-parallel code functions
package wk_enc_pkg;
  import wk_pkg::*;

  localparam int Lanes = 8;
  localparam int LaneWidth = $clog2(Lanes);
  localparam int RscStateWidth = 3;
  localparam int TailHalfBits = 6;
  localparam int CrcBits = 24;
  localparam logic [CrcBits-1:0] CrcPoly = 24'h864CFB;
  localparam logic [CrcBits-1:0] CrcInit = 24'hFFFFFF;
  localparam int CrcBytes = CrcBits / 8;

  // Block bits, one array per position mod 8
  localparam int ByteRows = KMax / 8;
  localparam int ByteRowWidth = $clog2(ByteRows);

  // Stream store words hold one column byte of eight sub-block rows,
  // and even and odd row groups sit in two arrays so that any eight
  // consecutive rows are read in one clock
  localparam int Columns = 32;
  localparam int ColumnWidth = $clog2(Columns);
  localparam int WordsPerRow = Columns / 8;
  localparam int WordSelWidth = $clog2(WordsPerRow);
  localparam int RowsMax = KMax / Columns;
  localparam int RowWidth = $clog2(RowsMax + 1);
  localparam int GroupBits = Lanes * 8;
  localparam int Groups = RowsMax / Lanes;
  localparam int GroupWidth = $clog2(Groups);
  localparam int HalfGroupWidth = GroupWidth - 1;
  localparam int StreamAddrWidth = 1 + HalfGroupWidth + WordSelWidth;
  localparam int StreamWords = 2 ** StreamAddrWidth;
  localparam int BlockAddrWidth = 1 + ByteRowWidth;
  localparam int BlockWords = 2 ** BlockAddrWidth;

  // Rate matching chunks and output beats
  localparam int ChunkBits = 16;
  localparam int ChunkCountWidth = $clog2(ChunkBits + 1);
  localparam int BeatBits = AxiDataWidth;
  localparam int FillWidth = $clog2(BeatBits + ChunkBits);

  typedef struct packed {
    logic [RscStateWidth-1:0] state;
    logic [Lanes-1:0] parity;
  } rsc_out_t;

  // Eight trellis steps of the 15/13 code, step i on bit i
  function automatic rsc_out_t rsc_steps(input logic [RscStateWidth-1:0] state,
                                         input logic [Lanes-1:0] bits);
    rsc_out_t result;
    logic a1;
    logic a2;
    logic a3;
    logic feedback;
    {a1, a2, a3} = state;
    for (int i = 0; i < Lanes; i++) begin
      feedback = bits[i] ^ a1 ^ a3;
      result.parity[i] = feedback ^ a2 ^ a3;
      a3 = a2;
      a2 = a1;
      a1 = feedback;
    end
    result.state = {a1, a2, a3};
    return result;
  endfunction

  // Three tail steps back to state 0, as x0 z0 x1 z1 x2 z2 from bit 0
  function automatic logic [TailHalfBits-1:0] rsc_tail(input logic [RscStateWidth-1:0] state);
    logic [TailHalfBits-1:0] tail;
    logic a1;
    logic a2;
    logic a3;
    logic input_bit;
    {a1, a2, a3} = state;
    for (int j = 0; j < 3; j++) begin
      input_bit = a1 ^ a3;
      tail[2*j] = input_bit;
      tail[2*j+1] = a2 ^ a3;
      a3 = a2;
      a2 = a1;
      a1 = 1'b0;
    end
    return tail;
  endfunction

  // CRC-24 over eight block bits, the earliest in bit 0
  function automatic logic [CrcBits-1:0] crc24_byte(input logic [CrcBits-1:0] crc,
                                                    input logic [Lanes-1:0] bits);
    logic [CrcBits-1:0] value;
    logic feedback;
    value = crc;
    for (int i = 0; i < Lanes; i++) begin
      feedback = value[CrcBits-1] ^ bits[i];
      value = {value[CrcBits-2:0], 1'b0} ^ (feedback ? CrcPoly : '0);
    end
    return value;
  endfunction

  function automatic logic [ColumnWidth-1:0] br5(input logic [ColumnWidth-1:0] column);
    logic [ColumnWidth-1:0] reversed;
    for (int b = 0; b < ColumnWidth; b++) begin
      reversed[b] = column[ColumnWidth-1-b];
    end
    return reversed;
  endfunction

  // Double-binary code
  localparam int CoupleLanes = Lanes / 2;
  localparam int CirculationPeriod = 7;
  localparam int Mod7Width = 3;
  localparam int Mod7InWidth = 15;
  localparam int Mod7Passes = 3;

  typedef struct packed {
    logic [CirculationPeriod-1:0] w;
    logic [CirculationPeriod-1:0] y;
  } db_response_t;

  // Four couple steps, couple i on bits 2i (A) and 2i+1 (B), Y on parity bit 2i and W on 2i+1
  function automatic rsc_out_t db_steps(input logic [RscStateWidth-1:0] state,
                                        input logic [Lanes-1:0] bits);
    rsc_out_t result;
    logic a1;
    logic a2;
    logic a3;
    logic feedback;
    logic couple_a;
    logic couple_b;
    {a1, a2, a3} = state;
    for (int i = 0; i < CoupleLanes; i++) begin
      couple_a = bits[2*i];
      couple_b = bits[2*i+1];
      feedback = couple_a ^ couple_b ^ a1 ^ a3;
      result.parity[2*i] = feedback ^ a2 ^ a3;
      result.parity[2*i+1] = feedback ^ a3;
      a3 = a2 ^ couple_b;
      a2 = a1 ^ couple_b;
      a1 = feedback;
    end
    result.state = {a1, a2, a3};
    return result;
  endfunction

  // Residue modulo 7 by adding octal digits, since 8 = 1 modulo 7. Three passes bring any
  // 15-bit value to 0..7, and 7 reads as 0.
  function automatic logic [Mod7Width-1:0] mod7(input logic [Mod7InWidth-1:0] value);
    logic [Mod7InWidth-1:0] folded;
    logic [Mod7InWidth-1:0] sum;
    folded = value;
    for (int pass = 0; pass < Mod7Passes; pass++) begin
      sum = '0;
      for (int digit = 0; digit < Mod7InWidth; digit += Mod7Width) begin
        sum = sum + Mod7InWidth'(folded[digit+:Mod7Width]);
      end
      folded = sum;
    end
    return (folded[Mod7Width-1:0] == 3'd7) ? 3'd0 : folded[Mod7Width-1:0];
  endfunction

  // Redundancy of the zero-input run from a state, couple j mod 7 in bit j
  function automatic db_response_t zero_response(input logic [RscStateWidth-1:0] state);
    db_response_t response;
    logic a1;
    logic a2;
    logic a3;
    {a1, a2, a3} = state;
    for (int j = 0; j < CirculationPeriod; j++) begin
      response.y[j] = a1 ^ a2;
      response.w[j] = a1;
      {a1, a2, a3}  = {a1 ^ a3, a1, a2};
    end
    return response;
  endfunction
endpackage
