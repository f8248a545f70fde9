// Single-port RAM wrapper, one access per cycle, registered read data
module wk_ram_1p #(
    parameter int Width = 8,
    parameter int Depth = 16
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);
  logic [Width-1:0] store[Depth];

  // A write returns no read data, like the platform macros
  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        store[addr] <= wdata;
      end else begin
        rdata <= store[addr];
      end
    end
  end
endmodule
