// Boundary RAM of the miter: a free answer at every read, the same in both copies. Its
// ports are driven only by the unit's own inputs, which the fault does not touch.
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
  (* anyseq *) wire [Width-1:0] answer;

  always_ff @(posedge clk) begin
    if (en && !we) begin
      rdata <= answer;
    end
  end
endmodule
