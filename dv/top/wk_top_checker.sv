// Port invariants of wk_fec, bound to the top
module wk_top_checker
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        s_axil_awvalid,
    input logic                        s_axil_awready,
    input logic                        s_axil_wvalid,
    input logic                        s_axil_wready,
    input logic                        s_axil_bvalid,
    input logic                        s_axil_bready,
    input logic [                 1:0] s_axil_bresp,
    input logic                        s_axil_arvalid,
    input logic                        s_axil_arready,
    input logic                        s_axil_rvalid,
    input logic                        s_axil_rready,
    input logic [AxiLiteDataWidth-1:0] s_axil_rdata,
    input logic [                 1:0] s_axil_rresp,

    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [  AxiIdWidth-1:0] m_axi_awid,
    input logic [   AddrWidth-1:0] m_axi_awaddr,
    input logic [             7:0] m_axi_awlen,
    input logic [             2:0] m_axi_awsize,
    input logic [             1:0] m_axi_awburst,
    input logic                    m_axi_awlock,
    input logic [             3:0] m_axi_awcache,
    input logic [             2:0] m_axi_awprot,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic [AxiDataWidth-1:0] m_axi_wdata,
    input logic [AxiStrbWidth-1:0] m_axi_wstrb,
    input logic                    m_axi_wlast,
    input logic                    m_axi_bvalid,
    input logic                    m_axi_bready,
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic [  AxiIdWidth-1:0] m_axi_arid,
    input logic [   AddrWidth-1:0] m_axi_araddr,
    input logic [             7:0] m_axi_arlen,
    input logic [             2:0] m_axi_arsize,
    input logic [             1:0] m_axi_arburst,
    input logic                    m_axi_arlock,
    input logic [             3:0] m_axi_arcache,
    input logic [             2:0] m_axi_arprot,
    input logic                    m_axi_rvalid,
    input logic                    m_axi_rready,
    input logic                    m_axi_rlast,

    input logic [NumQueues-1:0] irq
);

  localparam logic [2:0] BeatSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  logic out_of_reset;
  int   reads_open;
  int   writes_open;
  int   lite_reads_open;
  int   lite_writes_open;

  always_ff @(posedge clk) out_of_reset <= rst_n;

  // Outstanding bursts and register accesses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= 0;
      writes_open <= 0;
      lite_reads_open <= 0;
      lite_writes_open <= 0;
    end else begin
      reads_open <= reads_open + int'(m_axi_arvalid && m_axi_arready) -
          int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open <= writes_open + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_bvalid && m_axi_bready);
      lite_reads_open <= lite_reads_open + int'(s_axil_arvalid && s_axil_arready) -
          int'(s_axil_rvalid && s_axil_rready);
      lite_writes_open <= lite_writes_open + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_bvalid && s_axil_bready);
    end
  end

  // Quiet in reset
  property quiet_in_reset;
    @(posedge clk) !rst_n |-> !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_rready ||
        m_axi_bready || s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid ||
        s_axil_rvalid);
  endproperty
  assert property (quiet_in_reset)
  else fail("valid or ready output while rst_n is low");

  assert property (@(posedge clk) rst_n && out_of_reset |-> m_axi_rready && m_axi_bready)
  else fail("rready or bready low after reset");

  assert property (@(posedge clk) rst_n && out_of_reset |-> !$isunknown(
      {
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_arvalid,
        s_axil_awready,
        s_axil_wready,
        s_axil_arready,
        s_axil_bvalid,
        s_axil_rvalid,
        irq
      }
  ))
  else fail("unknown valid, ready or irq");

  // Master channels hold valid and payload until ready
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {
        m_axi_arid,
        m_axi_araddr,
        m_axi_arlen,
        m_axi_arsize,
        m_axi_arburst,
        m_axi_arlock,
        m_axi_arcache,
        m_axi_arprot
      }
  ))
  else fail("AR changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {
        m_axi_awid,
        m_axi_awaddr,
        m_axi_awlen,
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awlock,
        m_axi_awcache,
        m_axi_awprot
      }
  ))
  else fail("AW changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else fail("W changed before ready");

  // Burst shape
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arsize == BeatSize && m_axi_arburst == BurstIncr && m_axi_arlen < MaxBurstBeats &&
      m_axi_arlock == 1'b0 && m_axi_arcache == CacheModifiable && m_axi_arprot == 3'b000 &&
      32'(m_axi_araddr[6:5]) + 32'(m_axi_arlen) < MaxBurstBeats)
  else fail($sformatf("read burst attributes, addr %012h len %0d", m_axi_araddr, m_axi_arlen));

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awsize == BeatSize && m_axi_awburst == BurstIncr && m_axi_awlen < MaxBurstBeats &&
      m_axi_awlock == 1'b0 && m_axi_awcache == CacheModifiable && m_axi_awprot == 3'b000 &&
      32'(m_axi_awaddr[6:5]) + 32'(m_axi_awlen) < MaxBurstBeats)
  else fail($sformatf("write burst attributes, addr %012h len %0d", m_axi_awaddr, m_axi_awlen));

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb != '0)
  else fail("write beat without strobes");

  // Outstanding limits
  assert property (@(posedge clk) disable iff (!rst_n) reads_open <= MaxReadsOutstanding)
  else fail($sformatf("%0d read bursts outstanding", reads_open));

  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= MaxWritesOutstanding)
  else fail($sformatf("%0d write bursts outstanding", writes_open));

  // Register port responses
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else fail("register read response changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else fail("register write response changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      lite_reads_open >= 0 && lite_writes_open >= 0)
  else fail("register response without a request");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && s_axil_rresp != AxiRespOkay
      |-> s_axil_rdata == '0)
  else fail("SLVERR read with non-zero data");

  function automatic void fail(string message);
    $display("[%0d] ERROR checker: %s", wk_top_pkg::cycle, message);
    wk_top_pkg::check_errors++;
  endfunction

endmodule
