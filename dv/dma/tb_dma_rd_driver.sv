// Read client of the DMA testbench: requests, data checks and aborts
module tb_dma_rd_driver
  import wk_pkg::*;
  import tb_dma_pkg::*;
#(
    parameter int Client = 0,
    parameter string Name = "rd"
) (
    input logic clk,
    wk_dma_rd_if.client port
);
  // Stream offset of the first byte in an error granule, or -1
  function automatic int first_error(int start, int len);
    for (int g = start / 32; g <= (start + len - 1) / 32; g++) begin
      if (tb_dma.u_mem.granule_err[g] != 2'b00) begin
        return (g * 32 > start) ? g * 32 - start : 0;
      end
    end
    return -1;
  endfunction

  task automatic do_read(int start, int len, int abort_after, int abort_wait, int ready_pct,
                         output bit ok, output longint took);
    int err_at;
    int received;
    int beats;
    int waited;
    longint t0;
    bit finished;
    ok = 1'b1;
    err_at = first_error(start, len);
    received = 0;
    beats = 0;
    waited = 0;
    finished = 1'b0;
    if (port.dat_valid) begin
      fail($sformatf("rd %s: beat offered while idle", Name));
      ok = 1'b0;
    end
    port.req_valid <= 1'b1;
    port.req_addr  <= Base + 48'(start);
    port.req_len   <= XferLenWidth'(len);
    do begin
      @(posedge clk);
      if (port.dat_valid) begin
        fail($sformatf("rd %s: beat offered before the request", Name));
        ok = 1'b0;
      end
      if (stop_traffic) return;
    end while (!port.req_ready);
    t0 = tb_dma.cycle;
    port.req_valid <= 1'b0;
    port.dat_ready <= ($urandom_range(99) < ready_pct);
    while (!finished) begin
      @(posedge clk);
      if (stop_traffic) return;
      if (++waited > RequestTimeout + tb_dma.u_mem.hold_cycles) begin
        fail($sformatf("rd %s: request at %0h len %0d timed out", Name, start, len));
        ok = 1'b0;
        break;
      end
      if (port.dat_valid && port.dat_ready) begin
        beats++;
        if (port.dat_error) begin
          if (err_at < 0 || !port.dat_last || port.dat_count != 0 || received > err_at) begin
            fail($sformatf(
                 "rd %s: error beat at %0h len %0d after %0d bytes, expected at %0d",
                 Name,
                 start,
                 len,
                 received,
                 err_at
                 ));
            ok = 1'b0;
          end
          finished = 1'b1;
        end else begin
          int expect_count;
          expect_count = (len - received > 32) ? 32 : len - received;
          if (int'(port.dat_count) != expect_count
              || port.dat_last != (received + expect_count == len)) begin
            fail($sformatf(
                 "rd %s: beat %0d count %0d last %0b, expected %0d",
                 Name,
                 beats,
                 port.dat_count,
                 port.dat_last,
                 expect_count
                 ));
            ok = 1'b0;
            finished = 1'b1;
          end else begin
            for (int b = 0; b < expect_count; b++) begin
              if (port.dat_data[8*b+:8] !== tb_dma.u_mem.mem[start+received+b]) begin
                fail($sformatf(
                     "rd %s: byte %0d of request at %0h len %0d is %h, memory %h",
                     Name,
                     received + b,
                     start,
                     len,
                     port.dat_data[8*b+:8],
                     tb_dma.u_mem.mem[start+received+b]
                     ));
                ok = 1'b0;
                break;
              end
            end
            received += expect_count;
            if (port.dat_last) begin
              if (err_at >= 0) begin
                fail($sformatf("rd %s: request at %0h len %0d missed its error", Name, start, len));
                ok = 1'b0;
              end
              finished = 1'b1;
            end
          end
        end
      end
      if (!finished && ((abort_after >= 0 && beats >= abort_after)
                        || (abort_wait >= 0 && waited >= abort_wait))) begin
        port.abort <= 1'b1;
        port.dat_ready <= 1'b0;
        @(posedge clk);
        port.abort <= 1'b0;
        @(posedge clk);
        if (port.busy || port.axi_pending || port.dat_valid) begin
          fail($sformatf("rd %s: still busy after abort", Name));
          ok = 1'b0;
        end
        break;
      end
      port.dat_ready <= finished ? 1'b0 : ($urandom_range(99) < ready_pct);
    end
    took = tb_dma.cycle - t0;
    @(posedge clk);
    if (finished && port.busy) begin
      fail($sformatf("rd %s: busy after the last beat", Name));
      ok = 1'b0;
    end
  endtask

  task automatic traffic(int requests);
    int kind;
    int len;
    int start;
    int abort_after;
    bit ok;
    longint took;
    for (int n = 0; n < requests && !stop_traffic; n++) begin
      kind = urange(0, 99);
      len  = pick_len();
      if (kind < 10) begin
        start = Client * RegionBytes + ErrZoneStart +
            urange(0, RegionBytes - ErrZoneStart - len - 1);
      end else begin
        start = Client * RegionBytes + urange(0, ErrZoneStart - len - 1);
      end
      abort_after = (kind >= 10 && kind < 22) ? urange(0, (len + 31) / 32) : -1;
      do_read(start, len, abort_after, -1, (urange(0, 3) == 0) ? 100 : urange(30, 100), ok, took);
      if (stop_traffic) break;
      if (ok) passed++;
    end
  endtask

  task automatic clear();
    port.req_valid <= 1'b0;
    port.dat_ready <= 1'b0;
    port.abort <= 1'b0;
  endtask
endmodule
