// Synthesized netlist in place of the RTL top, with a check for unknown outputs
module wk_fec
  import wk_pkg::*;
#(
    parameter int NumSiso = 2
) (
    input logic clk,
    input logic rst_n,

    // Register port
    input  logic                          s_axil_awvalid,
    output logic                          s_axil_awready,
    input  logic [  AxiLiteAddrWidth-1:0] s_axil_awaddr,
    input  logic [                   2:0] s_axil_awprot,
    input  logic                          s_axil_wvalid,
    output logic                          s_axil_wready,
    input  logic [  AxiLiteDataWidth-1:0] s_axil_wdata,
    input  logic [AxiLiteDataWidth/8-1:0] s_axil_wstrb,
    output logic                          s_axil_bvalid,
    input  logic                          s_axil_bready,
    output logic [                   1:0] s_axil_bresp,
    input  logic                          s_axil_arvalid,
    output logic                          s_axil_arready,
    input  logic [  AxiLiteAddrWidth-1:0] s_axil_araddr,
    input  logic [                   2:0] s_axil_arprot,
    output logic                          s_axil_rvalid,
    input  logic                          s_axil_rready,
    output logic [  AxiLiteDataWidth-1:0] s_axil_rdata,
    output logic [                   1:0] s_axil_rresp,

    // Memory port
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AxiIdWidth-1:0] m_axi_awid,
    output logic [   AddrWidth-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic                    m_axi_awlock,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [AxiDataWidth-1:0] m_axi_wdata,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [  AxiIdWidth-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp,
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output logic [  AxiIdWidth-1:0] m_axi_arid,
    output logic [   AddrWidth-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic                    m_axi_arlock,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic [  AxiIdWidth-1:0] m_axi_rid,
    input  logic [AxiDataWidth-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast,

    // One level interrupt per queue
    output logic [NumQueues-1:0] irq
);

  localparam int StrbBytes = AxiDataWidth / 8;

  wk_fec_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .irq(irq)
  );

  // The netlist is built for one size, named by +gate_decoders
  int unsigned netlist_decoders;

  initial begin
    if (!$value$plusargs("gate_decoders=%d", netlist_decoders)) begin
      $fatal(1, "no +gate_decoders: the decoder count of the netlist is not given");
    end
    if (NumSiso != netlist_decoders) begin
      $fatal(1, "the netlist has %0d decoders, the testbench asks for %0d", netlist_decoders,
             NumSiso);
    end
  end

  // Known outputs after reset
  logic reset_seen;
  logic [NumQueues+9:0] controls;
  longint unsigned known_cycles;
  longint unsigned unknown_cycles;
  longint unsigned unknown_in_reset;
  int unsigned unknown_at_power_up;

  assign controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  // Payload fields count only while their valid is asserted
  logic [AxiIdWidth+AddrWidth+20:0] aw_fields;
  logic [AxiIdWidth+AddrWidth+20:0] ar_fields;
  logic aw_known;
  logic ar_known;
  logic w_known;
  logic b_known;
  logic r_known;
  logic payload_known;

  assign aw_fields = {
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot
  };
  assign ar_fields = {
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot
  };

  assign aw_known = (m_axi_awvalid !== 1'b1) || !$isunknown(aw_fields);
  assign ar_known = (m_axi_arvalid !== 1'b1) || !$isunknown(ar_fields);
  assign b_known = (s_axil_bvalid !== 1'b1) || !$isunknown(s_axil_bresp);
  assign r_known = (s_axil_rvalid !== 1'b1) || !$isunknown({s_axil_rdata, s_axil_rresp});

  // Write data only in the lanes that are strobed
  always_comb begin
    w_known = (m_axi_wvalid !== 1'b1) || !$isunknown({m_axi_wstrb, m_axi_wlast});
    for (int lane = 0; lane < StrbBytes; lane++) begin
      if (m_axi_wvalid === 1'b1 && m_axi_wstrb[lane] === 1'b1 && $isunknown(
              m_axi_wdata[lane*8+:8]
          )) begin
        w_known = 1'b0;
      end
    end
  end

  assign payload_known = aw_known && ar_known && w_known && b_known && r_known;

  initial begin
    reset_seen = 1'b0;
    known_cycles = 0;
    unknown_cycles = 0;
    unknown_in_reset = 0;
    unknown_at_power_up = 0;
  end

  // Power-up state, before the first clock edge
  initial begin
    #10ps;
    for (int index = 0; index < $bits(controls); index++) begin
      if ($isunknown(controls[index])) begin
        unknown_at_power_up++;
      end
    end
  end

  // Outputs are sampled on the falling edge, half a cycle after the registers
  always @(negedge clk) begin
    if (rst_n === 1'b0) begin
      reset_seen <= 1'b1;
      if ($isunknown(controls)) begin
        unknown_in_reset <= unknown_in_reset + 1;
      end
    end else if (reset_seen && rst_n === 1'b1) begin
      if ($isunknown(controls) || !payload_known) begin
        unknown_cycles <= unknown_cycles + 1;
        if (unknown_cycles < 10) begin
          $error("unknown output after reset: controls %b, payload known %b", controls,
                 payload_known);
        end
      end else begin
        known_cycles <= known_cycles + 1;
      end
    end
  end

  final begin
    $display("gate outputs: %0d of %0d controls unknown at power-up", unknown_at_power_up,
             $bits(controls));
    $display("gate outputs: %0d cycles in reset with unknown controls", unknown_in_reset);
    $display("gate outputs: %0d cycles known after reset, %0d unknown", known_cycles,
             unknown_cycles);
  end

endmodule
