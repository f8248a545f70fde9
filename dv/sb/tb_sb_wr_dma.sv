// DMA write stream model: bytes land as beats are taken, one done per request after a
// response latency, an error request writes nothing, an abort leaves its responses
// outstanding for a while
module tb_sb_wr_dma
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    wk_dma_wr_if.dma port
);
  import tb_sb_pkg::*;

  int ready_percent = 80;
  int latency = 40;
  int error_request = -1;
  int abandon_cycles = 60;
  bit hold_responses = 1'b0;
  bit hold_retired = 1'b0;
  bit refuse = 1'b0;
  int requests = 0;

  longint addr;
  int left;
  int wait_cycles;
  int abandon_left = 0;
  bit active = 1'b0;
  bit errored;
  bit data_in;
  bit ready_ok;

  assign port.req_ready = rst_n && !active && !refuse;
  assign port.busy = active;
  assign port.dat_ready = active && !data_in && ready_ok;
  assign port.abandoned = (abandon_left > 0);

  always @(posedge clk) ready_ok <= ($urandom_range(99) < ready_percent);

  always @(posedge clk) begin
    port.done <= 1'b0;
    port.done_error <= 1'b0;
    port.axi_beat <= 1'b0;
    port.axi_pending <= active && data_in;
    if (abandon_left > 0 && !hold_responses && !hold_retired) abandon_left <= abandon_left - 1;
    if (!rst_n) begin
      active <= 1'b0;
      abandon_left <= 0;
    end else if (port.abort && active) begin
      active <= 1'b0;
      abandon_left <= abandon_cycles;
    end else begin
      if (port.req_valid && port.req_ready) begin
        active <= 1'b1;
        addr <= longint'(port.req_addr);
        left <= int'(port.req_len);
        errored <= (requests == error_request);
        data_in <= 1'b0;
        requests <= requests + 1;
      end
      if (port.dat_valid && port.dat_ready) begin
        int count;
        count = int'(port.dat_count);
        if (!errored) begin
          for (int i = 0; i < count; i++) mem[addr+i] = port.dat_data[8*i+:8];
        end
        addr <= addr + count;
        left <= left - count;
        if (port.dat_last || left - count <= 0) begin
          data_in <= 1'b1;
          wait_cycles <= latency;
        end
      end
      if (active && data_in) begin
        if (wait_cycles > 0) begin
          if (!hold_responses) wait_cycles <= wait_cycles - 1;
        end else begin
          port.done <= 1'b1;
          port.done_error <= errored;
          port.axi_beat <= 1'b1;
          active <= 1'b0;
        end
      end
    end
  end
endmodule
