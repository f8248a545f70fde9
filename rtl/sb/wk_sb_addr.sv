// Record address SB_BASE + pid x SB_STRIDE, five pipeline stages from start to valid
module wk_sb_addr
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 start,
    input logic [ PidWidth-1:0] pid,
    input logic [AddrWidth-1:0] base,
    input logic [         31:0] stride,

    output logic                 valid,
    output logic [AddrWidth-1:0] addr
);
  localparam int Stages = 5;
  localparam int HalfWidth = PidWidth / 2;
  localparam int PartWidth = 32 + HalfWidth;
  localparam int OffsetWidth = 32 + PidWidth;
  localparam int LowWidth = AddrWidth / 2;

  logic [Stages-1:0] stage;
  logic [PidWidth-1:0] pid_q;
  logic [AddrWidth-1:0] base_q;
  logic [31:0] stride_q;
  logic [PartWidth-1:0] part_lo;
  logic [PartWidth-1:0] part_hi;
  logic [OffsetWidth-1:0] offset;
  logic [LowWidth:0] sum_lo;
  logic [LowWidth-1:0] sum_hi;

  assign sum_hi = base_q[AddrWidth-1:LowWidth] + LowWidth'(offset[OffsetWidth-1:LowWidth])
      + LowWidth'(sum_lo[LowWidth]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[Stages-2:0], start};
    end
  end

  // Inputs, two 4 x 32 partial products, their sum, then the base in two halves
  always_ff @(posedge clk) begin
    if (start) begin
      pid_q <= pid;
      base_q <= base;
      stride_q <= stride;
    end
    if (stage[0]) begin
      part_lo <= PartWidth'(pid_q[HalfWidth-1:0]) * PartWidth'(stride_q);
      part_hi <= PartWidth'(pid_q[PidWidth-1:HalfWidth]) * PartWidth'(stride_q);
    end
    if (stage[1]) begin
      offset <= OffsetWidth'(part_lo) + (OffsetWidth'(part_hi) << HalfWidth);
    end
    if (stage[2]) begin
      sum_lo <= (LowWidth + 1)'(base_q[LowWidth-1:0]) + (LowWidth + 1)'(offset[LowWidth-1:0]);
    end
    if (stage[3]) begin
      addr <= {sum_hi, sum_lo[LowWidth-1:0]};
    end
  end

  assign valid = stage[Stages-1];
endmodule
