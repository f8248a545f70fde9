// AXI4-Lite front end of the register block. Address and data of a write are
// held in their own registers until both are in, and the write is then applied
// in one cycle. A read is sampled by the register file in the cycle after its
// address is taken and returns two cycles later, so a read and a write that
// arrive together see the register as it was before the write.
module wk_axil_slave
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    wk_axil_if.slave axil,

    // Register write, applied in the cycle of wr_valid
    output logic                        wr_valid,
    output logic [AxiLiteAddrWidth-1:0] wr_addr,
    output logic [AxiLiteDataWidth-1:0] wr_data,
    output logic [AxiLiteDataWidth-1:0] wr_mask,
    input  logic                        wr_mapped,

    // Register read: sample, then data one cycle later
    output logic                        rd_sample,
    output logic [AxiLiteAddrWidth-1:0] rd_addr,
    input  logic                        rd_hold,
    input  logic [AxiLiteDataWidth-1:0] rd_data,
    input  logic                        rd_mapped
);
  localparam int StrbWidth = AxiLiteDataWidth / 8;

  logic up;

  // Write channel state
  logic aw_full;
  logic [AxiLiteAddrWidth-1:2] aw_addr;
  logic w_full;
  logic [AxiLiteDataWidth-1:0] w_data;
  logic [StrbWidth-1:0] w_strb;
  logic b_full;
  logic [1:0] b_resp;

  // Read channel state
  logic ar_full;
  logic [AxiLiteAddrWidth-1:2] ar_addr;
  logic rd_stage;
  logic r_full;
  logic [AxiLiteDataWidth-1:0] r_data;
  logic [1:0] r_resp;

  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;

  // Protection and the byte lane of the address do not select anything
  logic unused_attributes;
  assign unused_attributes = ^{axil.awprot, axil.arprot, axil.awaddr[1:0], axil.araddr[1:0]};

  // Ready rises in the first cycle after reset is sampled high, and every
  // output is gated in the cycle in which reset is first sampled low
  always_ff @(posedge clk) begin
    up <= rst_n;
  end

  assign axil.awready = rst_n && up && !aw_full;
  assign axil.wready = rst_n && up && !w_full;
  assign axil.bvalid = rst_n && b_full;
  assign axil.bresp = b_resp;
  assign axil.arready = rst_n && up && !ar_full && !rd_stage && !r_full;
  assign axil.rvalid = rst_n && r_full;
  assign axil.rdata = r_data;
  assign axil.rresp = r_resp;

  assign aw_take = axil.awvalid && axil.awready;
  assign w_take = axil.wvalid && axil.wready;
  assign b_take = axil.bvalid && axil.bready;
  assign ar_take = axil.arvalid && axil.arready;
  assign r_take = axil.rvalid && axil.rready;

  // Write apply
  assign wr_valid = aw_full && w_full && !b_full;
  assign wr_addr = {aw_addr, 2'b00};
  assign wr_data = w_data;
  always_comb begin
    for (int lane = 0; lane < StrbWidth; lane++) begin
      wr_mask[8*lane+:8] = {8{w_strb[lane]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full <= 1'b0;
      w_full  <= 1'b0;
      b_full  <= 1'b0;
      b_resp  <= AxiRespOkay;
    end else begin
      if (aw_take) begin
        aw_full <= 1'b1;
      end else if (wr_valid) begin
        aw_full <= 1'b0;
      end

      if (w_take) begin
        w_full <= 1'b1;
      end else if (wr_valid) begin
        w_full <= 1'b0;
      end

      if (wr_valid) begin
        b_full <= 1'b1;
        b_resp <= wr_mapped ? AxiRespOkay : AxiRespSlvErr;
      end else if (b_take) begin
        b_full <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_addr <= axil.awaddr[AxiLiteAddrWidth-1:2];
    end
    if (w_take) begin
      w_data <= axil.wdata;
      w_strb <= axil.wstrb;
    end
  end

  // Read pipeline
  assign rd_sample = ar_full && !rd_hold;
  assign rd_addr   = {ar_addr, 2'b00};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full  <= 1'b0;
      rd_stage <= 1'b0;
      r_full   <= 1'b0;
      r_data   <= '0;
      r_resp   <= AxiRespOkay;
    end else begin
      if (ar_take) begin
        ar_full <= 1'b1;
      end else if (rd_sample) begin
        ar_full <= 1'b0;
      end

      rd_stage <= rd_sample;

      if (rd_stage) begin
        r_full <= 1'b1;
        r_data <= rd_mapped ? rd_data : '0;
        r_resp <= rd_mapped ? AxiRespOkay : AxiRespSlvErr;
      end else if (r_take) begin
        r_full <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_addr <= axil.araddr[AxiLiteAddrWidth-1:2];
    end
  end
endmodule
