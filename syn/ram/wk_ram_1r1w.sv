// One-read one-write RAM wrapper for synthesis: register-file macros above
// the flop limit. A read of the row being written returns the old word.
module wk_ram_1r1w
  import wk_syn_macro_pkg::*;
#(
    parameter int Width = 8,
    parameter int Depth = 16
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] waddr,
    input  logic [        Width-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(Depth)-1:0] raddr,
    output logic [        Width-1:0] rdata
);
  localparam int AddrWidth = $clog2(Depth);

  if (Width * Depth <= FlopMaxBits) begin : g_flops
    logic [Width-1:0] store[Depth];

    always_ff @(posedge clk) begin
      if (we) begin
        store[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= store[raddr];
      end
    end

  end else begin : g_macros
    localparam int Kind = best_regfile(Width, Depth);
    localparam int TileWidth = regfile_shape(Kind).width;
    localparam int TileDepth = regfile_shape(Kind).depth;
    localparam int TileAddrWidth = $clog2(TileDepth);
    localparam int Cols = ceil_div(Width, TileWidth);
    localparam int Rows = ceil_div(Depth, TileDepth);
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [RowWidth-1:0] wr_row;
    logic [RowWidth-1:0] rd_row;
    logic [RowWidth-1:0] rd_row_q;
    logic [Cols*TileWidth-1:0] wide_wdata;
    logic [(2**RowWidth)-1:0][Cols*TileWidth-1:0] wide_rdata;

    // Address split
    if (Rows > 1) begin : g_row
      assign wr_row = RowWidth'(waddr >> TileAddrWidth);
      assign rd_row = RowWidth'(raddr >> TileAddrWidth);
    end else begin : g_one_row
      assign wr_row = '0;
      assign rd_row = '0;
    end

    assign wide_wdata = (Cols * TileWidth)'(wdata);

    // Tiles
    for (genvar r = 0; r < Rows; r++) begin : g_rows
      for (genvar c = 0; c < Cols; c++) begin : g_cols
        wk_syn_regfile_tile #(
            .Kind(Kind)
        ) u_tile (
            .clk  (clk),
            .we   (we && (wr_row == RowWidth'(r))),
            .waddr(TileAddrWidth'(waddr)),
            .wdata(wide_wdata[c*TileWidth+:TileWidth]),
            .re   (re && (rd_row == RowWidth'(r))),
            .raddr(TileAddrWidth'(raddr)),
            .rdata(wide_rdata[r][c*TileWidth+:TileWidth])
        );
      end
    end

    for (genvar r = Rows; r < 2 ** RowWidth; r++) begin : g_spare_rows
      assign wide_rdata[r] = '0;
    end

    // Read row, held like the read data between reads
    if (Rows > 1) begin : g_rd_row
      always_ff @(posedge clk) begin
        if (re) begin
          rd_row_q <= rd_row;
        end
      end
    end else begin : g_one_rd_row
      assign rd_row_q = '0;
    end

    assign rdata = wide_rdata[rd_row_q][Width-1:0];
  end

endmodule
