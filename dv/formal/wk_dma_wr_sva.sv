// Write bursts, bytes, responses and ID retirement of wk_dma, bound to it.
// The clients must offer the bytes that wk_dma_wr_track expects, and the AXI
// side must be served by wk_dma_wr_responder over a table of the same size.
module wk_dma_wr_sva
  import wk_pkg::*;
#(
    parameter  int Entries   = MaxWritesOutstanding,
    localparam int TagWidth  = 3,
    localparam int FillWidth = $clog2(Entries + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [NumWrClients-1:0]                     req_valid,
    input logic [NumWrClients-1:0]                     req_ready,
    input logic [NumWrClients-1:0][     AddrWidth-1:0] req_addr,
    input logic [NumWrClients-1:0][  XferLenWidth-1:0] req_len,
    input logic [NumWrClients-1:0]                     abort,
    input logic [NumWrClients-1:0]                     stop,
    input logic [NumWrClients-1:0]                     dat_valid,
    input logic [NumWrClients-1:0]                     dat_ready,
    input logic [NumWrClients-1:0][BeatCountWidth-1:0] dat_count,
    input logic [NumWrClients-1:0]                     done,
    input logic [NumWrClients-1:0]                     done_error,
    input logic [NumWrClients-1:0]                     error,
    input logic [NumWrClients-1:0]                     axi_beat,
    input logic [AbandonWidth-1:0]                     abandoned,

    input logic                    awvalid,
    input logic                    awready,
    input logic [  AxiIdWidth-1:0] awid,
    input logic [   AddrWidth-1:0] awaddr,
    input logic [             7:0] awlen,
    input logic                    wvalid,
    input logic                    wready,
    input logic [AxiDataWidth-1:0] wdata,
    input logic [AxiStrbWidth-1:0] wstrb,
    input logic                    wlast,
    input logic                    bvalid,
    input logic                    bready,
    input logic [  AxiIdWidth-1:0] bid,
    input logic [             1:0] bresp
);
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Entries-1:0] entry_valid;
  logic [Entries-1:0][AxiIdWidth-1:0] entry_id;
  logic [Entries-1:0][TagWidth-1:0] entry_tag;
  logic [Entries-1:0] entry_aw_done;
  logic [Entries-1:0] entry_w_done;
  logic [FillWidth-1:0] fill;
  logic [NumWrClients-1:0] live;
  logic [NumWrClients-1:0][TagWidth-1:0] tag;
  logic [TagWidth-1:0] next_tag;
  logic tag_free;
  logic [NumWrClients-1:0] dat_open;
  logic [NumWrClients-1:0][AxiDataWidth-1:0] dat_expect;
  logic [NumWrClients-1:0][BeatCountWidth-1:0] dat_count_expect;
  logic [NumWrClients-1:0] dat_last_expect;
  logic [NumWrClients-1:0][AddrWidth-1:0] dat_addr;
  logic aw_beside_stale;
  logic w_stale;
  logic [$clog2(NumWrClients)-1:0] w_client;
  logic [TagWidth-1:0] w_tag;
  logic [AddrWidth-$clog2(BeatBytes)-1:0] w_beat;
  logic b_fire;
  logic b_known;
  logic b_stale;
  logic [NumWrClients-1:0] done_beside_stale;
  logic [NumWrClients-1:0] two_burst_done;
  logic [NumWrClients-1:0] error_done;
  logic [NumWrClients-1:0] stop_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic aw_unhalted;
  logic [NumWrClients-1:0] error_ok;
  logic aw_new;
  logic aw_room;
  logic aw_fresh;
  logic aw_in_request;
  logic w_fire;
  logic w_known;
  logic w_last_ok;
  logic w_strb_ok;
  logic w_bytes_ok;
  logic [NumWrClients-1:0] done_ok;
  logic [NumWrClients-1:0] done_error_ok;
  logic [NumWrClients-1:0] axi_beat_ok;
  logic abandoned_ok;

  wk_dma_wr_track #(
      .Entries(Entries)
  ) u_track (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (req_valid),
      .req_ready        (req_ready),
      .req_addr         (req_addr),
      .req_len          (req_len),
      .abort            (abort),
      .stop             (stop),
      .dat_valid        (dat_valid),
      .dat_ready        (dat_ready),
      .dat_count        (dat_count),
      .done             (done),
      .done_error       (done_error),
      .error            (error),
      .axi_beat         (axi_beat),
      .abandoned        (abandoned),
      .awvalid          (awvalid),
      .awready          (awready),
      .awid             (awid),
      .awaddr           (awaddr),
      .awlen            (awlen),
      .wvalid           (wvalid),
      .wready           (wready),
      .wdata            (wdata),
      .wstrb            (wstrb),
      .wlast            (wlast),
      .bvalid           (bvalid),
      .bready           (bready),
      .bid              (bid),
      .bresp            (bresp),
      .entry_valid      (entry_valid),
      .entry_id         (entry_id),
      .entry_tag        (entry_tag),
      .entry_aw_done    (entry_aw_done),
      .entry_w_done     (entry_w_done),
      .fill             (fill),
      .live             (live),
      .tag              (tag),
      .next_tag         (next_tag),
      .tag_free         (tag_free),
      .dat_open         (dat_open),
      .dat_expect       (dat_expect),
      .dat_count_expect (dat_count_expect),
      .dat_last_expect  (dat_last_expect),
      .dat_addr         (dat_addr),
      .aw_new           (aw_new),
      .aw_room          (aw_room),
      .aw_fresh         (aw_fresh),
      .aw_in_request    (aw_in_request),
      .aw_beside_stale  (aw_beside_stale),
      .aw_unhalted      (aw_unhalted),
      .w_fire           (w_fire),
      .w_known          (w_known),
      .w_client         (w_client),
      .w_tag            (w_tag),
      .w_beat           (w_beat),
      .w_last_ok        (w_last_ok),
      .w_strb_ok        (w_strb_ok),
      .w_bytes_ok       (w_bytes_ok),
      .w_stale          (w_stale),
      .b_fire           (b_fire),
      .b_known          (b_known),
      .b_stale          (b_stale),
      .done_ok          (done_ok),
      .done_error_ok    (done_error_ok),
      .axi_beat_ok      (axi_beat_ok),
      .error_ok         (error_ok),
      .abandoned_ok     (abandoned_ok),
      .done_beside_stale(done_beside_stale),
      .two_burst_done   (two_burst_done),
      .error_done       (error_done),
      .stop_done        (stop_done)
  );

  // Bursts: room in the table, no ID of an earlier request still out, the
  // next beats of the request's own range
  // One write burst is kept for the completion writes
  logic [FillWidth:0] shared_writes;

  always_comb begin
    shared_writes = (FillWidth + 1)'(aw_new && int'(awid[AxiIdWidth-1:1]) != WrCpl);
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_valid[entry] && int'(entry_id[entry][AxiIdWidth-1:1]) != WrCpl) begin
        shared_writes = shared_writes + 1'b1;
      end
    end
  end

  a_wr_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(shared_writes) <= MaxWritesOutstanding - 1)
  else $error("%0d writes of the other clients outstanding", shared_writes);

  a_wr_table_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> aw_room)
  else $error("more write bursts out than the outstanding limit");

  a_wr_id_drained :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> aw_fresh)
  else $error("write burst on ID %0d while a burst of an earlier request is out", awid);

  a_wr_burst_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> aw_in_request)
  else $error("write burst at %0h on ID %0d out of its request's order or range", awaddr, awid);

  a_wr_halted :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> aw_unhalted)
  else $error("write burst on ID %0d after its request's error response or stop", awid);

  // W beats in AW order, each byte once at its own address
  a_wr_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_known && w_last_ok)
  else $error("W beat that no burst expects, or last flag out of place");

  a_wr_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_strb_ok)
  else $error("W strobes %0h do not match the request's bytes", wstrb);

  a_wr_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> w_bytes_ok)
  else $error("W bytes lost, repeated, moved or of another request");

  // Bursts of aborted requests still out, as the register block shows them
  a_wr_abandoned :
  assert property (@(posedge clk) disable iff (!rst_n) abandoned_ok)
  else $error("abandoned-write count %0d does not match the bursts of aborted requests", abandoned);

  for (genvar client = 0; client < NumWrClients; client++) begin : g_client
    a_wr_done_complete :
    assert property (@(posedge clk) disable iff (!rst_n) done[client] |-> done_ok[client])
    else $error("client %0d: done before its stream or a response of its request", client);

    a_wr_done_error :
    assert property (@(posedge clk) disable iff (!rst_n) done_error_ok[client])
    else $error("client %0d: done_error without an error response of its request", client);

    a_wr_error :
    assert property (@(posedge clk) disable iff (!rst_n) error_ok[client])
    else $error("client %0d: error flag out of step with the first error response", client);

    a_wr_resp_owner :
    assert property (@(posedge clk) disable iff (!rst_n) axi_beat_ok[client])
    else $error("client %0d: response flag without a response of its request", client);
  end
endmodule
