// AXI4 master-side protocol checks on flat signals, bound beside the master
module wk_axi_checker #(
    parameter int IdWidth = 4,
    parameter int AddrWidth = 48,
    parameter int DataWidth = 256,
    parameter int BlockBytes = 128,
    parameter int MaxBeats = 4,
    parameter int MaxReads = 16,
    parameter int MaxWrites = 8,
    parameter bit RreadyHigh = 1'b1,
    parameter bit WGapless = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   awvalid,
    input logic                   awready,
    input logic [    IdWidth-1:0] awid,
    input logic [  AddrWidth-1:0] awaddr,
    input logic [            7:0] awlen,
    input logic [            2:0] awsize,
    input logic [            1:0] awburst,
    input logic                   wvalid,
    input logic                   wready,
    input logic [  DataWidth-1:0] wdata,
    input logic [DataWidth/8-1:0] wstrb,
    input logic                   wlast,
    input logic                   bvalid,
    input logic                   bready,
    input logic                   arvalid,
    input logic                   arready,
    input logic [    IdWidth-1:0] arid,
    input logic [  AddrWidth-1:0] araddr,
    input logic [            7:0] arlen,
    input logic [            2:0] arsize,
    input logic [            1:0] arburst,
    input logic                   rvalid,
    input logic                   rready,
    input logic                   rlast
);
  localparam int BeatBytes = DataWidth / 8;
  localparam int SizeCode = $clog2(BeatBytes);

  int failures = 0;

  // The first edge has no past sample to judge by
  logic past_valid = 1'b0;
  always @(posedge clk) past_valid <= 1'b1;
  int reads_open;
  int writes_open;
  int w_beats;
  int aw_lens[$];
  int w_lens[$];

  // Valid held and payload stable until ready
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid)
  else begin
    failures++;
    $error("AWVALID dropped before AWREADY");
  end
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else begin
    failures++;
    $error("AW payload changed while waiting");
  end
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid)
  else begin
    failures++;
    $error("WVALID dropped before WREADY");
  end
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(
      {wdata, wstrb, wlast}
  ))
  else begin
    failures++;
    $error("W payload changed while waiting");
  end
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid)
  else begin
    failures++;
    $error("ARVALID dropped before ARREADY");
  end
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else begin
    failures++;
    $error("AR payload changed while waiting");
  end

  // Nothing driven after a reset edge
  assert property (@(posedge clk) past_valid && !$past(
      rst_n
  ) |-> !awvalid && !wvalid && !arvalid && !bready && !rready)
  else begin
    failures++;
    $error("master valid or ready asserted in reset");
  end

  // Burst shape: INCR, full-width beats, inside one block
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arburst == 2'b01 && arsize == 3'(SizeCode) && int'(arlen) < MaxBeats
      && int'(araddr % BlockBytes) + (int'(arlen) + 1) * BeatBytes <= BlockBytes)
  else begin
    failures++;
    $error("read burst shape: addr %h len %0d", araddr, arlen);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awburst == 2'b01 && awsize == 3'(SizeCode) && int'(awlen) < MaxBeats
      && int'(awaddr % BlockBytes) + (int'(awlen) + 1) * BeatBytes <= BlockBytes)
  else begin
    failures++;
    $error("write burst shape: addr %h len %0d", awaddr, awlen);
  end

  // Master-specific promises
  if (RreadyHigh) begin : g_rready
    assert property (@(posedge clk) $past(rst_n) && rst_n |-> rready)
    else begin
      failures++;
      $error("RREADY dropped");
    end
  end
  if (WGapless) begin : g_wgap
    assert property (@(posedge clk) disable iff (!rst_n) wvalid && wready && !wlast |=> wvalid)
    else begin
      failures++;
      $error("W burst stalled on the master");
    end
  end

  // Outstanding bursts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
    end else begin
      reads_open  <= reads_open + int'(arvalid && arready) - int'(rvalid && rready && rlast);
      writes_open <= writes_open + int'(awvalid && awready) - int'(bvalid && bready);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= MaxReads && reads_open >= 0)
  else begin
    failures++;
    $error("%0d reads outstanding", reads_open);
  end
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= MaxWrites && writes_open >= 0)
  else begin
    failures++;
    $error("%0d writes outstanding", writes_open);
  end

  // WLAST on the last beat of each burst, in AW order
  always @(posedge clk) begin
    if (!rst_n) begin
      w_beats = 0;
      aw_lens.delete();
      w_lens.delete();
    end else begin
      if (awvalid && awready) begin
        aw_lens.push_back(int'(awlen) + 1);
      end
      if (wvalid && wready) begin
        w_beats++;
        if (wlast) begin
          w_lens.push_back(w_beats);
          w_beats = 0;
        end
      end
      while (aw_lens.size() > 0 && w_lens.size() > 0) begin
        if (aw_lens[0] != w_lens[0]) begin
          failures++;
          $error("WLAST after %0d beats, AWLEN asks for %0d", w_lens[0], aw_lens[0]);
        end
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
      if (aw_lens.size() > 0 && w_beats > aw_lens[0]) begin
        failures++;
        $error("W burst runs past AWLEN");
        w_beats = 0;
      end
    end
  end
endmodule
