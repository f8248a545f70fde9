// RAM of the proof: a free answer at every read, the same in both tops. Both tops hold the same
// unchanged RAM, and its inputs are kept and compared like every other net, so any answer the
// real RAM gives for those inputs is among the stub's, and no use of the payload can hide in it.
module wk_ram_1r1w #(
    parameter int Width = 8,
    parameter int Depth = 16
) (
    input logic clk,
    (* keep *) input logic we,
    (* keep *) input logic [$clog2(Depth)-1:0] waddr,
    (* keep *) input logic [Width-1:0] wdata,
    (* keep *) input logic re,
    (* keep *) input logic [$clog2(Depth)-1:0] raddr,
    output logic [Width-1:0] rdata
);
  // Left undriven here and made a top input by the proof script, one per RAM
  (* keep *) logic [Width-1:0] answer;

  always_ff @(posedge clk) begin
    if (re) begin
      rdata <= answer;
    end
  end
endmodule
