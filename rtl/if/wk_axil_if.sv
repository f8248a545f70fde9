// AXI4-Lite register port
interface wk_axil_if;
  import wk_pkg::*;

  logic awvalid;
  logic awready;
  logic [AxiLiteAddrWidth-1:0] awaddr;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AxiLiteDataWidth-1:0] wdata;
  logic [AxiLiteDataWidth/8-1:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AxiLiteAddrWidth-1:0] araddr;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [AxiLiteDataWidth-1:0] rdata;
  logic [1:0] rresp;

  modport master(
      output awvalid,
      input awready,
      output awaddr,
      output awprot,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      input bvalid,
      output bready,
      input bresp,
      output arvalid,
      input arready,
      output araddr,
      output arprot,
      input rvalid,
      output rready,
      input rdata,
      input rresp
  );

  modport slave(
      input awvalid,
      output awready,
      input awaddr,
      input awprot,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      output bvalid,
      input bready,
      output bresp,
      input arvalid,
      output arready,
      input araddr,
      input arprot,
      output rvalid,
      input rready,
      output rdata,
      output rresp
  );
endinterface
