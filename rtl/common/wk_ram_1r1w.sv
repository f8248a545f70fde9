// One-read one-write RAM wrapper with registered read data
module wk_ram_1r1w #(
    parameter int Width = 8,
    parameter int Depth = 16
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] waddr,
    input  logic [        Width-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(Depth)-1:0] raddr,
    output logic [        Width-1:0] rdata
);
  logic [Width-1:0] store[Depth];

  always_ff @(posedge clk) begin
    if (we) begin
      store[waddr] <= wdata;
    end
  end

  // A read of the address written in the same cycle returns the old word
  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= store[raddr];
    end
  end
endmodule
