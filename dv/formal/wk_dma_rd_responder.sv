// AXI read responder over the burst table of wk_dma_rd_track. It returns the
// next beat of any burst that has no older burst on its ID, so IDs interleave
// freely, and fills every byte from its burst's tag and address.
module wk_dma_rd_responder
  import wk_pkg::*;
#(
    parameter  int Entries       = 4,
    localparam int TagWidth      = 3,
    localparam int LaneWidth     = $clog2(BeatBytes),
    localparam int BeatAddrWidth = AddrWidth - LaneWidth,
    localparam int EntryWidth    = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int FillWidth     = $clog2(Entries + 1)
) (
    // Choices of the environment
    input logic                  ar_take,
    input logic                  r_take,
    input logic [EntryWidth-1:0] r_pick,
    input logic                  r_fail,
    input logic                  rready,

    // Burst table
    input logic [  Entries-1:0]                    entry_valid,
    input logic [  Entries-1:0][   AxiIdWidth-1:0] entry_id,
    input logic [  Entries-1:0][BeatAddrWidth-1:0] entry_beat,
    input logic [  Entries-1:0][              7:0] entry_left,
    input logic [  Entries-1:0][     TagWidth-1:0] entry_tag,
    input logic [FillWidth-1:0]                    fill,

    output logic                    arready,
    output logic                    rvalid,
    output logic [  AxiIdWidth-1:0] rid,
    output logic [AxiDataWidth-1:0] rdata,
    output logic [             1:0] rresp,
    output logic                    rlast
);
  localparam int AddrBitLow = LaneWidth - 1;
  localparam int AddrBitHigh = AddrBitLow + 7 - TagWidth;

  logic pick_free;

  assign arready = ar_take && (fill != FillWidth'(Entries));

  // A burst may answer only when no older burst shares its ID
  always_comb begin
    pick_free = entry_valid[r_pick];
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry < int'(r_pick) && entry_valid[entry] && entry_id[entry] == entry_id[r_pick]) begin
        pick_free = 1'b0;
      end
    end
  end

  // Valid is held back while ready is low, which only happens in the cycle after reset
  assign rvalid = r_take && pick_free && rready;
  assign rid = entry_id[r_pick];
  assign rresp = r_fail ? AxiRespSlvErr : AxiRespOkay;
  assign rlast = (entry_left[r_pick] == '0);

  always_comb begin
    for (int lane = 0; lane < BeatBytes; lane++) begin
      logic [AddrWidth-1:0] byte_addr;
      byte_addr = {entry_beat[r_pick], LaneWidth'(unsigned'(lane))};
      rdata[8*lane+:8] = {entry_tag[r_pick], byte_addr[AddrBitHigh:AddrBitLow]};
    end
  end
endmodule
