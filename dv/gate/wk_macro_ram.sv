// Simulation model of a single-port memory macro of the platform
module wk_macro_ram #(
    parameter int Width = 8,
    parameter int Depth = 64
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(Depth)-1:0] addr_in,
    input  logic [        Width-1:0] wd_in,
    output logic [        Width-1:0] rd_out
);
  logic [Width-1:0] store[Depth];
  logic read_possible;
  logic write_possible;
  logic controls_known;

  assign read_possible  = (ce_in !== 1'b0) && (we_in !== 1'b1);
  assign write_possible = (ce_in !== 1'b0) && (we_in !== 1'b0);
  assign controls_known = !$isunknown({ce_in, we_in, addr_in});

  // Reads of words holding unknown bits, counted with +gate_unknown_reads
  bit count_unknown_reads;
  longint unsigned unknown_reads;

  initial begin
    count_unknown_reads = $test$plusargs("gate_unknown_reads");
    unknown_reads = 0;
  end

  always @(posedge clk) begin
    if (count_unknown_reads && read_possible && controls_known && $isunknown(store[addr_in])) begin
      unknown_reads <= unknown_reads + 1;
    end
  end

  final begin
    if (unknown_reads != 0) begin
      $display("gate unknown reads: %m: %0d", unknown_reads);
    end
  end

  // Read data holds between reads and after a write, which the RAM wrappers
  // rely on. Unknown controls spoil it, so a control fault shows as x.
  always @(posedge clk) begin
    if (read_possible) begin
      if (controls_known) begin
        rd_out <= store[addr_in];
      end else begin
        rd_out <= 'x;
      end
    end
  end

  // Write, spoiling every word that an unknown control could reach
  always @(posedge clk) begin
    if (write_possible) begin
      if (controls_known) begin
        store[addr_in] <= wd_in;
      end else if (!$isunknown(addr_in)) begin
        store[addr_in] <= 'x;
      end else begin
        for (int word = 0; word < Depth; word++) begin
          store[word] <= 'x;
        end
      end
    end
  end

endmodule
