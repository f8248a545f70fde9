// Client-side rules of one DMA read and one DMA write stream, read only
module wk_dma_client_checker (
    input logic clk,
    input logic rst_n,
    wk_dma_rd_if.dma rd,
    wk_dma_wr_if.dma wr
);
  int   failures = 0;

  // The first edge has no past sample to judge by
  logic past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;

  // Quiet in reset
  logic rd_quiet;
  logic wr_quiet;
  assign rd_quiet = !rd.req_ready && !rd.dat_valid && !rd.busy;
  assign wr_quiet = !wr.req_ready && !wr.dat_ready && !wr.done && !wr.busy;

  assert property (@(posedge clk) past_valid && !$past(rst_n) |-> rd_quiet)
  else begin
    failures++;
    $error("read stream active in reset");
  end
  assert property (@(posedge clk) past_valid && !$past(rst_n) |-> wr_quiet)
  else begin
    failures++;
    $error("write stream active in reset");
  end

  // Read beats
  assert property (@(posedge clk) disable iff (!rst_n)
      rd.dat_valid && !rd.dat_ready && !rd.abort |=> rd.dat_valid)
  else begin
    failures++;
    $error("read beat withdrawn");
  end
  assert property (@(posedge clk) disable iff (!rst_n) rd.dat_valid |-> rd.busy)
  else begin
    failures++;
    $error("read beat outside a request");
  end
  assert property (@(posedge clk) disable iff (!rst_n) rd.dat_valid && rd.dat_error |-> rd.dat_last)
  else begin
    failures++;
    $error("read error beat without last");
  end
  assert property (@(posedge clk) disable iff (!rst_n) rd.req_ready |-> !rd.busy)
  else begin
    failures++;
    $error("read request taken while busy");
  end
  assert property (@(posedge clk) disable iff (!rst_n) rd.axi_pending |-> rd.busy)
  else begin
    failures++;
    $error("read pending outside a request");
  end

  // Write completion
  assert property (@(posedge clk) disable iff (!rst_n) wr.done |=> !wr.done)
  else begin
    failures++;
    $error("write done longer than a pulse");
  end
  assert property (@(posedge clk) disable iff (!rst_n) wr.done_error |-> wr.done)
  else begin
    failures++;
    $error("write done_error without done");
  end
  assert property (@(posedge clk) disable iff (!rst_n) wr.req_ready |-> !wr.busy)
  else begin
    failures++;
    $error("write request taken while busy");
  end
  assert property (@(posedge clk) disable iff (!rst_n) wr.done |-> !wr.busy)
  else begin
    failures++;
    $error("write busy after done");
  end
endmodule
