// AXI write responder over the burst table of wk_dma_wr_track. It takes AW
// and W beats when told to, and answers any burst whose address and last
// beat have both been taken and that has no older burst on its ID, so
// responses of different IDs come back in any order.
module wk_dma_wr_responder
  import wk_pkg::*;
#(
    parameter  int Entries    = MaxWritesOutstanding,
    localparam int EntryWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    // Choices of the environment
    input logic                  aw_take,
    input logic                  w_take,
    input logic                  b_take,
    input logic [EntryWidth-1:0] b_pick,
    input logic                  b_fail,
    input logic                  b_decode,
    input logic                  bready,

    // Burst table
    input logic [Entries-1:0]                 entry_valid,
    input logic [Entries-1:0][AxiIdWidth-1:0] entry_id,
    input logic [Entries-1:0]                 entry_aw_done,
    input logic [Entries-1:0]                 entry_w_done,

    output logic                  awready,
    output logic                  wready,
    output logic                  bvalid,
    output logic [AxiIdWidth-1:0] bid,
    output logic [           1:0] bresp
);
  logic pick_free;

  assign awready = aw_take;
  assign wready  = w_take;

  always_comb begin
    pick_free = entry_valid[b_pick] && entry_aw_done[b_pick] && entry_w_done[b_pick];
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry < int'(b_pick) && entry_valid[entry] && entry_id[entry] == entry_id[b_pick]) begin
        pick_free = 1'b0;
      end
    end
  end

  // Valid is held back while ready is low, which only happens in the cycle after reset
  assign bvalid = b_take && pick_free && bready;
  assign bid = entry_id[b_pick];
  assign bresp = !b_fail ? AxiRespOkay : b_decode ? AxiRespDecErr : AxiRespSlvErr;
endmodule
