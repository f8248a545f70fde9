// CRC-32 of the HARQ record, eight bytes per step (four for DataWidth 32), byte 0 first
module wk_sb_crc
  import wk_pkg::*;
#(
    parameter  int DataWidth = 64,
    localparam int CrcWidth  = 32
) (
    input  logic [ CrcWidth-1:0] state,
    input  logic [DataWidth-1:0] data,
    output logic [ CrcWidth-1:0] next
);
  localparam int InWidth = DataWidth + CrcWidth;
  localparam logic [CrcWidth-1:0] PolyReflected = 32'hEDB8_8320;

  typedef logic [CrcWidth-1:0][InWidth-1:0] matrix_t;

  // Bit-serial reference, run on unit vectors to build the XOR matrix
  function automatic logic [CrcWidth-1:0] serial_step(input logic [CrcWidth-1:0] crc,
                                                      input logic [DataWidth-1:0] bits);
    for (int n = 0; n < DataWidth; n++) begin
      logic feedback;
      feedback = crc[0] ^ bits[n];
      crc = crc >> 1;
      if (feedback) crc = crc ^ PolyReflected;
    end
    return crc;
  endfunction

  function automatic matrix_t build_matrix();
    matrix_t rows = '0;
    for (int i = 0; i < InWidth; i++) begin
      logic [ InWidth-1:0] unit_in;
      logic [CrcWidth-1:0] response;
      unit_in  = InWidth'(1) << i;
      response = serial_step(unit_in[CrcWidth-1:0], unit_in[InWidth-1:CrcWidth]);
      for (int o = 0; o < CrcWidth; o++) begin
        rows[o][i] = response[o];
      end
    end
    return rows;
  endfunction

  localparam matrix_t Matrix = build_matrix();

  logic [InWidth-1:0] in_bits;
  assign in_bits = {data, state};

  always_comb begin
    for (int o = 0; o < CrcWidth; o++) begin
      next[o] = ^(Matrix[o] & in_bits);
    end
  end
endmodule
