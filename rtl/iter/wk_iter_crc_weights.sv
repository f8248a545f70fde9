// CRC-24 lane weights of a job, computed at job setup
//
// The block CRC is split into one lane per segment. Rather than joining the
// lane registers after the last write, we fold the join into the lanes: lane d
// injects its bits weighted by x^(24 + (NumSiso-1-d)*L) mod g, so the sum of
// the lanes is the block CRC one cycle after the last pair. The weights are
// powers of x^L, which is found by square-and-multiply over the bits of L.
module wk_iter_crc_weights
  import wk_iter_pkg::*;
#(
    parameter int NumSiso  = 8,
    parameter int LenWidth = 11
) (
    input logic clk,
    input logic rst_n,

    input logic                start,
    input logic [LenWidth-1:0] seg_len,

    output logic                              ready,
    output logic [ NumSiso-1:0][CrcWidth-1:0] weight,
    output logic [CrcWidth-1:0]               init_term
);
  localparam logic [CrcWidth-1:0] Poly = 24'h864CFB;
  localparam logic [CrcWidth-1:0] CrcInit = 24'hFFFFFF;
  localparam int ProductWidth = 2 * CrcWidth - 1;
  localparam int LaneWidth = (NumSiso > 1) ? $clog2(NumSiso) : 1;
  localparam int BitWidth = $clog2(LenWidth + 1);
  localparam int ExponentWidth = 2 ** BitWidth;

  typedef logic [CrcWidth-1:0] crc_t;
  typedef crc_t [ProductWidth-1:CrcWidth] reduce_table_t;

  // x^i mod g for the product bits above the register
  function automatic reduce_table_t reduce_table();
    reduce_table_t table_out;
    crc_t term;
    term = Poly;
    for (int i = CrcWidth; i < ProductWidth; i++) begin
      table_out[i] = term;
      term = {term[CrcWidth-2:0], 1'b0} ^ (term[CrcWidth-1] ? Poly : '0);
    end
    return table_out;
  endfunction

  localparam reduce_table_t ReduceTable = reduce_table();

  function automatic crc_t reduce(input logic [ProductWidth-1:0] product);
    crc_t result;
    result = product[CrcWidth-1:0];
    for (int i = CrcWidth; i < ProductWidth; i++) begin
      result ^= product[i] ? ReduceTable[i] : '0;
    end
    return result;
  endfunction

  // Carry-less product, written flat so that synthesis builds balanced trees
  function automatic crc_t mul_mod(input crc_t a, input crc_t b);
    logic [ProductWidth-1:0] product;
    product = '0;
    for (int i = 0; i < CrcWidth; i++) begin
      product ^= b[i] ? (ProductWidth'(a) << i) : '0;
    end
    return reduce(product);
  endfunction

  function automatic crc_t square_mod(input crc_t a);
    logic [ProductWidth-1:0] product;
    product = '0;
    for (int i = 0; i < CrcWidth; i++) begin
      product[2*i] = a[i];
    end
    return reduce(product);
  endfunction

  function automatic crc_t times_x(input crc_t a);
    return {a[CrcWidth-2:0], 1'b0} ^ (a[CrcWidth-1] ? Poly : '0);
  endfunction

  typedef enum logic [1:0] {
    StIdle,
    StPower,
    StChain
  } state_e;

  state_e state;
  logic [BitWidth-1:0] bit_index;
  logic [LaneWidth-1:0] lane;
  // Padded to a power of two so that every bit index lies inside it
  logic [ExponentWidth-1:0] exponent;
  crc_t power;
  crc_t seg_power;
  crc_t squared;

  assign squared = square_mod(power);

  // Sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= StIdle;
      ready <= 1'b0;
      bit_index <= '0;
      lane <= '0;
    end else if (start) begin
      state <= StPower;
      ready <= 1'b0;
      bit_index <= BitWidth'(LenWidth - 1);
    end else begin
      case (state)
        StPower: begin
          if (bit_index == '0) begin
            state <= StChain;
            lane  <= LaneWidth'(NumSiso - 1);
          end
          bit_index <= bit_index - 1'b1;
        end
        StChain: begin
          if (lane == '0) begin
            state <= StIdle;
            ready <= 1'b1;
          end
          lane <= lane - 1'b1;
        end
        default: state <= StIdle;
      endcase
    end
  end

  // x^L by square-and-multiply, most significant bit first
  always_ff @(posedge clk) begin
    if (start) begin
      exponent <= ExponentWidth'(seg_len);
      power <= crc_t'(1);
    end else if (state == StPower) begin
      power <= exponent[bit_index] ? times_x(squared) : squared;
    end
  end

  // Lane weights from the last lane down
  always_ff @(posedge clk) begin
    if (state == StPower) begin
      seg_power <= crc_t'(1);
    end else if (state == StChain) begin
      weight[lane] <= mul_mod(seg_power, Poly);
      seg_power <= mul_mod(seg_power, power);
      if (lane == '0) begin
        init_term <= mul_mod(seg_power, CrcInit);
      end
    end
  end
endmodule
