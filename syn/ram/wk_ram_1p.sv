// Single-port RAM wrapper for synthesis: macros above the flop limit
module wk_ram_1p
  import wk_syn_macro_pkg::*;
#(
    parameter int Width = 8,
    parameter int Depth = 16
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);
  localparam int AddrWidth = $clog2(Depth);

  if (Width * Depth <= FlopMaxBits) begin : g_flops
    logic [Width-1:0] store[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          store[addr] <= wdata;
        end else begin
          rdata <= store[addr];
        end
      end
    end

  end else begin : g_macros
    localparam int Kind = best_ram(Width, Depth);
    localparam int TileWidth = ram_shape(Kind).width;
    localparam int TileDepth = ram_shape(Kind).depth;
    localparam int TileAddrWidth = $clog2(TileDepth);
    localparam int Cols = ceil_div(Width, TileWidth);
    localparam int Rows = ceil_div(Depth, TileDepth);
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;

    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] rd_row_q;
    logic [Cols*TileWidth-1:0] wide_wdata;
    logic [(2**RowWidth)-1:0][Cols*TileWidth-1:0] wide_rdata;

    // Address split
    assign tile_addr = TileAddrWidth'(addr);
    if (Rows > 1) begin : g_row
      assign row = RowWidth'(addr >> TileAddrWidth);
    end else begin : g_one_row
      assign row = '0;
    end

    assign wide_wdata = (Cols * TileWidth)'(wdata);

    // Tiles
    for (genvar r = 0; r < Rows; r++) begin : g_rows
      for (genvar c = 0; c < Cols; c++) begin : g_cols
        wk_syn_ram_tile #(
            .Kind(Kind)
        ) u_tile (
            .clk  (clk),
            .ce   (en && (row == RowWidth'(r))),
            .we   (we),
            .addr (tile_addr),
            .wdata(wide_wdata[c*TileWidth+:TileWidth]),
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
        if (en && !we) begin
          rd_row_q <= row;
        end
      end
    end else begin : g_one_rd_row
      assign rd_row_q = '0;
    end

    assign rdata = wide_rdata[rd_row_q][Width-1:0];
  end

endmodule
