// Stop and first-error rules of one DMA write client, from its port and the AXI bus
module wk_dma_wr_checker
  import wk_pkg::*;
#(
    parameter int Client = 0
) (
    input logic clk,
    input logic rst_n,

    wk_dma_wr_if.dma wr,

    input logic                  awvalid,
    input logic                  awready,
    input logic [AxiIdWidth-1:0] awid,
    input logic                  bvalid,
    input logic                  bready,
    input logic [AxiIdWidth-1:0] bid,
    input logic [           1:0] bresp
);
  int   failures = 0;

  // Bursts of this client: a new AW is one not on the bus in the previous cycle
  logic awvalid_q;
  logic awready_q;
  logic aw_mine;
  logic b_mine;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      awready_q <= 1'b0;
    end else begin
      awvalid_q <= awvalid;
      awready_q <= awready;
    end
  end

  assign aw_mine = awvalid && (!awvalid_q || awready_q) && (int'(awid[AxiIdWidth-1:1]) == Client);
  assign b_mine  = bvalid && bready && (int'(bid[AxiIdWidth-1:1]) == Client);

  // Current request: its ID, bursts without response, first error and stop.
  // A burst granted in the cycle of an abort appears on AW once busy has
  // fallen, so only bursts seen while busy belong to the request.
  logic id_known;
  logic id_slot;
  int   open;
  logic failed;
  logic failed_q;
  logic stopped;
  logic last_taken;
  logic b_current;

  assign b_current = b_mine && id_known && (bid[0] == id_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_known <= 1'b0;
      id_slot <= 1'b0;
      open <= 0;
      failed <= 1'b0;
      failed_q <= 1'b0;
      stopped <= 1'b0;
      last_taken <= 1'b0;
    end else if (wr.req_valid && wr.req_ready) begin
      id_known <= 1'b0;
      open <= 0;
      failed <= 1'b0;
      failed_q <= 1'b0;
      stopped <= 1'b0;
      last_taken <= 1'b0;
    end else begin
      failed_q <= failed;
      if (aw_mine && wr.busy) begin
        id_known <= 1'b1;
        id_slot  <= awid[0];
      end
      open <= open + int'(aw_mine && wr.busy) - int'(b_current);
      if (b_current && bresp[1]) begin
        failed <= 1'b1;
      end
      if (wr.stop && wr.busy) begin
        stopped <= 1'b1;
      end
      if (wr.dat_valid && wr.dat_ready && wr.dat_last) begin
        last_taken <= 1'b1;
      end
    end
  end

  // One ID at a time
  a_wr_one_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_mine && wr.busy && id_known |-> awid[0] == id_slot)
  else begin
    failures++;
    $error("client %0d: burst on ID %0d while its request uses the other", Client, awid);
  end

  // Nothing reaches AW once the client has seen its error response or its stop
  a_wr_no_burst_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) failed_q && wr.busy |-> !aw_mine)
  else begin
    failures++;
    $error("client %0d: burst issued after the error response of its request", Client);
  end
  a_wr_no_burst_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) stopped && wr.busy |-> !aw_mine)
  else begin
    failures++;
    $error("client %0d: burst issued after a stop", Client);
  end

  // error two cycles after the first error response, held until done
  a_wr_error_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr.error == (failed_q && (wr.busy || wr.done)))
  else begin
    failures++;
    $error("client %0d: error flag %0b out of step with the responses", Client, wr.error);
  end

  // done once every issued burst has its response and the stream is in or stopped
  a_wr_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) wr.done |-> open == 0)
  else begin
    failures++;
    $error("client %0d: done with %0d bursts still out", Client, open);
  end
  a_wr_done_stream :
  assert property (@(posedge clk) disable iff (!rst_n) wr.done |-> stopped || last_taken)
  else begin
    failures++;
    $error("client %0d: done before the last beat and without a stop", Client);
  end
  a_wr_done_error_flag :
  assert property (@(posedge clk) disable iff (!rst_n) wr.done |-> wr.done_error == failed)
  else begin
    failures++;
    $error("client %0d: done_error %0b against the responses", Client, wr.done_error);
  end
endmodule
