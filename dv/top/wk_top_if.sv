// Testbench side of the clock, reset, register port and interrupts
interface wk_top_if
  import wk_pkg::*;
(
    input logic clk
);

  logic rst_n;
  logic [NumQueues-1:0] irq;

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

  // Clock count at the register port, for handshake timing
  longint unsigned edges;
  always @(posedge clk) edges <= edges + 1;
  initial edges = 0;

endinterface
