// Block CRC-24 from NumSiso weighted segment lanes, two bits per lane per clock
module wk_iter_crc_lanes
  import wk_iter_pkg::*;
#(
    parameter int NumSiso = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                              clear,
    input logic [CrcWidth-1:0]               init_term,
    input logic [ NumSiso-1:0][CrcWidth-1:0] weight,

    input logic                    in_valid,
    input logic [NumSiso-1:0][1:0] in_bits,

    output logic [CrcWidth-1:0] remainder
);
  localparam logic [CrcWidth-1:0] Poly = 24'h864CFB;

  typedef logic [CrcWidth-1:0] crc_t;

  function automatic crc_t times_x(input crc_t a);
    return {a[CrcWidth-2:0], 1'b0} ^ (a[CrcWidth-1] ? Poly : '0);
  endfunction

  crc_t injected;

  // Even step one power of x above the odd step
  always_comb begin
    injected = '0;
    for (int d = 0; d < NumSiso; d++) begin
      injected ^= in_bits[d][0] ? times_x(weight[d]) : '0;
      injected ^= in_bits[d][1] ? weight[d] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remainder <= '0;
    end else if (clear) begin
      remainder <= init_term;
    end else if (in_valid) begin
      remainder <= times_x(times_x(remainder)) ^ injected;
    end
  end
endmodule
