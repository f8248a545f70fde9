// Read return FIFO: RAM store with a two-entry flop stage in front of the reader
module wk_dma_rd_fifo #(
    parameter int Width = 257,
    parameter int Depth = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             flush,
    input  logic             push,
    input  logic [Width-1:0] push_data,
    output logic             pop_valid,
    input  logic             pop,
    output logic [Width-1:0] pop_data
);
  localparam int PtrWidth = $clog2(Depth);
  localparam int CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(unsigned'(Depth - 1));
  localparam logic [1:0] StageDepth = 2'd2;

  logic [PtrWidth-1:0] write_ptr;
  logic [PtrWidth-1:0] read_ptr;
  logic [CountWidth-1:0] ram_count;
  logic ram_read;
  logic ram_read_pending;
  logic [Width-1:0] ram_data;
  logic [Width-1:0] stage[StageDepth];
  logic [1:0] stage_count;
  logic [1:0] stage_claimed;

  wk_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(write_ptr),
      .wdata(push_data),
      .re   (ram_read),
      .raddr(read_ptr),
      .rdata(ram_data)
  );

  // Read ahead while the stage has a free place
  assign stage_claimed = stage_count + {1'b0, ram_read_pending} - {1'b0, pop};
  assign ram_read = (ram_count != '0) && (stage_claimed < StageDepth);

  assign pop_valid = (stage_count != '0);
  assign pop_data = stage[0];

  // Pointers and fill levels
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr <= '0;
      read_ptr <= '0;
      ram_count <= '0;
      ram_read_pending <= 1'b0;
      stage_count <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == LastPtr) ? '0 : write_ptr + 1'b1;
      end
      if (ram_read) begin
        read_ptr <= (read_ptr == LastPtr) ? '0 : read_ptr + 1'b1;
      end
      ram_count <= ram_count + CountWidth'(push) - CountWidth'(ram_read);
      ram_read_pending <= ram_read;
      stage_count <= stage_count + {1'b0, ram_read_pending} - {1'b0, pop};
    end
  end

  // Output stage, head in entry 0
  always_ff @(posedge clk) begin
    if (pop) begin
      stage[0] <= (stage_count == 2'd2) ? stage[1] : ram_data;
      stage[1] <= ram_data;
    end else if (ram_read_pending) begin
      if (stage_count == '0) begin
        stage[0] <= ram_data;
      end else begin
        stage[1] <= ram_data;
      end
    end
  end
endmodule
