// DMA read stream model: latency, random gaps, stall, one error beat, abort
module tb_sb_rd_dma
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    wk_dma_rd_if.dma port
);
  import tb_sb_pkg::*;

  int gap_percent = 20;
  int latency = 30;
  int error_beat = -1;
  bit stall = 1'b0;
  int requests = 0;
  int now = 0;
  int error_cycle = -1;

  longint addr;
  int left;
  int beat;
  int wait_cycles;
  bit active = 1'b0;

  assign port.req_ready = rst_n && !active;
  assign port.busy = active;
  // A beat held back by the user stands for a full return FIFO, with no burst outstanding
  assign port.axi_pending = active && left > 0 && !(port.dat_valid && !port.dat_ready);

  always @(posedge clk) begin
    now <= now + 1;
    port.axi_beat <= 1'b0;
    if (!rst_n) begin
      active <= 1'b0;
      port.dat_valid <= 1'b0;
    end else if (port.abort) begin
      active <= 1'b0;
      port.dat_valid <= 1'b0;
    end else begin
      if (port.req_valid && port.req_ready) begin
        active <= 1'b1;
        addr <= longint'(port.req_addr);
        left <= int'(port.req_len);
        beat <= 0;
        wait_cycles <= latency;
        requests <= requests + 1;
      end
      if (port.dat_valid && port.dat_ready) begin
        port.dat_valid <= 1'b0;
        if (port.dat_last) active <= 1'b0;
      end
      if (active && left > 0 && (!port.dat_valid || port.dat_ready) &&
          !(port.dat_valid && port.dat_ready && port.dat_last)) begin
        if (wait_cycles > 0) begin
          wait_cycles <= wait_cycles - 1;
        end else if (!stall && $urandom_range(99) >= gap_percent) begin
          int count;
          count = (left < BeatBytes) ? left : BeatBytes;
          port.dat_valid <= 1'b1;
          port.axi_beat  <= 1'b1;
          port.dat_data  <= '0;
          if (beat == error_beat) begin
            error_cycle <= now + 1;
            port.dat_error <= 1'b1;
            port.dat_last <= 1'b1;
            port.dat_count <= '0;
            left <= 0;
          end else begin
            port.dat_error <= 1'b0;
            port.dat_last  <= (left <= BeatBytes);
            port.dat_count <= BeatCountWidth'(count);
            for (int i = 0; i < count; i++) begin
              port.dat_data[8*i+:8] <= mem_read(addr + i);
            end
            addr <= addr + count;
            left <= left - count;
          end
          beat <= beat + 1;
        end
      end
    end
  end
endmodule
