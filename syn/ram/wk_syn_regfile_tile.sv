// One register-file macro with a read and a write port, picked by kind
module wk_syn_regfile_tile
  import wk_syn_macro_pkg::*;
#(
    parameter int Kind  = Regfile32x46,
    parameter int Width = regfile_shape(Kind).width,
    parameter int Depth = regfile_shape(Kind).depth
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] waddr,
    input  logic [        Width-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(Depth)-1:0] raddr,
    output logic [        Width-1:0] rdata
);
  localparam logic [Width-1:0] FullMask = '1;

  case (Kind)
    Regfile32x46: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (FullMask),
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata)
      );
    end
    default:
    begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (FullMask),
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata)
      );
    end
  endcase

endmodule
