// DMA write stream model: the stream is cut into bursts of BurstBytes, a burst is issued
// once its bytes are in (at most MaxOut outstanding) and answered after a latency. One
// burst of one request can answer with an error, which raises error until done. After
// the error or a stop no burst is issued and data is dropped. An abort leaves the
// outstanding responses on a retired ID for a while.
module tb_sb_wr_dma
  import wk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    wk_dma_wr_if.dma port
);
  import tb_sb_pkg::*;

  localparam int BurstBytes = 128;
  localparam int MaxOut = 7;

  int ready_percent = 80;
  int latency = 40;
  int error_request = -1;
  int error_burst = 0;
  int abandon_cycles = 60;
  bit hold_responses = 1'b0;
  bit hold_retired = 1'b0;
  bit refuse = 1'b0;
  int requests = 0;

  // Observations of the last request
  int error_cycle = -1;
  int done_cycle = -1;
  int issued_after_error = 0;
  int bytes_after_stop = 0;
  int bursts_issued = 0;
  int bursts_total = 0;

  int now = 0;
  longint addr;
  int left;
  int abandon_left = 0;
  bit active = 1'b0;
  bit err_req;
  bit errored;
  bit stop_seen;
  bit ready_ok;
  bit answered;

  // Burst being filled and bursts on the bus
  byte unsigned cur_data[BurstBytes];
  longint cur_addr;
  int cur_len;
  int burst_index;
  int resp_time[$];
  bit resp_error[$];

  assign port.req_ready = rst_n && !active && !refuse;
  assign port.busy = active;
  assign port.dat_ready = active && (left > 0) && ready_ok &&
      (stop_seen || errored || resp_time.size() < MaxOut);
  assign port.abandoned = (abandon_left > 0);
  assign port.error = errored;
  assign port.axi_pending = active && (resp_time.size() > 0);

  always @(posedge clk) ready_ok <= ($urandom_range(99) < ready_percent);

  task automatic issue_burst();
    bit bad;
    bad = err_req && (burst_index == error_burst);
    if (!stop_seen && !errored && !port.stop) begin
      if (!bad) begin
        for (int i = 0; i < cur_len; i++) mem[cur_addr+i] = cur_data[i];
      end
      resp_time.push_back(now + latency);
      resp_error.push_back(bad);
      bursts_issued++;
      bursts_total++;
    end
    burst_index++;
    cur_len = 0;
  endtask

  always @(posedge clk) begin
    now <= now + 1;
    port.done <= 1'b0;
    port.done_error <= 1'b0;
    port.axi_beat <= 1'b0;
    if (abandon_left > 0 && !hold_responses && !hold_retired) abandon_left <= abandon_left - 1;
    if (!rst_n) begin
      active <= 1'b0;
      errored <= 1'b0;
      abandon_left <= 0;
      resp_time.delete();
      resp_error.delete();
    end else if (port.abort && active) begin
      active  <= 1'b0;
      errored <= 1'b0;
      if (resp_time.size() > 0 || cur_len > 0) abandon_left <= abandon_cycles;
      resp_time.delete();
      resp_error.delete();
    end else begin
      if (port.req_valid && port.req_ready) begin
        active <= 1'b1;
        addr <= longint'(port.req_addr);
        left <= int'(port.req_len);
        err_req <= (requests == error_request);
        errored <= 1'b0;
        stop_seen <= 1'b0;
        cur_len = 0;
        cur_addr = longint'(port.req_addr);
        burst_index = 0;
        bursts_issued = 0;
        error_cycle <= -1;
        done_cycle <= -1;
        issued_after_error <= 0;
        bytes_after_stop <= 0;
        requests <= requests + 1;
      end
      if (active && port.stop) stop_seen <= 1'b1;
      if (port.dat_valid && port.dat_ready) begin
        int count;
        count = int'(port.dat_count);
        if (stop_seen) bytes_after_stop <= bytes_after_stop + count;
        for (int i = 0; i < count; i++) begin
          if (cur_len == 0) cur_addr = addr + i;
          cur_data[cur_len] = port.dat_data[8*i+:8];
          cur_len++;
          if (cur_len == BurstBytes || left - i - 1 == 0) issue_burst();
        end
        addr <= addr + count;
        left <= left - count;
      end else if (active && (stop_seen || port.stop) && cur_len > 0) begin
        cur_len = 0;
      end

      // Responses in order
      answered = 1'b0;
      if (active && resp_time.size() > 0 && resp_time[0] <= now && !hold_responses) begin
        answered = 1'b1;
        if (resp_error[0] && !errored) begin
          errored <= 1'b1;
          error_cycle <= now;
        end
        void'(resp_time.pop_front());
        void'(resp_error.pop_front());
        port.axi_beat <= 1'b1;
      end

      // Done once every issued burst is answered and the stream is over or stopped
      if (active && resp_time.size() == 0 && !answered && cur_len == 0 &&
          (left == 0 || stop_seen) && !(port.req_valid && port.req_ready)) begin
        port.done <= 1'b1;
        port.done_error <= errored;
        done_cycle <= now;
        active <= 1'b0;
        errored <= 1'b0;
      end
    end
  end
endmodule
