// Registered lane crossbar, output lane i takes input lane sel[i]
module wk_xbar #(
    parameter int Lanes = 8,
    parameter int Width = 8,
    localparam int SelWidth = (Lanes > 1) ? $clog2(Lanes) : 1
) (
    input  logic                           clk,
    input  logic                           en,
    input  logic [Lanes-1:0][SelWidth-1:0] sel,
    input  logic [Lanes-1:0][   Width-1:0] in_lanes,
    output logic [Lanes-1:0][   Width-1:0] out_lanes
);
  always_ff @(posedge clk) begin
    if (en) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        out_lanes[lane] <= in_lanes[sel[lane]];
      end
    end
  end
endmodule
