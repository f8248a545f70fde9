// Simulation model of a register-file macro of the platform
module wk_macro_regfile #(
    parameter int Width = 64,
    parameter int Depth = 64
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(Depth)-1:0] waddr_in,
    input  logic [        Width-1:0] wdata_in,
    input  logic [        Width-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(Depth)-1:0] raddr_in,
    output logic [        Width-1:0] rdata_out
);
  logic [Width-1:0] store[Depth];

  // Reads of words holding unknown bits, counted with +gate_unknown_reads
  bit count_unknown_reads;
  longint unsigned unknown_reads;
  logic read_known;

  assign read_known = (ren_in === 1'b1) && !$isunknown(raddr_in);

  initial begin
    count_unknown_reads = $test$plusargs("gate_unknown_reads");
    unknown_reads = 0;
  end

  always @(posedge rclk) begin
    if (count_unknown_reads && read_known && $isunknown(store[raddr_in])) begin
      unknown_reads <= unknown_reads + 1;
    end
  end

  final begin
    if (unknown_reads != 0) begin
      $display("gate unknown reads: %m: %0d", unknown_reads);
    end
  end

  // Read data holds between reads. A read of the word being written in the
  // same cycle returns the old word, which the one-read one-write wrapper
  // relies on.
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (!$isunknown({ren_in, raddr_in})) begin
        rdata_out <= store[raddr_in];
      end else begin
        rdata_out <= 'x;
      end
    end
  end

  // Write, bit by bit under the mask
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (!$isunknown(waddr_in)) begin
        for (int bit_index = 0; bit_index < Width; bit_index++) begin
          if (wen_in === 1'b1 && wmask_in[bit_index] === 1'b1) begin
            store[waddr_in][bit_index] <= wdata_in[bit_index];
          end else if (wmask_in[bit_index] !== 1'b0) begin
            store[waddr_in][bit_index] <= 1'bx;
          end
        end
      end else begin
        for (int word = 0; word < Depth; word++) begin
          store[word] <= 'x;
        end
      end
    end
  end

endmodule
