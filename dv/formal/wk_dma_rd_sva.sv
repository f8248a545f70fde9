// ID retirement and read byte order of wk_dma, bound to it. The AXI side
// must be served by wk_dma_rd_responder over a table of the same size.
module wk_dma_rd_sva
  import wk_pkg::*;
#(
    parameter  int Entries   = 4,
    localparam int TagWidth  = 3,
    localparam int LaneWidth = $clog2(BeatBytes),
    localparam int FillWidth = $clog2(Entries + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [NumRdClients-1:0]                     req_valid,
    input logic [NumRdClients-1:0]                     req_ready,
    input logic [NumRdClients-1:0][     AddrWidth-1:0] req_addr,
    input logic [NumRdClients-1:0][  XferLenWidth-1:0] req_len,
    input logic [NumRdClients-1:0]                     abort,
    input logic [NumRdClients-1:0]                     dat_valid,
    input logic [NumRdClients-1:0]                     dat_ready,
    input logic [NumRdClients-1:0][  AxiDataWidth-1:0] dat_data,
    input logic [NumRdClients-1:0][BeatCountWidth-1:0] dat_count,
    input logic [NumRdClients-1:0]                     dat_last,
    input logic [NumRdClients-1:0]                     dat_error,

    input logic                  arvalid,
    input logic                  arready,
    input logic [AxiIdWidth-1:0] arid,
    input logic [ AddrWidth-1:0] araddr,
    input logic [           7:0] arlen,
    input logic                  rvalid,
    input logic                  rready,
    input logic [AxiIdWidth-1:0] rid,
    input logic [           1:0] rresp,
    input logic                  rlast
);
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries-1:0] entry_valid;
  logic [Entries-1:0][AxiIdWidth-1:0] entry_id;
  logic [Entries-1:0][AddrWidth-LaneWidth-1:0] entry_beat;
  logic [Entries-1:0][7:0] entry_left;
  logic [Entries-1:0][TagWidth-1:0] entry_tag;
  logic [FillWidth-1:0] fill;
  logic [NumRdClients-1:0] live;
  logic [NumRdClients-1:0][TagWidth-1:0] tag;
  logic [TagWidth-1:0] next_tag;
  logic tag_free;
  logic ar_beside_stale;
  logic r_stale;
  logic [NumRdClients-1:0] dat_fire;
  logic [NumRdClients-1:0] two_burst_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ar_new;
  logic ar_fresh;
  logic r_fire;
  logic r_known;
  logic r_last_ok;
  logic [NumRdClients-1:0] dat_in_request;
  logic [NumRdClients-1:0] dat_bytes_ok;
  logic [NumRdClients-1:0] dat_count_ok;
  logic [NumRdClients-1:0] dat_error_ok;

  wk_dma_rd_track #(
      .Entries(Entries)
  ) u_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_addr       (req_addr),
      .req_len        (req_len),
      .abort          (abort),
      .dat_valid      (dat_valid),
      .dat_ready      (dat_ready),
      .dat_data       (dat_data),
      .dat_count      (dat_count),
      .dat_last       (dat_last),
      .dat_error      (dat_error),
      .arvalid        (arvalid),
      .arready        (arready),
      .arid           (arid),
      .araddr         (araddr),
      .arlen          (arlen),
      .rvalid         (rvalid),
      .rready         (rready),
      .rid            (rid),
      .rresp          (rresp),
      .rlast          (rlast),
      .entry_valid    (entry_valid),
      .entry_id       (entry_id),
      .entry_beat     (entry_beat),
      .entry_left     (entry_left),
      .entry_tag      (entry_tag),
      .fill           (fill),
      .live           (live),
      .tag            (tag),
      .next_tag       (next_tag),
      .tag_free       (tag_free),
      .ar_new         (ar_new),
      .ar_fresh       (ar_fresh),
      .ar_beside_stale(ar_beside_stale),
      .r_fire         (r_fire),
      .r_known        (r_known),
      .r_last_ok      (r_last_ok),
      .r_stale        (r_stale),
      .dat_fire       (dat_fire),
      .dat_in_request (dat_in_request),
      .dat_bytes_ok   (dat_bytes_ok),
      .dat_count_ok   (dat_count_ok),
      .dat_error_ok   (dat_error_ok),
      .two_burst_done (two_burst_done)
  );

  // A new burst never shares its ID with a burst of an earlier request
  a_id_drained :
  assert property (@(posedge clk) disable iff (!rst_n) ar_new |-> ar_fresh)
  else $error("burst on ID %0d while a burst of an aborted request is out", arid);

  // The responder answers only bursts on the bus, in order per ID
  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> r_known && r_last_ok)
  else $error("beat on ID %0d that no burst expects", rid);

  // One read burst is kept for the descriptor fetch
  logic [FillWidth:0] shared_reads;

  always_comb begin
    shared_reads = (FillWidth + 1)'(arvalid && int'(arid[AxiIdWidth-2:1]) != RdDesc);
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && int'(entry_id[entry][AxiIdWidth-2:1]) != RdDesc) begin
        shared_reads = shared_reads + 1'b1;
      end
    end
  end

  a_rd_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(shared_reads) <= MaxReadsOutstanding - 1)
  else $error("%0d reads of the other clients outstanding", shared_reads);

  for (genvar client = 0; client < NumRdClients; client++) begin : g_client
    a_beat_in_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        dat_valid[client] |-> dat_in_request[client])
    else $error("client %0d: beat outside a request", client);

    a_error_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        dat_valid[client] && dat_error[client] |-> dat_error_ok[client])
    else $error("client %0d: error without an error beat of its request", client);

    a_beat_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        dat_valid[client] && !dat_error[client] |-> dat_count_ok[client])
    else $error("client %0d: byte count %0d or last flag out of place", client, dat_count[client]);

    a_beat_bytes :
    assert property (@(posedge clk) disable iff (!rst_n)
        dat_valid[client] && !dat_error[client] |-> dat_bytes_ok[client])
    else $error("client %0d: bytes lost, repeated, out of order or of another request", client);
  end
endmodule
