// Synchronous FIFO in flops with a registered read side
module wk_fifo #(
    parameter  int Width      = 8,
    parameter  int Depth      = 4,
    localparam int CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flush,
    input  logic                  push_valid,
    output logic                  push_ready,
    input  logic [     Width-1:0] push_data,
    output logic                  pop_valid,
    input  logic                  pop_ready,
    output logic [     Width-1:0] pop_data,
    output logic [CountWidth-1:0] count
);
  localparam int PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  logic [Width-1:0] store[Depth];
  logic [PtrWidth-1:0] wr_ptr;
  logic [PtrWidth-1:0] rd_ptr;
  logic push;
  logic pop;

  assign push_ready = (count != FullCount);
  assign pop_valid = (count != '0);
  assign pop_data = store[rd_ptr];
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;

  // Pointers and fill level
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == LastPtr) ? '0 : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == LastPtr) ? '0 : rd_ptr + 1'b1;
      end
      count <= count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      store[wr_ptr] <= push_data;
    end
  end
endmodule
