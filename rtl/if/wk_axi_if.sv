// AXI4 memory port, 256-bit data
interface wk_axi_if;
  import wk_pkg::*;

  logic awvalid;
  logic awready;
  logic [AxiIdWidth-1:0] awid;
  logic [AddrWidth-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiStrbWidth-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AxiIdWidth-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AxiIdWidth-1:0] arid;
  logic [AddrWidth-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [AxiIdWidth-1:0] rid;
  logic [AxiDataWidth-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  modport master(
      output awvalid,
      input awready,
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awlock,
      output awcache,
      output awprot,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      output wlast,
      input bvalid,
      output bready,
      input bid,
      input bresp,
      output arvalid,
      input arready,
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arlock,
      output arcache,
      output arprot,
      input rvalid,
      output rready,
      input rid,
      input rdata,
      input rresp,
      input rlast
  );

  modport slave(
      input awvalid,
      output awready,
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awlock,
      input awcache,
      input awprot,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      input wlast,
      output bvalid,
      input bready,
      output bid,
      output bresp,
      input arvalid,
      output arready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arlock,
      input arcache,
      input arprot,
      output rvalid,
      input rready,
      output rid,
      output rdata,
      output rresp,
      output rlast
  );
endinterface
